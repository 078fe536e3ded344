# Gate-level checks of the small build's synthesized netlist

FLOW_HOME    ?= /opt/orfs/flow
GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(GATE_BUILD)/synth/nel_top_small.v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_MACROS   = $(sort $(wildcard rtl/common/macros/*.v))

.PHONY: gate gate_reset gate_registers gate_natural gate_netlist

gate: gate_reset gate_registers gate_natural

# Synthesize the small build and fail when it misses the clock
gate_netlist: $(GATE_NETLIST)
	@status=$$(cat $(GATE_BUILD)/synth/status 2>/dev/null); \
	if [ "$$status" != 0 ]; then \
	  echo "gate_netlist: the small build misses the clock or its synthesis failed (status '$$status', $(GATE_BUILD)/synth/summary.txt)" >&2; \
	  exit 1; \
	fi; \
	echo "gate_netlist: the small build meets the clock"

# Keep a netlist that misses the clock, so that the simulations can still run on it.
# Its status is kept for gate_netlist.
$(GATE_NETLIST): rtl/nel_small.f syn/nel.sdc syn/nel_synth.sdc $(wildcard rtl/*/*.v rtl/include/*.vh rtl/hdr/*.vh)
	@mkdir -p $(GATE_BUILD)/synth
	@rm -f $(GATE_BUILD)/synth/status
	$(call synth_run,nel_top_small,rtl/nel_small.f,syn/nel_synth.sdc,$(GATE_BUILD)/synth); \
	status=$$?; echo $$status >$(GATE_BUILD)/synth/status; \
	[ $$status -eq 0 ] || [ $$status -eq 2 ]

# File lists with the cell models and the macro models in place of the RTL
$(GATE_BUILD)/reset.f $(GATE_BUILD)/registers.f: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models under $(FLOW_HOME)" >&2; exit 1; }
	@{ for f in $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST); do echo $$f; done; \
	   echo dv/gate/nel_gate_tb.sv; } >$(GATE_BUILD)/reset.f
	@{ for f in $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST); do echo $$f; done; \
	   echo dv/gate/nel_top_gate.sv; echo +incdir+rtl/include; echo +define+NEL_GATE_LEVEL; \
	   for f in dv/checkers/nel_stall_mon.sv $(TB_SOURCES); do echo $$f; done; } >$(GATE_BUILD)/registers.f

# Start from unknown values and check every control output through reset
gate_reset: $(GATE_BUILD)/reset.f
	@echo "gate_reset: small build netlist from an unknown state"
	@$(call sim_run,nel_gate_tb,$(GATE_BUILD)/reset.f,-nospecify,$(SEED)) >$(GATE_BUILD)/reset.log 2>&1; \
	status=$$?; grep -E '^gate:|passed' $(GATE_BUILD)/reset.log; \
	[ $$status -eq 0 ] && grep -q ' 0 failed' $(GATE_BUILD)/reset.log

# Run the top-level registers test on the netlist
gate_registers: $(GATE_BUILD)/registers.f
	@echo "gate_registers: top-level test registers on the small build netlist"
	@$(call sim_run,nel_tb,$(GATE_BUILD)/registers.f,-nospecify $(MODEL_DPI),$(SEED)) +TEST=registers \
	  >$(GATE_BUILD)/registers.log 2>&1; \
	status=$$?; grep -E '^test|passed' $(GATE_BUILD)/registers.log; \
	[ $$status -eq 0 ] && grep -q ' 0 failed' $(GATE_BUILD)/registers.log

# Decode one short natural intra picture on the netlist and compare its records with the model.
# The picture takes about 8,000 cycles, so a stall is cut short at 20,000 cycles without progress.
gate_natural: $(GATE_BUILD)/registers.f $(TB_STREAMS)/gate.txt
	@echo "gate_natural: one 64x64 intra picture on the small build netlist"
	@$(call sim_run,nel_tb,$(GATE_BUILD)/registers.f,-nospecify $(MODEL_DPI),$(SEED)) +TEST=natural +SET=gate +WATCHDOG=20000 \
	  +MANIFEST=$(TB_STREAMS)/gate.txt >$(GATE_BUILD)/natural.log 2>&1; \
	status=$$?; grep -E '^test|passed' $(GATE_BUILD)/natural.log; \
	[ $$status -eq 0 ] && grep -q ' 0 failed' $(GATE_BUILD)/natural.log

# Nellore-CABAC build and test entry points

ROOT      := $(abspath .)
BUILD     ?= $(ROOT)/build
SEED      ?= 1
VERILATOR ?= verilator
SLANG     ?= slang
BUILDS    := small large

include tools/tools.mk

.PHONY: all lint test test_prereqs elab synth synth_unit synth_units synth_paths pnr gate mutants clean
all: lint test elab

UNIT_TESTS :=
TEST_PREREQS :=
-include dv/model/model.mk
-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include dv/gate/gate.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk

# Behavioural models of the PDK memory macros, black boxes in synthesis
MACRO_MODELS := $(sort $(wildcard rtl/common/macros/*.v))
MACRO_NAMES  := $(basename $(notdir $(MACRO_MODELS)))

# Lint every shipped build
lint: $(addprefix lint_,$(BUILDS))

lint_%:
	@echo "lint: $* build"
	$(VERILATOR) --lint-only -Wall -Irtl/include lint/verilator.vlt $(MACRO_MODELS) -f rtl/nel_$*.f --top-module nel_top_$*
	$(SLANG) -q $(MACRO_MODELS) -f rtl/nel_$*.f --top nel_top_$*

# Read the whole design in synthesis and refuse latches, loops and bad nets
elab: $(addprefix elab_,$(BUILDS))

elab_%:
	@echo "elab: $* build"
	$(ELAB_LINT) --top nel_top_$* -D SYNTHESIS $(addprefix --blackbox ,$(MACRO_NAMES)) $(MACRO_MODELS) -f rtl/nel_$*.f

# Build what several tests read before they run side by side
test_prereqs: $(TEST_PREREQS)

test: $(UNIT_TESTS)
	@echo "test: all unit and top-level tests passed"

# Synthesize one module or the full design at 450 MHz, a module with the parameters
# that both builds give it
include syn/params.mk
UNIT           ?= nel_bin
SYNTH_FILELIST ?= rtl/nel_large.f
SYNTH_UNITS    ?= nel_bin nel_ctu nel_res nel_eng nel_hdr nel_fetch nel_out nel_csr nel_sched nel_nal
SYNTH_PARAMS   ?= $(NEL_PARAMS_$(UNIT))
synth_unit:
	$(call synth_run,$(UNIT),$(SYNTH_FILELIST),syn/nel_synth.sdc,$(BUILD)/synth/$(UNIT),$(SYNTH_PARAMS))

# Registers of the S2 decision: the decoder's range, offset and multiples, the byte
# feed's bit offset and window, and the S2 context state
DECODER_REGS ?= *u_bin.u_ade.range_reg* *u_bin.u_ade.offset_reg* *u_bin.u_ade.mult* \
  *u_bin.u_feed.off_reg* *u_bin.u_feed.buf_reg* *u_bin.s2_state_reg*

# Rated clock in ps, which synthesis and every layout unit must be timed at
CLOCK_PS := 2222

synth:
	$(call synth_run_full,nel_top_large,rtl/nel_large.f,syn/nel_synth.sdc,$(BUILD)/synth/nel_top_large,$(DECODER_REGS),$(CLOCK_PS))

# Synthesize one build with a margin on the paths into the bin loop's S2 registers and
# on the paths from the decoder into every owner register that they reach in one cycle
PATHS_BUILD          ?= large
PATHS_MARGIN         ?= 100
PATHS_GROUP          ?= *u_bin.s2_*
PATHS_DECIDED_MARGIN ?= 100
PATHS_DECIDED_IN     ?= *u_ctu.* *u_res.*
synth_paths:
	$(call synth_paths_run,nel_top_$(PATHS_BUILD),rtl/nel_$(PATHS_BUILD).f,syn/nel.sdc,$(BUILD)/synth_paths/$(PATHS_BUILD),$(PATHS_MARGIN),$(PATHS_GROUP),$(PATHS_DECIDED_MARGIN),$(DECODER_REGS),$(PATHS_DECIDED_IN))

# Synthesize every unit of the large build and list the figures
synth_units:
	@failed=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth_unit UNIT=$$unit || failed=$$((failed + 1)); \
	done; \
	echo "synth_units: $$failed of $(words $(SYNTH_UNITS)) units failed"; \
	[ $$failed -eq 0 ]

# Lay out the small build unit by unit, since it holds over 40,000 cells
PNR_UNITS    ?= nel_csr nel_fetch nel_bin nel_sched nel_nal nel_res nel_ctu nel_hdr nel_out nel_eng
PNR_FILELIST ?= rtl/nel_small.f
PNR_JOBS     ?= 3
pnr:
	@rm -f $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit)/summary.txt)
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr_,$(PNR_UNITS)) || status=$$?; \
	failed=0; for unit in $(PNR_UNITS); do \
	  summary=$(BUILD)/pnr/$$unit/summary.txt; \
	  if [ -f $$summary ] && tail -n 1 $$summary | grep -qx "$$unit: passed"; then \
	    echo "pnr: $$unit passed"; \
	  else \
	    echo "pnr: $$unit FAILED ($$summary)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$(( $(words $(PNR_UNITS)) - failed )) passed, $$failed failed"; \
	[ $$status -eq 0 ] || echo "pnr: the layout runs ended with status $$status"; \
	[ $$failed -eq 0 ] && [ $$status -eq 0 ]

pnr_%:
	$(call pnr_run,$*,$(PNR_FILELIST),$(BUILD)/pnr/$*,$(CLOCK_PS))

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

# Tests whose mutants run in CI, one per unit whose own tests pass
MUTANT_TESTS ?= test_fetch test_out test_csr test_sched test_nal test_bin test_res test_ctu_random test_hdr test_eng_model

.PHONY: ci print-tests print-mutant-tests
ci:
	@BUILD=$(BUILD) dv/scripts/ci.sh

print-tests:
	@echo $(UNIT_TESTS)

print-mutant-tests:
	@echo $(MUTANT_TESTS)

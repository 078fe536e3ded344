# Synthesis and reference for the layout flow, loaded beside the stock flow's Makefile
#
# The stock flow exports its variables, so these recipes see the design, the
# corners and the libraries exactly as its own steps do.

NEL_NETLIST ?= $(WORK_HOME)/netlist/$(DESIGN_NAME).v
NEL_STAGES  ?= $(WORK_HOME)/netlist/stages
NEL_REF     ?= $(WORK_HOME)/eq/in/ref.v

.PHONY: nel_netlist nel_reference nel_print_libs
nel_netlist:
	rm -rf $(dir $(NEL_NETLIST)) $(RESULTS_DIR) $(REPORTS_DIR)
	mkdir -p $(dir $(NEL_NETLIST)) $(LOG_DIR)
	SYNTH_GATESYN_STAGES=$(NEL_STAGES) SYNTH_GATESYN_TCL=$(NEL_TOOLS)/pnr_synth.tcl PNR_TOOL=laypnr \
	  gatesyn --orfs -o $(NEL_NETLIST) > $(WORK_HOME)/netlist/synth.log 2>&1
	cp $(REPORTS_DIR)/synth_stat.txt $(REPORTS_DIR)/synth_estimate.txt $(WORK_HOME)/netlist/

nel_reference:
	mkdir -p $(dir $(NEL_REF))
	SYNTH_GATESYN_TCL=$(NEL_TOOLS)/pnr_synth.tcl PNR_TOOL=laypnr \
	  gatesyn --orfs -ref $(NEL_REF) > $(WORK_HOME)/eq/ref.log 2>&1

nel_print_libs:
	@echo $(WC_LIB_FILES)

.PHONY: nel_signoff
nel_signoff:
	NEL_LAYOUT_CHECKS=$(NEL_TOOLS)/pnr_checks.tcl $(OPENROAD_CMD) $(NEL_ROOT)/syn/signoff.tcl \
	  > $(WORK_HOME)/signoff.log 2>&1

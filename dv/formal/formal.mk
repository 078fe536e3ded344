# Formal proofs: SymbiYosys on the units that move jobs and data, and on the chroma step of the
# intra mode derivation

SBY           ?= sby
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(abspath $(BUILD))/formal
FORMAL_LIMIT  ?= 900

# Unit and task of every run, in order
FORMAL_RUNS := \
	nel_fifo.depth4 \
	nel_fifo.depth2 \
	nel_csr.control \
	nel_csr.tags \
	nel_csr.tags_cover \
	nel_fetch.bitstream \
	nel_fetch.descriptor \
	nel_fetch.mixed \
	nel_fetch.flush \
	nel_fetch.cover \
	nel_out.both \
	nel_out.engine \
	nel_out.cover \
	nel_sched.prove \
	nel_sched.cover \
	nel_ctu_ipm.prove \
	nel_ctu_ipm.induct \
	nel_ctu_ipm.cover

.PHONY: formal $(addprefix formal_,$(FORMAL_RUNS))
formal: $(addprefix formal_,$(FORMAL_RUNS))
	@echo "formal: all $(words $(FORMAL_RUNS)) runs passed"

# Run one task; an error, a time-out or an undecided result fails like a counterexample
$(addprefix formal_,$(FORMAL_RUNS)): formal_%:
	@mkdir -p $(FORMAL_BUILD)
	@unit=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
	echo "formal: $$unit $$task started"; \
	cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) $(SBY) -f $$unit.sby $$task -d $$dir \
	  > $$dir.log 2>&1; status=$$?; \
	result=$$(grep -o 'DONE ([A-Z]*' $$dir/logfile.txt 2>/dev/null | tail -1 | cut -c7-); \
	echo "formal: $$unit $$task $${result:-ERROR}, see $$dir/logfile.txt"; \
	grep -h 'failed assertion\|unreached cover\|Unreached cover' $$dir/logfile.txt 2>/dev/null; \
	[ $$status -eq 0 ] && [ "$$result" = "PASS" ]

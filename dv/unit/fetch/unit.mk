# Fetch unit test: random ranges, flushes and error responses on every stream

.PHONY: test_fetch
UNIT_TESTS += test_fetch

FETCH_BUILD := $(BUILD)/fetch
FETCH_RUNS := \
	1:+lat=200 \
	2:+lat=0:+flush=1500 \
	3:+lat=0:+errmod=31:+midreset=25000 \
	5:+lat=0:+errmod=31:+midreset=25000:+midreset_cycles=1:+midreset_held \
	4:+lat=200:-GNUM_ENGINES=1:+ranges=200

test_fetch:
	@mkdir -p $(FETCH_BUILD)
	@for run in $(FETCH_RUNS); do \
	  seed=$${run%%:*}; args=$$(echo $${run#*:} | tr ':' ' '); \
	  log=$(FETCH_BUILD)/seed$$seed.log; \
	  echo "test_fetch: seed $$seed $$args"; \
	  $(call sim_run,tb,$(ROOT)/dv/unit/fetch/files.f,$$args,$$seed) > $$log 2>&1; \
	  status=$$?; grep -E 'passed|reset at' $$log; \
	  if [ $$status -ne 0 ] || ! grep -q ' 0 failed' $$log; then \
	    echo "test_fetch: seed $$seed FAILED, see $$log"; exit 1; fi; \
	done
	@echo "test_fetch: all runs passed"

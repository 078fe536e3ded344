# Record writer unit test: random records, drops, overflow and write errors per source

.PHONY: test_out
UNIT_TESTS += test_out

OUT_BUILD := $(BUILD)/out
OUT_RUNS := \
	1:+jobs=20 \
	2:+jobs=20:+errmod=67 \
	3:+jobs=20:+small=60:+blat=0 \
	5:+jobs=16:+midreset=9000 \
	6:+jobs=16:+midreset=9000:+midreset_cycles=1:+midreset_held \
	4:+jobs=30:-GNUM_ENGINES=1

test_out:
	@mkdir -p $(OUT_BUILD)
	@for run in $(OUT_RUNS); do \
	  seed=$${run%%:*}; args=$$(echo $${run#*:} | tr ':' ' '); \
	  log=$(OUT_BUILD)/seed$$seed.log; \
	  echo "test_out: seed $$seed $$args"; \
	  $(call sim_run,tb,$(ROOT)/dv/unit/out/files.f,$$args,$$seed) > $$log 2>&1; \
	  status=$$?; grep -E 'passed|overflowed|reset at|left out' $$log; \
	  if [ $$status -ne 0 ] || ! grep -q ' 0 failed' $$log; then \
	    echo "test_out: seed $$seed FAILED, see $$log"; exit 1; fi; \
	done
	@echo "test_out: all runs passed"

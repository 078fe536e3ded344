# Header path unit test

HDR_UNIT_DIR := dv/unit/hdr
HDR_UNIT_BUILD := $(BUILD)/hdr
HDR_UNIT_SOURCES := rtl/common/macros/fakeram_256x128.v rtl/common/macros/fakeram_256x64.v \
  rtl/common/nel_ram_sp.v rtl/common/nel_ram_hold.v rtl/common/nel_ram_dp.v rtl/common/nel_fifo.v \
  rtl/hdr/nel_hdr_bits.v rtl/hdr/nel_hdr_rps.v rtl/hdr/nel_hdr_scl.v rtl/hdr/nel_hdr_ptl.v rtl/hdr/nel_hdr_sps_lt.v rtl/hdr/nel_hdr_vui.v \
  rtl/hdr/nel_hdr_sps.v rtl/hdr/nel_hdr_pps.v rtl/hdr/nel_hdr_pwt.v rtl/hdr/nel_hdr_lt.v rtl/hdr/nel_hdr_slice.v rtl/hdr/nel_hdr_slice_tail.v rtl/hdr/nel_hdr_pocs.v rtl/hdr/nel_hdr_entry.v rtl/hdr/nel_hdr_seg.v rtl/hdr/nel_hdr_ps.v rtl/hdr/nel_hdr_job.v \
  rtl/hdr/nel_hdr_pic.v rtl/hdr/nel_hdr_wr.v rtl/hdr/nel_hdr.v \
  dv/checkers/nel_hdr_chk.sv $(HDR_UNIT_DIR)/tb_hdr.sv

# Case sets, the build limit each runs with, and the share of cycles in which the
# window withholds bytes that are left
HDR_UNIT_SETS := natural:8192:0 crafted:8192:0 syntax:8192:0 errors:8192:0 damaged:8192:0 reset:8192:0 \
  size_large:8192:0 size_small:4096:0 short:8192:0 rext:8192:0 rext_errors:8192:0 ts_tools:8192:0 crafted:8192:60 \
  syntax:8192:60 errors:8192:30 rext:8192:60 ts_tools:8192:60 ts_resend:8192:0 ts_resend:8192:60 ts_midpic:8192:0 \
  rice:8192:0 rice:8192:60 rice_resend:8192:0 rice_resend:8192:60 align:8192:0 align:8192:60 align_resend:8192:0 \
  align_resend:8192:60 slots:8192:0 slots:8192:60 slots_reset:8192:0 slots_reset:8192:60 slice_checks:8192:0 \
  slice_checks:8192:60 later_pps:8192:0 later_pps:8192:60 dependent_checks:8192:0 dependent_checks:8192:60

$(HDR_UNIT_BUILD)/files.f: $(HDR_UNIT_SOURCES) $(HDR_UNIT_DIR)/unit.mk
	@mkdir -p $(dir $@)
	@{ echo +incdir+$(ROOT)/rtl/include; echo +incdir+$(ROOT)/rtl/hdr; \
	  for f in $(HDR_UNIT_SOURCES); do echo $(ROOT)/$$f; done; } >$@

$(HDR_UNIT_BUILD)/cases/stamp: $(HDR_UNIT_DIR)/make_streams.py $(HDR_UNIT_DIR)/craft.py $(NELMODEL)
	@mkdir -p $(dir $@)
	python3 $(HDR_UNIT_DIR)/make_streams.py $(dir $@) $(NELMODEL)
	@touch $@

# hdr_sets: case sets to run
define hdr_sets
	@cd $(HDR_UNIT_BUILD) && pass=0; fail=0; \
	for s in $(1); do \
	  name=$${s%%:*}; stall=$${s##*:}; width=$${s#*:}; width=$${width%%:*}; log=$$name-$$stall.log; \
	  echo "test_hdr: $$name, MAX_PIC_WIDTH $$width, window withheld $$stall%"; \
	  $(call sim_run,tb,files.f,-G MAX_PIC_WIDTH=$$width +JOBS=cases/$$name.jobs +EXP=cases/$$name.exp +STALL=$$stall,$(SEED)) \
	    >$$log 2>&1; rc=$$?; \
	  grep -v -e warning -e '^ *$$' $$log | grep -v 'done: error' | tail -n 12; \
	  p=$$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p' $$log | tail -n 1); \
	  f=$$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p' $$log | tail -n 1); \
	  if [ -z "$$p" ]; then p=0; f=1; fi; \
	  if [ $$rc -ne 0 ] && [ "$$f" = 0 ]; then f=1; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

.PHONY: test_hdr
test_hdr: $(HDR_UNIT_BUILD)/files.f $(HDR_UNIT_BUILD)/cases/stamp
	@echo "test_hdr: header path, seed $(SEED)"
	$(call hdr_sets,$(HDR_UNIT_SETS))

UNIT_TESTS += test_hdr

# Make the cases before test_hdr and test_hdr_known run side by side, since both read them
TEST_PREREQS += $(HDR_UNIT_BUILD)/files.f $(HDR_UNIT_BUILD)/cases/stamp

# Cases that fail against the design today, listed in dv/known_failures.txt
HDR_KNOWN_SETS := slots_order:8192:0

.PHONY: test_hdr_known
test_hdr_known: $(HDR_UNIT_BUILD)/files.f $(HDR_UNIT_BUILD)/cases/stamp
	@echo "test_hdr_known: header path cases that fail today, seed $(SEED)"
	$(call hdr_sets,$(HDR_KNOWN_SETS))

UNIT_TESTS += test_hdr_known

# Top-level testbench targets

TB_DIR      := dv/tb
TB_SOURCES  := $(TB_DIR)/nel_axi_if.sv $(TB_DIR)/nel_record_pkg.sv $(TB_DIR)/nel_ts_cov.sv $(TB_DIR)/nel_rice_cov.sv \
               $(TB_DIR)/nel_align_cov.sv $(TB_DIR)/nel_tb_pkg.sv $(TB_DIR)/nel_stream_cov.sv \
               $(TB_DIR)/nel_startup_mon.sv $(TB_DIR)/nel_tb.sv
TB_CHECKERS  = $(sort $(wildcard dv/checkers/*.sv))
TB_BUILD    := $(BUILD)/tb
TB_STREAMS  := $(TB_BUILD)/streams
TB_LOGS     := $(TB_BUILD)/logs
TB_SCRIPT   := dv/scripts/top_streams.py
PYTHON      ?= python3

# File list of one build plus the checkers and the testbench
$(TB_BUILD)/%/tb.f: rtl/nel_%.f $(TB_SOURCES) FORCE
	@mkdir -p $(dir $@)
	@{ cat rtl/nel_$*.f; \
	   for f in $(MACRO_MODELS); do echo $$f; done; \
	   if [ $* = large ]; then echo +define+NEL_LARGE; fi; \
	   for f in $(TB_CHECKERS) $(TB_SOURCES); do echo $$f; done; } >$@.new
	@cmp -s $@.new $@ || mv $@.new $@; rm -f $@.new

# Stream sets and their manifests, made from the reference model
$(TB_STREAMS)/natural_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural --qp $* --frames 2 --out $(TB_STREAMS)/natural --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/perf_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) perf --qp $* --frames 2 --out $(TB_STREAMS)/perf --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/wpp_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural_wpp --qp $* --frames 2 --out $(TB_STREAMS)/wpp --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/gop_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural_gop --qp $* --frames 8 --out $(TB_STREAMS)/gop --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/gop16_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural_gop16 --qp $* --frames 8 --out $(TB_STREAMS)/gop --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/gop32_q%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural_gop32 --qp $* --frames 8 --out $(TB_STREAMS)/gop --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/gop_main10.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) natural_gop_main10 --frames 8 --out $(TB_STREAMS)/gop --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/startup.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) startup --frames 3 --out $(TB_STREAMS)/startup --model $(NELMODEL) --manifest $@

# 4:2:2 and 4:4:4 sets: chroma format name and chroma_format_idc
REXT_FORMATS := 422:2 444:3
rext_idc = $(lastword $(subst :, ,$(filter $(1):%,$(REXT_FORMATS))))

define rext_streams
$$(TB_STREAMS)/rext$(1)_q%.txt: $$(TB_SCRIPT) $$(NELMODEL)
	$$(PYTHON) $$(TB_SCRIPT) natural_rext --chroma $(call rext_idc,$(1)) --qp $$* --frames 2 \
	  --out $$(TB_STREAMS)/rext$(1) --model $$(NELMODEL) --manifest $$@

$$(TB_STREAMS)/rext$(1)_gop.txt: $$(TB_SCRIPT) $$(NELMODEL)
	$$(PYTHON) $$(TB_SCRIPT) natural_rext_gop --chroma $(call rext_idc,$(1)) --qp 22 --qp 37 --frames 4 \
	  --out $$(TB_STREAMS)/rext$(1)_gop --model $$(NELMODEL) --manifest $$@

$$(TB_STREAMS)/perf$(1)_q%.txt: $$(TB_SCRIPT) $$(NELMODEL)
	$$(PYTHON) $$(TB_SCRIPT) perf_rext --chroma $(call rext_idc,$(1)) --qp $$* --frames 2 \
	  --out $$(TB_STREAMS)/perf$(1) --model $$(NELMODEL) --manifest $$@

$$(TB_STREAMS)/aggregate$(1).txt: $$(TB_SCRIPT) $$(NELMODEL)
	$$(PYTHON) $$(TB_SCRIPT) aggregate_rext --chroma $(call rext_idc,$(1)) \
	  --out $$(TB_STREAMS)/aggregate$(1) --model $$(NELMODEL) --manifest $$@
endef
$(foreach f,422 444,$(eval $(call rext_streams,$(f))))

$(TB_STREAMS)/rext444_large.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) large_rext --chroma 3 --bitdepth 10 --out $(TB_STREAMS)/rext444_large \
	  --model $(NELMODEL) --manifest $@

$(TB_STREAMS)/%.txt: $(TB_SCRIPT) $(NELMODEL)
	$(PYTHON) $(TB_SCRIPT) $* --out $(TB_STREAMS)/$* --model $(NELMODEL) --manifest $@

# Random streams per random test; the inter test draws P and B slices
RANDOM_STREAMS ?= 24

# Test table: name, build, +TEST, manifest (or -), extra plusargs
TOP_TABLE := \
  registers:small:registers:-: \
  queues:small:queues:-: \
  reset:small:reset:-: \
  read_error:small:read_error:-: \
  natural_q22:small:natural:natural_q22:+SET=q22 \
  natural_q37:small:natural:natural_q37:+SET=q37 \
  damaged:small:damaged:damaged: \
  rewrite:small:rewrite:rewrite: \
  ring:small:ring:ring: \
  read_errors:small:read_errors:ring: \
  reset_traffic:small:reset_traffic:ring: \
  selfcheck:small:selfcheck:damaged: \
  random:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_TILES=uniform \
  random_tiles:small:random:-:+RANDOM_COUNT=8;+RANDOM_TILES=nonuniform \
  random_inter:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_INTER=1;+RANDOM_TILES=uniform \
  encoder:small:natural:encoder:+SET=encoder \
  wpp_q22:small:natural:wpp_q22:+SET=wpp_q22 \
  wpp_q37:small:natural:wpp_q37:+SET=wpp_q37 \
  large:large:large:large: \
  gop_q22:small:natural:gop_q22:+SET=gop_q22 \
  gop_q37:small:natural:gop_q37:+SET=gop_q37 \
  gop_main10:small:natural:gop_main10:+SET=gop_main10 \
  gop_large:large:large:gop_large:+SET=gop_large \
  limits_large:large:natural:limits_large: \
  limits_small:small:natural:limits_small: \
  entry_small:small:natural:entry_small: \
  entry_large:large:natural:entry_large: \
  entry_damaged_small:small:damaged:entry_damaged_small: \
  entry_damaged_large:large:damaged:entry_damaged_large: \
  entry_early_small:small:damaged:entry_early_small: \
  entry_early_large:large:damaged:entry_early_large: \
  entry_full_large:large:natural:entry_full_large: \
  startup:small:startup:startup:+READ_LATENCY=200;+READ_JITTER=0;+NO_BACKPRESSURE

# Tests in test_top; the others fail against the design today and run in test_top_known
TOP_TESTS ?= registers queues reset read_error natural_q22 natural_q37 wpp_q22 wpp_q37 rewrite \
             ring reset_traffic random random_inter random_tiles large encoder read_errors damaged \
             limits_large limits_small gop_q22 gop_q37 gop_main10 gop_large entry_small entry_large \
             entry_damaged_small entry_damaged_large entry_early_small entry_early_large startup
TOP_KNOWN ?=

# One escape-heavy picture cut after every byte of its slice data, so that OVERRUN aborts its
# segment all through it
TOP_TABLE += overrun_sweep:small:damaged:overrun_sweep:
TOP_TESTS += overrun_sweep

# The entry-point streams at the full 8192 width take several minutes, so only ENTRY_FULL=1 runs them
ifneq ($(ENTRY_FULL),)
TOP_TESTS += entry_full_large
endif

top_entry = $(filter $(1):%,$(TOP_TABLE))
top_field = $(word $(2),$(subst :, ,$(call top_entry,$(1))))
top_manifest = $(if $(filter -,$(call top_field,$(1),4)),,$(TB_STREAMS)/$(call top_field,$(1),4).txt)

# Tests whose encoder streams are saved and then checked with ffmpeg and the header trace
TOP_STREAM_TESTS := random random_tiles random_inter
top_stream_dir = $(TB_BUILD)/generated/$(1)
top_stream_check = $(if $(filter $(1),$(TOP_STREAM_TESTS)),$(2))

# Random tests with the memory model's knobs, streams pushed in batches, damaged slice data,
# read errors and short record buffers; each has its own seeds
TOP_TABLE += \
  random_fast_memory:small:random:-:+RANDOM_COUNT=8;+RANDOM_SEED=31;+RANDOM_INTER=1;+READ_LATENCY=1;+READ_JITTER=0;+WRITE_LATENCY=1;+READY_PERCENT=100;+RGAP_PERCENT=0;+REC_SKEW \
  random_slow_memory:small:random:-:+RANDOM_COUNT=6;+RANDOM_SEED=32;+RANDOM_INTER=1;+READ_LATENCY=600;+READ_JITTER=300;+WRITE_LATENCY=500;+READY_PERCENT=20;+RGAP_PERCENT=60;+WATCHDOG=2000000 \
  random_damaged:small:random:-:+RANDOM_COUNT=12;+RANDOM_SEED=33;+RANDOM_INTER=1;+RANDOM_DAMAGE=100;+RANDOM_READ_ERRORS=50;+RANDOM_REC_SHORT=30;+RANDOM_WRITE_ERRORS=30;+RANDOM_BS_READ_ERRORS=50 \
  random_large:large:random:-:+RANDOM_COUNT=16;+RANDOM_SEED=34;+RANDOM_INTER=1;+RANDOM_BATCH=4;+RANDOM_DAMAGE=30;+RANDOM_REC_SHORT=20;+RANDOM_WRITE_ERRORS=20;+REC_SKEW;+RANDOM_BS_READ_ERRORS=40
TOP_TESTS += random_fast_memory random_slow_memory random_damaged random_large
TOP_STREAM_TESTS += random_fast_memory random_slow_memory random_damaged random_large

# Random streams that failed against the design, saved from the model's encoder so that both
# simulators decode the same stream: name, encoder options. The damage and errors of each test
# are drawn from its RANDOM_SEED as in the run that found it.
RANDOM_CASES := \
  seed1120~--seed,1120,--width,248,--height,160,--ctb,16,--min-cb,3,--min-tb,2,--max-tb,2,--depth-intra,1,--depth-inter,2,--tiles,4,2,--slices,3,--dep-slices,--pcm,--pcm-sizes,4,4,--pcm-bits,8,10,--scaling,--bypass,--amp,--density,8,--qp,39,--bitdepth,10,--frames,3,--inter \
  seed3520~--seed,3520,--width,136,--height,56,--ctb,16,--min-cb,3,--min-tb,2,--max-tb,3,--depth-intra,2,--depth-inter,2,--tiles,1,3,--nonuniform,--slices,1,--dep-slices,--pcm-sizes,4,4,--pcm-bits,6,8,--bypass,--no-sdh,--qp-delta,--epb-start,--density,26,--qp,22,--bitdepth,8,--frames,3,--inter \
  seed2426~--seed,2426,--width,144,--height,104,--ctb,64,--min-cb,3,--min-tb,2,--max-tb,5,--depth-intra,0,--depth-inter,4,--tiles,1,2,--nonuniform,--slices,4,--pcm-sizes,5,5,--pcm-bits,4,2,--tskip,--no-sdh,--qp-delta,--no-sao,--amp,--epb-start,--density,65,--qp,48,--bitdepth,8,--frames,2,--inter \
  seed3731~--seed,3731,--width,208,--height,64,--ctb,16,--min-cb,4,--min-tb,2,--max-tb,3,--depth-intra,1,--depth-inter,1,--tiles,1,1,--nonuniform,--wpp,--slices,2,--pcm,--pcm-sizes,4,4,--pcm-bits,7,9,--tskip,--scaling,--density,91,--qp,13,--bitdepth,10,--frames,3,--inter \
  seed130~--seed,130,--width,96,--height,152,--ctb,64,--min-cb,3,--min-tb,2,--max-tb,2,--depth-intra,3,--depth-inter,1,--tiles,2,2,--nonuniform,--slices,6,--pcm,--pcm-sizes,3,5,--pcm-bits,2,4,--tskip,--scaling,--no-sdh,--qp-delta,--density,81,--qp,0,--bitdepth,10,--frames,2 \
  seed140~--seed,140,--width,208,--height,128,--ctb,64,--min-cb,3,--min-tb,2,--max-tb,2,--depth-intra,3,--depth-inter,0,--tiles,1,1,--wpp,--slices,1,--dep-slices,--pcm-sizes,4,5,--pcm-bits,10,5,--scaling,--no-sao,--amp,--escapes,--zero-words,--epb-start,--density,62,--qp,17,--bitdepth,10,--frames,2,--inter \
  seed246~--seed,246,--width,256,--height,64,--ctb,64,--min-cb,6,--min-tb,4,--max-tb,4,--depth-intra,2,--depth-inter,2,--tiles,4,1,--nonuniform,--slices,2,--dep-slices,--pcm,--pcm-sizes,5,5,--pcm-bits,4,9,--tskip,--scaling,--no-sao,--escapes,--epb-start,--density,37,--qp,13,--bitdepth,10,--frames,2,--inter \
  seed648~--seed,648,--width,104,--height,16,--ctb,16,--min-cb,3,--min-tb,2,--max-tb,2,--depth-intra,2,--depth-inter,0,--tiles,1,1,--nonuniform,--slices,6,--pcm,--pcm-sizes,4,4,--pcm-bits,7,3,--tskip,--scaling,--escapes,--zero-words,--epb-start,--density,86,--qp,29,--bitdepth,8,--frames,3,--inter \
  wrap7~--seed,7,--width,128,--height,64,--ctb,16,--slices,3,--escapes,--density,70,--qp,8,--frames,2,--wrap-level,1 \
  rext444_depth4~--seed,2,--width,192,--height,128,--ctb,64,--min-cb,6,--min-tb,2,--max-tb,3,--depth-intra,4,--density,80,--qp,30,--chroma,3,--bitdepth,12,--qp-delta,--frames,2 \
  ts14603~--seed,14603,--width,192,--height,48,--ctb,16,--min-cb,4,--min-tb,2,--max-tb,2,--depth-intra,0,--depth-inter,1,--tiles,2,1,--nonuniform,--slices,3,--dep-slices,--pcm,--pcm-sizes,4,4,--pcm-bits,11,12,--tskip,--qp-delta,--zero-words,--density,3,--qp,34,--bitdepth,12,--frames,2,--inter,--chroma,1,--random-ts-tools \
  bs9245~--seed,9245,--width,56,--height,120,--ctb,16,--min-cb,3,--min-tb,2,--max-tb,3,--depth-intra,2,--depth-inter,0,--tiles,1,2,--nonuniform,--slices,3,--dep-slices,--pcm-sizes,4,4,--pcm-bits,10,2,--tskip,--qp-delta,--density,60,--qp,-13,--bitdepth,11,--frames,3,--inter,--chroma,2,--random-ts-tools,--random-rice,--random-align \
  ts13103~--seed,13103,--width,16,--height,56,--ctb,16,--min-cb,3,--min-tb,2,--max-tb,4,--depth-intra,0,--depth-inter,1,--tiles,1,1,--nonuniform,--slices,4,--pcm-sizes,3,4,--pcm-bits,6,1,--tskip,--qp-delta,--no-sao,--amp,--zero-words,--density,9,--qp,34,--bitdepth,10,--frames,2,--inter,--chroma,3,--random-ts-tools

$(TB_STREAMS)/random_cases.txt: $(NELMODEL) $(TB_DIR)/tb.mk
	@mkdir -p $(TB_STREAMS)/random_cases
	@rm -f $@.new; for spec in $(RANDOM_CASES); do \
	  name=$${spec%%~*}; options=$$(echo "$${spec#*~}" | tr ',' ' '); \
	  echo "random_cases: encoding $$name: $$options"; \
	  $(NELMODEL) encode $$options -o $(TB_STREAMS)/random_cases/$$name.bin >$(TB_STREAMS)/random_cases/$$name.log || exit 1; \
	  case $$name in wrap*) \
	    grep -q "^nelmodel: [1-9][0-9]* damaged" $(TB_STREAMS)/random_cases/$$name.log && \
	    $(NELMODEL) decode $(TB_STREAMS)/random_cases/$$name.bin --summary | grep -q "error 0x0[46]" || \
	    { echo "random_cases: $$name has no damaged remaining-level code that the model rejects"; exit 1; };; \
	  esac; \
	  echo "$$name $(TB_STREAMS)/random_cases/$$name.bin" >>$@.new; \
	done; mv $@.new $@

# Cases of the random runs; those in TOP_KNOWN fail against the design today and are listed in
# the README's known issues
TOP_TABLE += \
  random_read_error_header:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed1120.bin;+RANDOM_COUNT=1;+RANDOM_SEED=1120;+RANDOM_READ_ERRORS=100 \
  random_qp_delta_bins:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed3520.bin;+RANDOM_COUNT=1;+RANDOM_SEED=3520;+RANDOM_DAMAGE=100 \
  random_early_end_bins:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed2426.bin;+RANDOM_COUNT=1;+RANDOM_SEED=2426;+RANDOM_DAMAGE=100 \
  random_end_missing_records:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed3731.bin;+RANDOM_COUNT=1;+RANDOM_SEED=3731;+RANDOM_DAMAGE=100 \
  random_pcm_align_bins:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed130.bin;+RANDOM_COUNT=1;+RANDOM_SEED=130;+RANDOM_DAMAGE=100 \
  random_level_range_bins:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed140.bin;+RANDOM_COUNT=1;+RANDOM_SEED=140;+RANDOM_DAMAGE=100 \
  random_overrun_records:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed246.bin;+RANDOM_COUNT=1;+RANDOM_SEED=246;+RANDOM_DAMAGE=100 \
  random_end_start_code:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/seed648.bin;+RANDOM_COUNT=1;+RANDOM_SEED=648;+RANDOM_DAMAGE=100 \
  random_level_wrap:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/wrap7.bin;+RANDOM_COUNT=1;+RANDOM_SEED=7
TOP_TESTS += random_read_error_header random_qp_delta_bins random_early_end_bins \
             random_end_missing_records random_pcm_align_bins random_overrun_records \
             random_level_range_bins random_end_start_code random_level_wrap
TOP_STREAM_TESTS += random_read_error_header random_qp_delta_bins random_early_end_bins \
                    random_end_missing_records random_pcm_align_bins random_level_range_bins \
                    random_overrun_records random_end_start_code

# Header errors after the first slice segment of a job, each followed by a good job
TOP_TABLE += header_errors:small:damaged:header_errors:
TOP_TESTS += header_errors

# Parameter sets of other ids written, rewritten or failed between a set and the pictures that name
# it, and P and B slices with no reference picture used and chroma QP offsets whose sum with the
# PPS offset is out of range, each followed by a good job
TOP_TABLE += \
  ps_slots:small:damaged:ps_slots: \
  ps_slots_large:large:damaged:ps_slots: \
  slice_checks:small:damaged:slice_checks:
TOP_TESTS += ps_slots ps_slots_large slice_checks

# Later slice segments that name another PPS than the picture's first, each followed by a good job,
# on both builds
TOP_TABLE += \
  slice_pps:small:slice_pps:slice_pps: \
  slice_pps_large:large:slice_pps:slice_pps:
TOP_TESTS += slice_pps slice_pps_large

# A dependent segment right after a dropped segment, then a segment that names another PPS. The
# model skips the dependent segment (DEP_SKIPPED) and the design decodes it.
TOP_TABLE += slice_pps_dependent_gap:small:slice_pps:slice_pps_dependent_gap:
TOP_KNOWN += slice_pps_dependent_gap

# Dependent segments after an independent segment whose slice data or last substream starts at or
# past the NAL end, and after other bad and good independent segments, each followed by a good
# job, on both builds
TOP_TABLE += \
  slice_dependent:small:damaged:slice_dependent: \
  slice_dependent_large:large:damaged:slice_dependent:
TOP_TESTS += slice_dependent slice_dependent_large

# Record buffers cut inside the header section and the CTU section, then each job with a whole buffer
TOP_TABLE += rec_overflow:small:overflow:overflow:
TOP_TESTS += rec_overflow

# 4:2:2 and 4:4:4 pictures at 8, 10 and 12 bits, crafted range extension headers with each
# rejection followed by its unedited twin, and a PPS moved from a 4:2:0 SPS to a 4:4:4 one while
# a picture that used it is decoding
TOP_TABLE += \
  rext_pictures:small:natural:rext_pictures:+SET=rext_pictures \
  rext_headers:small:damaged:rext_headers: \
  rext_rewrite:small:rewrite:rext_rewrite:+REWRITE_ALL
TOP_TESTS += rext_pictures rext_headers rext_rewrite

# 4:2:2 and 4:4:4 at 8, 10 and 12 bits: libx265 intra sets per format and QP with slices and
# wavefronts, default-GOP sets per format, one 4:4:4 set on the large build, and random streams
# that draw the chroma format and bit depth beside the other options
REXT_TESTS := rext422_q22 rext422_q37 rext444_q22 rext444_q37 rext422_gop rext444_gop rext444_large \
              random_rext random_rext_inter
TOP_TABLE += \
  rext422_q22:small:natural:rext422_q22:+SET=rext422_q22 \
  rext422_q37:small:natural:rext422_q37:+SET=rext422_q37 \
  rext444_q22:small:natural:rext444_q22:+SET=rext444_q22 \
  rext444_q37:small:natural:rext444_q37:+SET=rext444_q37 \
  rext422_gop:small:natural:rext422_gop:+SET=rext422_gop \
  rext444_gop:small:natural:rext444_gop:+SET=rext444_gop \
  rext444_large:large:large:rext444_large: \
  random_rext:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=5001;+RANDOM_FORMAT=1 \
  random_rext_inter:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=6001;+RANDOM_INTER=1;+RANDOM_FORMAT=1

# A 12-bit 4:4:4 encoder stream of 64x64 CUs split down to 4x4 transform blocks, whose chroma cbfs
# at depth 4 take the fifth context; the random draws rarely reach that depth with a coded cbf
REXT_TESTS += random_rext_depth4
TOP_TABLE += \
  random_rext_depth4:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/rext444_depth4.bin;+RANDOM_COUNT=1;+RANDOM_SEED=2
TOP_TESTS += $(REXT_TESTS)
TOP_STREAM_TESTS += random_rext random_rext_inter random_rext_depth4

# Transform-skip range-extension tools: encoder streams with each tool alone and all together in
# every chroma format, one stream with every tool on the large build, a PPS that turns the tools
# on and off while the previous picture is decoding, and random streams that draw the tools
# beside the other options
TS_TESTS := ts_tools ts_tools_large ts_rewrite random_ts random_ts_inter
TOP_TABLE += \
  ts_tools:small:natural:ts_tools:+SET=ts_tools \
  ts_tools_large:large:natural:ts_tools_large:+SET=ts_tools_large \
  ts_rewrite:small:rewrite:ts_rewrite:+REWRITE_ALL \
  random_ts:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=7001;+RANDOM_FORMAT=1;+RANDOM_TS=1 \
  random_ts_inter:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=8001;+RANDOM_INTER=1;+RANDOM_FORMAT=1;+RANDOM_TS=1
TOP_TESTS += $(TS_TESTS)
TOP_STREAM_TESTS += random_ts random_ts_inter

# A 4:4:4 stream of the random tool draws (seed 13103) with a bit flipped in the last byte of the
# third slice segment of its second picture, which moves rbsp_stop_one_bit within that byte and
# leaves every bin as it was, so the last bit taken after the terminate bin is 0 (EARLY_END)
TOP_TABLE += \
  random_ts_damaged_end:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/ts13103.bin;+RANDOM_COUNT=1;+RANDOM_SEED=13103;+RANDOM_INTER=1;+RANDOM_DAMAGE=100

# A 12-bit 4:2:0 stream of the random draws (seed 14603, no tool drawn, PCM) with a bit flipped in
# the first slice segment of its first picture, so the last bit taken after a pcm_flag of 1 is 0
# (PCM_ALIGN)
TOP_TABLE += \
  random_ts_damaged_pcm:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/ts14603.bin;+RANDOM_COUNT=1;+RANDOM_SEED=14603;+RANDOM_INTER=1;+RANDOM_DAMAGE=100
TOP_TESTS += random_ts_damaged_end random_ts_damaged_pcm
TOP_STREAM_TESTS += random_ts_damaged_end random_ts_damaged_pcm

# Persistent Rice adaptation: encoder streams with the tool beside the transform-skip tools and
# bypassed CUs in every chroma format, with levels that drive cRiceParam to 14, one 4:4:4 stream on
# the large build, counters carried over wavefront rows and into dependent segments with an SPS
# that turns the tool on and off while the previous picture is decoding, and random streams that
# draw the tool beside the other options
RICE_TESTS := rice_tools rice_tools_large rice_sync random_rice random_rice_inter
TOP_TABLE += \
  rice_tools:small:natural:rice_tools:+SET=rice_tools \
  rice_tools_large:large:natural:rice_tools_large:+SET=rice_tools_large \
  rice_sync:small:rewrite:rice_sync:+REWRITE_ALL;+RICE_CARRIED \
  random_rice:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=9041;+RANDOM_FORMAT=1;+RANDOM_TS=1;+RANDOM_RICE=1 \
  random_rice_inter:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=9042;+RANDOM_INTER=1;+RANDOM_FORMAT=1;+RANDOM_TS=1;+RANDOM_RICE=1
TOP_TESTS += $(RICE_TESTS)
TOP_STREAM_TESTS += random_rice random_rice_inter

# Bypass alignment: encoder streams with the tool in every chroma format and bit depth beside
# persistent Rice adaptation, the transform-skip tools, escapes and large levels, one 4:4:4 stream
# on the large build, pictures of wavefronts and dependent segments with an SPS that turns the tool
# on and off while the previous picture is decoding, damaged aligned streams (ALIGN_OFFSET, a code
# that no level fits, the damage kinds of the damaged test and a cut after every byte of a picture)
# that abort inside aligned groups, and random streams that draw the tool beside the other options
ALIGN_TESTS := align_tools align_tools_large align_sync align_damaged align_overrun_sweep \
               random_align random_align_inter random_align_damaged
TOP_TABLE += \
  align_tools:small:natural:align_tools:+SET=align_tools \
  align_tools_large:large:natural:align_tools_large:+SET=align_tools_large \
  align_sync:small:rewrite:align_sync:+REWRITE_ALL;+ALIGN_SEGMENTS \
  align_damaged:small:damaged:align_damaged: \
  align_overrun_sweep:small:damaged:align_overrun_sweep: \
  random_align:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=9043;+RANDOM_FORMAT=1;+RANDOM_TS=1;+RANDOM_RICE=1;+RANDOM_ALIGN=1 \
  random_align_inter:small:random:-:+RANDOM_COUNT=$(RANDOM_STREAMS);+RANDOM_SEED=9044;+RANDOM_INTER=1;+RANDOM_FORMAT=1;+RANDOM_TS=1;+RANDOM_RICE=1;+RANDOM_ALIGN=1 \
  random_align_damaged:small:random:-:+RANDOM_COUNT=12;+RANDOM_SEED=9045;+RANDOM_INTER=1;+RANDOM_FORMAT=1;+RANDOM_TS=1;+RANDOM_RICE=1;+RANDOM_ALIGN=1;+RANDOM_DAMAGE=100;+RANDOM_READ_ERRORS=50;+RANDOM_REC_SHORT=30;+RANDOM_WRITE_ERRORS=30;+RANDOM_BS_READ_ERRORS=50
TOP_TESTS += $(ALIGN_TESTS)
TOP_STREAM_TESTS += random_align random_align_inter random_align_damaged

# An 11-bit stream of the random draws (seed 9245, P and B slices, saved by make, alignment drawn
# off) whose first picture is damaged and ends in OVERRUN while the engine reads the first segment
# of the next picture ahead, and that read meets the bitstream read error drawn for the next
# picture. The abort discards the failed burst, and the next picture reads its bytes again with
# OKAY and completes as the model decodes it.
TOP_TABLE += \
  random_read_ahead_abort:small:random:random_cases:+RANDOM_FILE=$(TB_STREAMS)/random_cases/bs9245.bin;+RANDOM_COUNT=1;+RANDOM_SEED=9245;+RANDOM_INTER=1;+RANDOM_DAMAGE=100;+RANDOM_BS_READ_ERRORS=50
TOP_TESTS += random_read_ahead_abort

# Access units of 0 to 5 bytes between good pictures, on both builds; the pictures that keep an
# engine busy, pushed together on the large build to check which engine takes each; and the busy
# counters against the completions' busy cycles, with pictures pushed one at a time and back to back
TOP_TABLE += \
  short_units:small:short_units:short_units:+WATCHDOG=100000 \
  short_units_large:large:short_units:short_units:+WATCHDOG=100000 \
  dispatch_large:large:dispatch:dispatch:+READ_LATENCY=200;+READ_JITTER=0;+NO_BACKPRESSURE \
  busy_count:small:busy_count:dispatch:+READ_LATENCY=50;+READ_JITTER=0;+NO_BACKPRESSURE \
  busy_count_large:large:busy_count:dispatch:+READ_LATENCY=50;+READ_JITTER=0;+NO_BACKPRESSURE
TOP_TESTS += short_units short_units_large dispatch_large busy_count busy_count_large

# Resets of 1 to 12 cycles in early and late traffic and on an idle block after one picture, each
# followed by an access in its first cycle, the reset values of the registers and a new decode
TOP_TABLE += \
  reset_lengths:small:reset_lengths:ring: \
  reset_lengths_large:large:reset_lengths:ring:
TOP_TESTS += reset_lengths reset_lengths_large

# Saved counters above 56 before reset, then pictures whose wavefront row starts with the saved
# set of a CTB in a segment left out of the access unit, each followed by an idle block and a
# picture without residual, on both builds. In the saved_sets_rows pictures a CTU after the gap
# has its above neighbour in the gap.
TOP_TABLE += \
  saved_sets_reset:small:saved_sets:saved_sets:+SAVED_STAT=61 \
  saved_sets_reset_large:large:saved_sets:saved_sets:+SAVED_STAT=61 \
  saved_sets_rows:small:saved_sets:saved_sets_rows:+SAVED_STAT=61 \
  saved_sets_rows_large:large:saved_sets:saved_sets_rows:+SAVED_STAT=61
TOP_TESTS += saved_sets_reset saved_sets_reset_large saved_sets_rows saved_sets_rows_large

# The saved_sets cases with two tile columns and a partial lower CTB row, whose dependent segment
# after the gap starts at a CTU with its left neighbour in the gap, reading left edge rows that no
# CTU has written since reset
TOP_TABLE += \
  saved_sets_left:small:saved_sets:saved_sets_left:+SAVED_STAT=61 \
  saved_sets_left_large:large:saved_sets:saved_sets_left:+SAVED_STAT=61
TOP_TESTS += saved_sets_left saved_sets_left_large

# Run one test in the simulator: name
top_run = mkdir -p $(TB_LOGS) && \
  $(call top_stream_check,$(1),rm -rf $(call top_stream_dir,$(1)) && mkdir -p $(call top_stream_dir,$(1)) &&) \
  { $(call sim_run,nel_tb,$(TB_BUILD)/$(call top_field,$(1),2)/tb.f,$(MODEL_DPI),$(SEED)) \
  +TEST=$(call top_field,$(1),3) $(if $(call top_manifest,$(1)),+MANIFEST=$(call top_manifest,$(1))) \
  $(call top_stream_check,$(1),+STREAM_DIR=$(call top_stream_dir,$(1))) \
  $(subst ;, ,$(call top_field,$(1),5)) $(TOP_ARGS) >$(TB_LOGS)/$(1).log 2>&1; status=$$?; \
  $(call top_stream_check,$(1),dv/scripts/check_streams.sh $(NELMODEL) $(call top_stream_dir,$(1)) \
    >>$(TB_LOGS)/$(1).log 2>&1 || status=1;) exit $$status; }

# Make the manifests of each suite only, so a set that the model cannot make yet stops only its own
# suite and tests
TOP_BASE_PREREQS = $(if $(TOP_NODEPS),,$(TB_BUILD)/small/tb.f $(TB_BUILD)/large/tb.f $(NELMODEL))
top_prereqs = $(if $(TOP_NODEPS),,$(TOP_BASE_PREREQS) $(foreach t,$(1),$(call top_manifest,$(t))))
TOP_PREREQS = $(call top_prereqs,$(TOP_TESTS))

.PHONY: test_top test_top_known perf cov_top FORCE
FORCE:

# Run tests in parallel, TOP_JOBS at a time, then report each in order
TOP_JOBS ?= $(shell nproc)

define top_suite
	@mkdir -p $(TB_LOGS)
	@for t in $(1); do rm -f $(TB_LOGS)/$$t.rc; done
	@echo "test_top: running $(words $(1)) tests, $(TOP_JOBS) at a time"
	@printf '%s\n' $(1) | xargs -P $(TOP_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory TOP_NODEPS=1 top_{} >/dev/null 2>&1; echo $$? >$(TB_LOGS)/{}.rc; echo "test_top: {} finished"'
	@passed=0; failed=0; \
	for t in $(1); do \
	  if [ "$$(cat $(TB_LOGS)/$$t.rc 2>/dev/null)" = 0 ]; then \
	    passed=$$((passed + 1)); echo "test_top: $$t passed, $$(grep -E '^[0-9]+ passed' $(TB_LOGS)/$$t.log | tail -n 1)"; \
	  else \
	    failed=$$((failed + 1)); echo "test_top: $$t FAILED (log $(TB_LOGS)/$$t.log)"; \
	    grep -m 5 -E 'check failed|error|Error' $(TB_LOGS)/$$t.log | sed 's/^/  /'; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

test_top: $(TOP_PREREQS)
	$(call top_suite,$(TOP_TESTS))

test_top_known: $(call top_prereqs,$(TOP_KNOWN))
	$(if $(strip $(TOP_KNOWN)),$(call top_suite,$(TOP_KNOWN)),@echo "test_top_known: no top-level test is listed as failing")

print-top-known:
	@echo $(TOP_KNOWN)

UNIT_TESTS += test_top

# Measurements: natural QP 22 and QP 37 sets, intra and default GOP (mixed CTB sizes, and CTB 16
# and 32 alone), each source on its own, on the small build, and the aggregate of the intra and
# default-GOP sets on the large build; then the intra 4:2:2 and 4:4:4 sets, held to the same
# targets as 4:2:0, and their aggregates
PERF_TABLE := \
  perf_q22:small:natural:perf_q22:+SET=q22;+PER_SOURCE \
  perf_q37:small:natural:perf_q37:+SET=q37;+PER_SOURCE \
  perf_gop_q22:small:natural:gop_q22:+SET=gop_q22;+PER_SOURCE \
  perf_gop_q37:small:natural:gop_q37:+SET=gop_q37;+PER_SOURCE \
  perf_gop16_q22:small:natural:gop16_q22:+SET=gop16_q22;+PER_SOURCE \
  perf_gop16_q37:small:natural:gop16_q37:+SET=gop16_q37;+PER_SOURCE \
  perf_gop32_q22:small:natural:gop32_q22:+SET=gop32_q22;+PER_SOURCE \
  perf_gop32_q37:small:natural:gop32_q37:+SET=gop32_q37;+PER_SOURCE \
  aggregate:large:aggregate:aggregate: \
  gop_aggregate:large:aggregate:gop_aggregate:+SET=gop_aggregate \
  perf422_q22:small:natural:perf422_q22:+SET=perf422_q22;+PER_SOURCE \
  perf422_q37:small:natural:perf422_q37:+SET=perf422_q37;+PER_SOURCE \
  perf444_q22:small:natural:perf444_q22:+SET=perf444_q22;+PER_SOURCE \
  perf444_q37:small:natural:perf444_q37:+SET=perf444_q37;+PER_SOURCE \
  aggregate422:large:aggregate:aggregate422:+SET=aggregate422 \
  aggregate444:large:aggregate:aggregate444:+SET=aggregate444
PERF_NAMES := $(foreach e,$(PERF_TABLE),$(firstword $(subst :, ,$(e))))
TOP_TABLE += $(PERF_TABLE)
TOP_NAMES := $(foreach e,$(TOP_TABLE),$(firstword $(subst :, ,$(e))))

define top_rule
top_$(1): $$(call top_prereqs,$(1))
	@$$(call top_run,$(1))
endef
$(foreach t,$(TOP_NAMES),$(eval $(call top_rule,$(t))))

# Each set makes its own manifest, so a set that cannot be made fails alone and the others still run
perf: $(TB_BUILD)/small/tb.f $(TB_BUILD)/large/tb.f $(NELMODEL)
	@rm -f $(TB_BUILD)/perf.txt
	@failed=0; for t in $(PERF_NAMES); do \
	  echo "perf: running $$t"; rm -f $(TB_LOGS)/$$t.log; \
	  $(MAKE) --no-print-directory top_$$t || { failed=1; echo "perf: $$t FAILED (log $(TB_LOGS)/$$t.log)" | tee -a $(TB_BUILD)/perf.txt; }; \
	  grep '^perf:' $(TB_LOGS)/$$t.log 2>/dev/null | tee -a $(TB_BUILD)/perf.txt; \
	done; \
	echo "perf: figures in $(TB_BUILD)/perf.txt"; \
	[ $$failed -eq 0 ] && ! grep -q missed $(TB_BUILD)/perf.txt

# Line coverage of the small build in Verilator, over the tests of test_top that run on it
TOP_COV_DIR   := $(TB_BUILD)/cov
TOP_COV_TESTS ?= $(filter-out large limits_large gop_large entry_large entry_full_large,$(TOP_TESTS))

$(TOP_COV_DIR)/Vnel_tb: $(TB_BUILD)/small/tb.f $(NELMODEL_SO) $(TB_SOURCES) $(TB_CHECKERS) $(wildcard rtl/*/*.v rtl/include/*.vh)
	@mkdir -p $(TOP_COV_DIR)
	$(VERILATOR) --binary --timing --coverage-line -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl/include --top-module nel_tb -f $(TB_BUILD)/small/tb.f $(NELMODEL_SO) \
	  -LDFLAGS -Wl,-rpath,$(dir $(NELMODEL_SO)) -CFLAGS -O2 -j $(TOP_JOBS) --Mdir $(TOP_COV_DIR)/obj -o $@

cov_top: $(TOP_COV_DIR)/Vnel_tb $(foreach t,$(TOP_COV_TESTS),$(call top_manifest,$(t)))
	@rm -f $(TOP_COV_DIR)/*.dat $(TOP_COV_DIR)/coverage.dat
	@failed=0; for t in $(TOP_COV_TESTS); do \
	  echo "cov_top: $$t"; \
	  $(TOP_COV_DIR)/Vnel_tb +verilator+seed+$(SEED) +verilator+error+limit+100000 \
	    +verilator+coverage+file+$(TOP_COV_DIR)/$$t.dat \
	    +TEST=$$(echo '$(TOP_TABLE)' | tr ' ' '\n' | grep "^$$t:" | cut -d: -f3) \
	    $$(m=$$(echo '$(TOP_TABLE)' | tr ' ' '\n' | grep "^$$t:" | cut -d: -f4); [ "$$m" = - ] || echo +MANIFEST=$(TB_STREAMS)/$$m.txt) \
	    $$(echo '$(TOP_TABLE)' | tr ' ' '\n' | grep "^$$t:" | cut -d: -f5) \
	    >$(TOP_COV_DIR)/$$t.log 2>&1 || { failed=1; echo "cov_top: $$t FAILED (log $(TOP_COV_DIR)/$$t.log)"; }; \
	done; \
	verilator_coverage --write $(TOP_COV_DIR)/coverage.dat $(TOP_COV_DIR)/*.dat && \
	verilator_coverage --annotate $(TOP_COV_DIR)/annotate $(TOP_COV_DIR)/coverage.dat | tail -n 2; \
	echo "cov_top: coverage data in $(TOP_COV_DIR)/coverage.dat"; \
	exit $$failed

# The coverage build is the small one
TOP_COV_TESTS := $(filter-out random_large ts_tools_large rice_tools_large align_tools_large short_units_large \
                   dispatch_large busy_count_large ps_slots_large slice_pps_large slice_dependent_large \
                   reset_lengths_large saved_sets_reset_large saved_sets_rows_large \
                   saved_sets_left_large,$(TOP_COV_TESTS))

# Make the stream sets of test_top with the other shared test inputs, so that make -j test_prereqs
# makes them side by side instead of test_top making them one after another
TEST_PREREQS += $(TOP_PREREQS)

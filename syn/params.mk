# Nellore-CABAC unit parameters, as nel_top and nel_eng set them
#
# NEL_PARAMS_unit holds the values that both builds give a unit away from its
# defaults, and NEL_SMALL_PARAMS_unit the values of the small build. Pairs of
# name and value, as VERILOG_TOP_PARAMS takes them.

# Set in both builds
NEL_PARAMS_nel_res = TAIL_OVERLAP 1

# Small build, one engine and 4096-pixel line buffers
NEL_SMALL_PARAMS_nel_csr   = NUM_ENGINES 1 MAX_PIC_WIDTH 4096
NEL_SMALL_PARAMS_nel_sched = NUM_ENGINES 1
NEL_SMALL_PARAMS_nel_fetch = NUM_ENGINES 1
NEL_SMALL_PARAMS_nel_out   = NUM_ENGINES 1
NEL_SMALL_PARAMS_nel_hdr   = MAX_PIC_WIDTH 4096
NEL_SMALL_PARAMS_nel_ctu   = MAX_PIC_WIDTH 4096
NEL_SMALL_PARAMS_nel_eng   = MAX_PIC_WIDTH 4096
NEL_SMALL_PARAMS_nel_res   = $(NEL_PARAMS_nel_res)

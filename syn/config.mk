# Nellore-CABAC layout settings, one config for every layout unit
#
# Give NEL_UNIT (the module laid out) and NEL_ROOT (the repository) on the
# make command line. NEL_FILELIST names the file list that is read.

NEL_UNIT     ?= nel_csr
NEL_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NEL_FILELIST ?= $(NEL_ROOT)/rtl/nel_small.f

export DESIGN_NAME     = $(NEL_UNIT)
export DESIGN_NICKNAME = $(NEL_UNIT)
export PLATFORM        = asap7

# Sources and constraints
export VERILOG_FILES       := $(addprefix $(NEL_ROOT)/,$(filter %.v,$(shell cat $(NEL_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(NEL_ROOT)/rtl/include $(NEL_ROOT)/rtl/hdr
export SDC_FILE             = $(NEL_ROOT)/syn/nel.sdc

# Build the units with the small build's parameters
include $(NEL_ROOT)/syn/params.mk
export VERILOG_TOP_PARAMS = $(NEL_SMALL_PARAMS_$(NEL_UNIT))

# RAM macros behind nel_ram_sp and nel_ram_dp
NEL_MACROS = fakeram_256x128 fakeram_256x64 fakeregfile_128x64 \
             fakeregfile_32x46 fakeregfile_64x64
export SYNTH_BLACKBOXES = $(NEL_MACROS)
export ADDITIONAL_LEFS  = $(foreach m,$(NEL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(NEL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*

# Slow and fast corners, timed together
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2
export TNS_END_PERCENT    = 100

# Repair hold to 10 ps after the clock tree and after global routing, because
# detailed routing took 0.6 ps at the BC corner from a path of nel_hdr that
# the repair after global routing had left at 0
export HOLD_SLACK_MARGIN ?= 10

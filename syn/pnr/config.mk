export PLATFORM = asap7
export DESIGN_NAME = chc_dcc
export DESIGN_NICKNAME = chc_dcc_16

export SDC_FILE = $(CHC_ROOT)/syn/chc_dcc.sdc

# array macros of the RAM wrapper
CHC_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CHC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CHC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY ?= 0.60

export NUM_CORES ?= 6

# slack of each corner after global route and at the end
export POST_GLOBAL_ROUTE_TCL = $(CHC_ROOT)/syn/pnr/grt_hook.tcl
export POST_FINAL_REPORT_TCL = $(CHC_ROOT)/syn/pnr/finish_hook.tcl

# recovery and removal checks of the buffered reset
export PRE_CTS_TCL = $(CHC_ROOT)/syn/pnr/reset_timing.tcl

# the hold repair after global route adds about 4,000 buffers to crowded rows, and the rerouting
# that follows fails on congestion, so global route keeps the placement of clock tree synthesis
export SKIP_INCREMENTAL_REPAIR = 1

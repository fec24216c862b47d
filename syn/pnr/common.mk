export PLATFORM = asap7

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

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# every signal pin of the register-file macros sits on M4 at one side edge,
# 0.144 um apart, with the supply rails of the macro 0.048 to 0.096 um inside.
# each pin needs its own stub and via beside the macro, so the macros keep
# 8 um of room left and right. above and below they have no pins
export MACRO_PLACE_HALO = 8 2

# ports crowd the edge next to their logic, and the router could not reach
# pins two tracks apart there, so they are kept four tracks apart
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

export NUM_CORES ?= 5

# pins of the 128x64 register files are moved onto column offsets that route clean
export POST_MACRO_PLACE_TCL = $(CHC_ROOT)/syn/pnr/macro_snap.tcl

# repair after global route aims at 10 ps of hold slack, because the final
# extraction shifts the shortest paths by a few ps and no repair follows it
export HOLD_SLACK_MARGIN = 10

# slack of each corner after global route and at the end
export POST_GLOBAL_ROUTE_TCL = $(CHC_ROOT)/syn/pnr/grt_hook.tcl
export POST_FINAL_REPORT_TCL = $(CHC_ROOT)/syn/pnr/finish_hook.tcl

# recovery and removal checks of the buffered reset
export PRE_CTS_TCL = $(CHC_ROOT)/syn/pnr/reset_timing.tcl

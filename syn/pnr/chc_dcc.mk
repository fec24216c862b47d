export DESIGN_NAME = chc_dcc
export DESIGN_NICKNAME = chc_dcc_16
export SDC_FILE = $(CHC_ROOT)/syn/chc_dcc.sdc

include $(CHC_ROOT)/syn/pnr/common.mk

# with the write parks' line compares at 35% and a density of 0.60 the global
# route overflowed by 6,697 tracks and detailed route left 1,431 violations, so
# the core is larger and placement spreads the cells further
export CORE_UTILIZATION ?= 28
export PLACE_DENSITY ?= 0.50

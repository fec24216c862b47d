export DESIGN_NAME = chc_home
export DESIGN_NICKNAME = chc_home_64
export SDC_FILE = $(CHC_ROOT)/syn/chc_home.sdc

include $(CHC_ROOT)/syn/pnr/common.mk

# the 13,206 ports need about 2,540 um of edge at four tracks apart. the core
# is set below the device's 28% to leave the pins and their wires more room
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.50

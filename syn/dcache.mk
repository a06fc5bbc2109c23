# L1 data cache layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_dcache
export DESIGN_NICKNAME = flg_dcache
export UNIT_INSTANCE   = u_dcache
export SDC_FILE        = $(UNIT_DIR)dcache.sdc

# Ways of the L1, 4 to 8
L1_WAYS ?= 8
export VERILOG_TOP_PARAMS = L1_WAYS $(L1_WAYS)

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

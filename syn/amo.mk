# Atomics unit layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_amo
export DESIGN_NICKNAME = flg_amo
export UNIT_INSTANCE   = u_amo
export SDC_FILE        = $(UNIT_DIR)amo.sdc

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# Uncached path synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_uncached
export DESIGN_NICKNAME = uncached
export UNIT_INSTANCE   = u_uncached

include $(UNIT_DIR)unit.mk

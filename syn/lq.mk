# Load queue synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_lq
export DESIGN_NICKNAME = lq
export UNIT_INSTANCE   = u_lq

include $(UNIT_DIR)unit.mk

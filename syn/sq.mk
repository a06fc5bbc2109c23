# Store queue synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_sq
export DESIGN_NICKNAME = sq
export UNIT_INSTANCE   = u_sq

include $(UNIT_DIR)unit.mk

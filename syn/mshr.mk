# Miss handling synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_mshr
export DESIGN_NICKNAME = mshr
export UNIT_INSTANCE   = u_mshr

include $(UNIT_DIR)unit.mk

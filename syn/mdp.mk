# Memory dependence predictor synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_mdp
export DESIGN_NICKNAME = mdp
export UNIT_INSTANCE   = u_mdp

include $(UNIT_DIR)unit.mk

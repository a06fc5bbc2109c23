# Load pipe 0 synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_load_pipe
export DESIGN_NICKNAME = load_pipe0
export UNIT_INSTANCE   = u_load_pipe0
export VERILOG_TOP_PARAMS = PIPE_INDEX 0

include $(UNIT_DIR)unit.mk

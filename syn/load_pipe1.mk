# Load pipe 1 layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_load_pipe
export DESIGN_NICKNAME = load_pipe1
export UNIT_INSTANCE   = u_load_pipe1
export VERILOG_TOP_PARAMS = PIPE_INDEX 1

# Spread the core for the 3,645 port pins, which need a die perimeter of
# about 350 um, where a core at 50% utilization has 270 um (PPL-0024). At
# 12% about two thirds of the pin positions are used.
export CORE_UTILIZATION  = 12
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# L1 way predictor layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_dcache, because the L1 has 80,780 cells even at 4
# ways. The config names no UNIT_INSTANCE, so make synth skips it. Both load
# pipes have a copy of the predictor, and this is the copy of pipe 1.
export DESIGN_NAME     = flg_way_pred
export DESIGN_NICKNAME = dcache_way_pred1
export UNIT_PARENT     = u_dcache
export UNIT_CHILD      = g_pipe[1].u_way_pred
export SDC_FILE        = $(UNIT_DIR)dcache_way_pred1.sdc

# Make the core twice as tall as it is wide, so that the 84 um tall
# predictor macro with its halo fits a core at 40% utilization
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 2
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# LQ replay selector layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_lq, because the LQ has 374,697 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_replay
export DESIGN_NICKNAME = lq_replay
export UNIT_PARENT     = u_lq
export UNIT_CHILD      = u_replay
export SDC_FILE        = $(UNIT_DIR)lq_replay.sdc

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# LQ entry status layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_lq, because the LQ has 374,697 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_lq_status
export DESIGN_NICKNAME = lq_status
export UNIT_PARENT     = u_lq
export UNIT_CHILD      = u_status
export SDC_FILE        = $(UNIT_DIR)lq_status.sdc

# Spread the core so that its 14,494 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 0.4
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

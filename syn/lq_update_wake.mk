# LQ wake match layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_lq.u_update, because the LQ has 364,715 cells and its
# entry update alone 90,001. The config names no UNIT_INSTANCE, so make synth
# skips it.
export DESIGN_NAME     = flg_lq_update_wake
export DESIGN_NICKNAME = lq_update_wake
export UNIT_PARENT     = u_lq
export UNIT_CHILD      = u_update.u_wake
export SDC_FILE        = $(UNIT_DIR)lq_update_wake.sdc

# Spread the core so that its 4,835 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 4
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

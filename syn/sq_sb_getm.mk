# Store buffer GetM offer layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of the store buffer in u_sq, because the SQ has 287,587
# cells and its store buffer 79,532. The config names no UNIT_INSTANCE, so
# make synth skips it.
export DESIGN_NAME     = flg_sb_getm
export DESIGN_NICKNAME = sq_sb_getm
export UNIT_PARENT     = u_sq
export UNIT_CHILD      = u_sb.u_getm
export SDC_FILE        = $(UNIT_DIR)sq_sb_getm.sdc

# Spread the core so that its 1,343 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# LQ line comparators layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_lq, because the LQ has 374,697 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
# The ordering has one comparator module for each lookup, and this is the one
# of the loss lookup.
export DESIGN_NAME     = flg_lq_line_match
export DESIGN_NICKNAME = lq_line_match
export UNIT_PARENT     = u_lq
export UNIT_CHILD      = u_ordering.g_line_match[0].u_line_match
export SDC_FILE        = $(UNIT_DIR)lq_line_match.sdc

# Spread the core so that its 7,394 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 2.6
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

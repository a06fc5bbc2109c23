# SQ forwarding unit layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_sq, because the SQ has 264,461 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
# The SQ has one forwarding unit for each load pipe, and this is the unit of
# pipe 0.
export DESIGN_NAME     = flg_stlf
export DESIGN_NICKNAME = sq_stlf
export UNIT_PARENT     = u_sq
export UNIT_CHILD      = u_stlf0
export SDC_FILE        = $(UNIT_DIR)sq_stlf.sdc

# Spread the core so that its 19,830 port pins (8,192 of them the store
# buffer's line data) fit on its edges, because the pin placer finds about
# 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 1
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

# MSHR coherence channels layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_mshr, because the unit has 63,172 cells even at its
# smallest build. The config names no UNIT_INSTANCE, so make synth skips it.
# The child holds the coherence arbiter, which is laid out with it.
export DESIGN_NAME     = flg_mshr_coh_port
export DESIGN_NICKNAME = mshr_coh_port
export UNIT_PARENT     = u_mshr
export UNIT_CHILD      = u_coh_port
export SDC_FILE        = $(UNIT_DIR)mshr_coh_port.sdc

# Spread the core so that its 2,620 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 9
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

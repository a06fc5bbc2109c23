# L1 probe logic layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_dcache, because the L1 has 80,780 cells even at 4
# ways. The config names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_dcache_probe
export DESIGN_NICKNAME = dcache_probe
export UNIT_PARENT     = u_dcache
export UNIT_CHILD      = u_probe
export SDC_FILE        = $(UNIT_DIR)dcache_probe.sdc

# Spread the core so that its 7,234 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 7
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

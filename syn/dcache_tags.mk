# L1 tag array layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_dcache, because the L1 has 80,780 cells even at 4
# ways. The config names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_dcache_tags
export DESIGN_NICKNAME = dcache_tags
export UNIT_PARENT     = u_dcache
export UNIT_CHILD      = u_tags
export SDC_FILE        = $(UNIT_DIR)dcache_tags.sdc

# Leave room for the halos of the 64 tag macros, which with a halo of 2 um
# take about 9,800 um2, more than a core at 50% utilization
export CORE_UTILIZATION  = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk

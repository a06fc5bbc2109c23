# L1 tag array layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_dcache, because the L1 has 80,780 cells even at 4
# ways. The config names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_dcache_tags
export DESIGN_NICKNAME = dcache_tags
export UNIT_PARENT     = u_dcache
export UNIT_CHILD      = u_tags
export SDC_FILE        = $(UNIT_DIR)dcache_tags.sdc

# Size the core for the 64 tag macros (6.08 by 11.2 um), which with their
# 2 um halos take about 9,800 um2, and for a ring of port buffers at the
# edges. The macro placer put macros against the edges, where the buffers of
# the 2,816 tag outputs could then not be placed (DPL-0036), so the macros go
# in a grid of 8 by 8 inside a ring of 8 um. The core is 1.5 times as tall
# as it is wide, because the macros are tall.
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 1.5
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

export MACRO_PLACEMENT_TCL = $(UNIT_DIR)macro_grid.tcl
export MACRO_GRID_ROWS     = 8
export MACRO_GRID_COLUMNS  = 8
export MACRO_GRID_MARGIN   = 8

include $(UNIT_DIR)unit.mk

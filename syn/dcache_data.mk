# L1 data array layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_dcache, because the L1 has 80,780 cells even at 4
# ways. The config names no UNIT_INSTANCE, so make synth skips it. The unit's
# synthesis merges this module into flg_dcache, so it is synthesized alone,
# and its port budget comes from the pins of its macros in the block.
export DESIGN_NAME      = flg_dcache_data
export DESIGN_NICKNAME  = dcache_data
export UNIT_PARENT      = u_dcache
export UNIT_CHILD       = u_data
export UNIT_MACRO_PORTS = ce_in=ce[*] addr_in=addr[*] we_in=we[*] wd_in=wdata[*] rd_out=rdata[*]
export SDC_FILE         = $(UNIT_DIR)dcache_data.sdc

# Ways of the L1, 4 to 8
L1_WAYS ?= 8
export VERILOG_TOP_PARAMS = L1_WAYS $(L1_WAYS)

# Leave room for the halos of the 64 data macros, which with a halo of 2 um
# take about 36,400 um2, and for the hold buffers at their inputs
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Place the macros in a grid, because the flow's macro placer stops on an
# assertion in a design without standard cells
export MACRO_PLACEMENT_TCL = $(UNIT_DIR)dcache_data_place.tcl

include $(UNIT_DIR)unit.mk

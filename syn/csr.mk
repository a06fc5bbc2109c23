# CSR unit layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_lsu_csr
export DESIGN_NICKNAME = csr
export UNIT_INSTANCE   = u_csr

# Spread the cells and the 1,979 port pins over a larger core, because the
# detailed route at 50% utilization and a density of 0.60 stalled with 1,711
# violations after two hours
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.50

include $(UNIT_DIR)unit.mk

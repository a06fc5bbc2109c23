# CSR unit synthesis on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = flg_lsu_csr
export DESIGN_NICKNAME = csr
export UNIT_INSTANCE   = u_csr

include $(UNIT_DIR)unit.mk

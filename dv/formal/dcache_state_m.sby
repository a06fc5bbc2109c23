[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_dcache_state_formal flg_pkg.sv flg_plru.sv flg_dcache_state.sv flg_dcache_state_formal.sv
prep -top flg_dcache_state_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_plru.sv
../../rtl/flg_dcache_state.sv
flg_dcache_state_formal.sv

[options]
vcd off
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_dcache_write_formal flg_pkg.sv flg_lsu_if.sv flg_ram_sp_blackbox.sv flg_plru.sv flg_dcache_state.sv flg_dcache_tags.sv flg_dcache_probe.sv flg_way_pred.sv flg_bank_arb.sv flg_dcache_data.sv flg_dcache_lookup.sv flg_dcache_return.sv flg_dcache_write_gate.sv flg_dcache.sv flg_dcache_write_formal.sv
prep -top flg_dcache_write_formal
flatten
setundef -undriven -anyseq

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
flg_ram_sp_blackbox.sv
../../rtl/flg_plru.sv
../../rtl/flg_dcache_state.sv
../../rtl/flg_dcache_tags.sv
../../rtl/flg_dcache_probe.sv
../../rtl/flg_way_pred.sv
../../rtl/flg_bank_arb.sv
../../rtl/flg_dcache_data.sv
../../rtl/flg_dcache_lookup.sv
../../rtl/flg_dcache_return.sv
../../rtl/flg_dcache_write_gate.sv
../../rtl/flg_dcache.sv
flg_dcache_write_formal.sv

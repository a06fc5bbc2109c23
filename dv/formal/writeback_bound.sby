[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top flg_writeback_formal flg_pkg.sv flg_mshr_arb.sv flg_writeback.sv flg_writeback_formal.sv
prep -top flg_writeback_formal
flatten
opt -full
opt_clean

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_mshr_arb.sv
../../rtl/flg_writeback.sv
flg_writeback_formal.sv

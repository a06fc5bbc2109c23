[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G LINE_MASK=195 -G BUSY_BOUND=667 --top flg_mshr_formal flg_pkg.sv flg_lsu_if.sv flg_mshr_entry.sv flg_mshr_alloc.sv flg_mshr_arb.sv flg_mshr_dc_arb.sv flg_fill_buffer.sv flg_writeback.sv flg_snoop.sv flg_coh_arb.sv flg_mshr_notify.sv flg_mshr_coh_port.sv flg_mshr.sv flg_mshr_formal.sv
prep -top flg_mshr_formal
setundef -init -zero
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_mshr_entry.sv
../../rtl/flg_mshr_alloc.sv
../../rtl/flg_mshr_arb.sv
../../rtl/flg_mshr_dc_arb.sv
../../rtl/flg_fill_buffer.sv
../../rtl/flg_writeback.sv
../../rtl/flg_snoop.sv
../../rtl/flg_coh_arb.sv
../../rtl/flg_mshr_notify.sv
../../rtl/flg_mshr_coh_port.sv
../../rtl/flg_mshr.sv
flg_mshr_formal.sv

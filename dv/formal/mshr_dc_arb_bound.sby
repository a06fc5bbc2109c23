[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top flg_mshr_dc_arb_formal flg_pkg.sv flg_lsu_if.sv flg_mshr_entry.sv flg_mshr_arb.sv flg_mshr_dc_arb.sv flg_mshr_dc_arb_formal.sv
prep -top flg_mshr_dc_arb_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_mshr_entry.sv
../../rtl/flg_mshr_arb.sv
../../rtl/flg_mshr_dc_arb.sv
flg_mshr_dc_arb_formal.sv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top flg_coh_arb_formal flg_pkg.sv flg_coh_arb.sv flg_coh_arb_formal.sv
prep -top flg_coh_arb_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_coh_arb.sv
flg_coh_arb_formal.sv

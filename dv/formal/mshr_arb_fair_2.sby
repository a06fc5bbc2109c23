[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G REQUESTERS=2 --top flg_mshr_arb_formal flg_mshr_arb.sv flg_mshr_arb_formal.sv
prep -top flg_mshr_arb_formal

[files]
../../rtl/flg_mshr_arb.sv
flg_mshr_arb_formal.sv

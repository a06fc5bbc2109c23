[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G OWN_BOUND=4 -G GRANT_WAIT=16 -G L2_WAIT=8 -G WRITEBACK_WAIT=155 --top flg_mshr_entry_formal flg_pkg.sv flg_mshr_entry.sv flg_mshr_entry_formal.sv
prep -top flg_mshr_entry_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_mshr_entry.sv
flg_mshr_entry_formal.sv

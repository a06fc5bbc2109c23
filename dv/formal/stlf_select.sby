[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_stlf_formal flg_pkg.sv flg_lsu_if.sv flg_stlf_match.sv flg_stlf.sv flg_formal_start.sv flg_sq_view_env.sv flg_stlf_formal.sv
prep -top flg_stlf_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_stlf_match.sv
../../rtl/flg_stlf.sv
flg_formal_start.sv
flg_sq_view_env.sv
flg_stlf_formal.sv

[options]
mode cover
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_stlf_formal -G COVER=1 flg_pkg.sv flg_lsu_if.sv flg_stlf_match.sv flg_stlf.sv flg_formal_start.sv flg_sq_view_env.sv flg_stlf_formal.sv
prep -top flg_stlf_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_stlf_match.sv
../../rtl/flg_stlf.sv
flg_formal_start.sv
flg_sq_view_env.sv
flg_stlf_formal.sv

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_load_value_formal flg_pkg.sv flg_lsu_if.sv flg_agu.sv flg_split.sv flg_pma.sv flg_pmp.sv flg_load_pipe_align.sv flg_split_load.sv flg_load_pipe_writeback.sv flg_load_pipe.sv flg_stlf_match.sv flg_stlf.sv flg_formal_start.sv flg_sq_view_env.sv flg_load_value_formal.sv
prep -top flg_load_value_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_agu.sv
../../rtl/flg_split.sv
../../rtl/flg_pma.sv
../../rtl/flg_pmp.sv
../../rtl/flg_load_pipe_align.sv
../../rtl/flg_split_load.sv
../../rtl/flg_load_pipe_writeback.sv
../../rtl/flg_load_pipe.sv
../../rtl/flg_stlf_match.sv
../../rtl/flg_stlf.sv
flg_formal_start.sv
flg_sq_view_env.sv
flg_load_value_formal.sv

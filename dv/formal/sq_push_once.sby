[options]
vcd off
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_sq_push_formal -G CHECK=0 flg_pkg.sv flg_lsu_if.sv flg_pma.sv flg_pmp.sv flg_split.sv flg_sta_pipe.sv flg_stlf_match.sv flg_stlf.sv flg_sb_open.sv flg_sq.sv flg_sq_alloc.sv flg_sq_entries.sv flg_sq_address.sv flg_sq_data.sv flg_sq_head.sv flg_formal_start.sv flg_sb_push_rules.sv flg_sq_core_env.sv flg_sq_push_formal.sv
prep -top flg_sq_push_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_pma.sv
../../rtl/flg_pmp.sv
../../rtl/flg_split.sv
../../rtl/flg_sta_pipe.sv
../../rtl/flg_stlf_match.sv
../../rtl/flg_stlf.sv
flg_sb_open.sv
../../rtl/flg_sq.sv
../../rtl/flg_sq_alloc.sv
../../rtl/flg_sq_entries.sv
../../rtl/flg_sq_address.sv
../../rtl/flg_sq_data.sv
../../rtl/flg_sq_head.sv
flg_formal_start.sv
flg_sb_push_rules.sv
flg_sq_core_env.sv
flg_sq_push_formal.sv

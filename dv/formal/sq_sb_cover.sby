[options]
vcd off
mode cover
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_sq_sb_formal -G CHECK=2 flg_pkg.sv flg_lsu_if.sv flg_line_tag_filter.sv flg_pma.sv flg_pmp.sv flg_split.sv flg_sta_pipe.sv flg_stlf_match.sv flg_stlf.sv flg_sb.sv flg_sb_data.sv flg_sb_drain.sv flg_sb_entries.sv flg_sb_getm.sv flg_sb_probe.sv flg_sb_read.sv flg_sb_uncached.sv flg_sq.sv flg_sq_alloc.sv flg_sq_entries.sv flg_sq_address.sv flg_sq_data.sv flg_sq_head.sv flg_formal_start.sv flg_sq_core_env.sv flg_sb_answers.sv flg_sb_l1_env.sv flg_sq_sb_formal.sv
prep -top flg_sq_sb_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_line_tag_filter.sv
../../rtl/flg_pma.sv
../../rtl/flg_pmp.sv
../../rtl/flg_split.sv
../../rtl/flg_sta_pipe.sv
../../rtl/flg_stlf_match.sv
../../rtl/flg_stlf.sv
../../rtl/flg_sb.sv
../../rtl/flg_sb_data.sv
../../rtl/flg_sb_drain.sv
../../rtl/flg_sb_entries.sv
../../rtl/flg_sb_getm.sv
../../rtl/flg_sb_probe.sv
../../rtl/flg_sb_read.sv
../../rtl/flg_sb_uncached.sv
../../rtl/flg_sq.sv
../../rtl/flg_sq_alloc.sv
../../rtl/flg_sq_entries.sv
../../rtl/flg_sq_address.sv
../../rtl/flg_sq_data.sv
../../rtl/flg_sq_head.sv
flg_formal_start.sv
flg_sq_core_env.sv
flg_sb_answers.sv
flg_sb_l1_env.sv
flg_sq_sb_formal.sv

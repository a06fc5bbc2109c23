[options]
vcd off
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_sb_formal -G CHECK=3 flg_pkg.sv flg_lsu_if.sv flg_line_tag_filter.sv flg_sb.sv flg_sb_data.sv flg_sb_drain.sv flg_sb_entries.sv flg_sb_getm.sv flg_sb_probe.sv flg_sb_read.sv flg_sb_uncached.sv flg_formal_start.sv flg_sb_unit_env.sv flg_sb_push_rules.sv flg_sb_answers.sv flg_sb_l1_env.sv flg_sb_formal.sv
prep -top flg_sb_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_line_tag_filter.sv
../../rtl/flg_sb.sv
../../rtl/flg_sb_data.sv
../../rtl/flg_sb_drain.sv
../../rtl/flg_sb_entries.sv
../../rtl/flg_sb_getm.sv
../../rtl/flg_sb_probe.sv
../../rtl/flg_sb_read.sv
../../rtl/flg_sb_uncached.sv
flg_formal_start.sv
flg_sb_unit_env.sv
flg_sb_push_rules.sv
flg_sb_answers.sv
flg_sb_l1_env.sv
flg_sb_formal.sv

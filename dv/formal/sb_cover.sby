[options]
vcd off
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_sb_formal -G CHECK=3 flg_pkg.sv flg_lsu_if.sv flg_line_filter.sv flg_sb.sv flg_sb_push_rules.sv flg_sb_formal.sv
prep -top flg_sb_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_line_filter.sv
../../rtl/flg_sb.sv
flg_sb_push_rules.sv
flg_sb_formal.sv

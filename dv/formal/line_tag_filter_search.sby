[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top flg_line_tag_filter_formal flg_pkg.sv flg_line_tag_filter.sv flg_line_tag_filter_formal.sv
prep -top flg_line_tag_filter_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_line_tag_filter.sv
flg_line_tag_filter_formal.sv

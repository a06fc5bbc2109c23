[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top flg_line_tag_filter_formal flg_pkg.sv flg_line_tag_filter.sv flg_line_tag_filter_formal.sv
prep -top flg_line_tag_filter_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_line_tag_filter.sv
flg_line_tag_filter_formal.sv

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_line_tag_filter_formal -G ENTRIES=16 -G LINE_TAG_WIDTH=12 -G HASH_BITS=24 -G LINE_WIDTH=50 flg_pkg.sv flg_line_tag_filter.sv flg_line_tag_filter_formal.sv
prep -top flg_line_tag_filter_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_line_tag_filter.sv
flg_line_tag_filter_formal.sv

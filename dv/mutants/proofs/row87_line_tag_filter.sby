[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_line_tag_filter_miter -Wno-index-oob flg_pkg.sv flg_line_tag_filter.sv flg_line_tag_filter_gate.sv flg_line_tag_filter_miter.sv
prep -flatten -top flg_line_tag_filter_miter
setundef -zero

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_line_tag_filter.sv
../../../build/mutants/prove/87/flg_line_tag_filter_gate.sv
flg_line_tag_filter_miter.sv

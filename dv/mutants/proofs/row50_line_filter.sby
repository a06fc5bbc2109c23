[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_line_filter_miter -Wno-index-oob flg_pkg.sv flg_line_filter.sv flg_line_filter_gate.sv flg_line_filter_miter.sv
prep -top flg_line_filter_miter

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_line_filter.sv
../../../build/mutants/prove/50/flg_line_filter_gate.sv
flg_line_filter_miter.sv

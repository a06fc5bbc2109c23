[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_lq_mark_miter -Wno-index-oob flg_pkg.sv flg_lq_pick.sv flg_lq_expose.sv flg_lq_expose_gate.sv flg_lq_mark_miter.sv
prep -flatten -top flg_lq_mark_miter
setundef -zero

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_lq_pick.sv
../../../rtl/flg_lq_expose.sv
../../../build/mutants/prove/63/flg_lq_expose_gate.sv
flg_lq_mark_miter.sv

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_dtlb_miss_miter flg_pkg.sv flg_dtlb_miss.sv flg_dtlb_miss_gate.sv flg_dtlb_miss_miter.sv
prep -top flg_dtlb_miss_miter

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_dtlb_miss.sv
../../../build/mutants/prove/15/flg_dtlb_miss_gate.sv
flg_dtlb_miss_miter.sv

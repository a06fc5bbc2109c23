[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_way_pred_miter flg_pkg.sv fakeram_256x128.sv flg_ram_sp.sv flg_way_pred.sv flg_way_pred_gate.sv flg_way_pred_miter.sv
prep -top flg_way_pred_miter

[files]
../../../rtl/flg_pkg.sv
../../../rtl/macros/fakeram_256x128.sv
../../../rtl/flg_ram_sp.sv
../../../rtl/flg_way_pred.sv
../../../build/mutants/prove/19/flg_way_pred_gate.sv
flg_way_pred_miter.sv

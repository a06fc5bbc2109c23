[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_sta_pipe_miter flg_pkg.sv flg_lsu_if.sv flg_split.sv flg_pma.sv flg_pmp.sv flg_sta_pipe.sv flg_sta_pipe_gate.sv flg_sta_pipe_miter.sv
prep -top flg_sta_pipe_miter

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_lsu_if.sv
../../../rtl/flg_split.sv
../../../rtl/flg_pma.sv
../../../rtl/flg_pmp.sv
../../../rtl/flg_sta_pipe.sv
../../../build/mutants/prove/77/flg_sta_pipe_gate.sv
flg_sta_pipe_miter.sv

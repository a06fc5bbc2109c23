[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_stlf_miter flg_pkg.sv flg_lsu_if.sv flg_agu.sv flg_pma.sv flg_pmp.sv flg_split.sv flg_split_load.sv flg_load_pipe_align.sv flg_load_pipe.sv flg_load_pipe_writeback.sv flg_stlf_match.sv flg_stlf.sv flg_stlf_gate.sv flg_stlf_miter.sv
prep -top flg_stlf_miter
setundef -undriven -anyseq

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_lsu_if.sv
../../../rtl/flg_agu.sv
../../../rtl/flg_pma.sv
../../../rtl/flg_pmp.sv
../../../rtl/flg_split.sv
../../../rtl/flg_split_load.sv
../../../rtl/flg_load_pipe_align.sv
../../../rtl/flg_load_pipe.sv
../../../rtl/flg_load_pipe_writeback.sv
../../../rtl/flg_stlf_match.sv
../../../rtl/flg_stlf.sv
../../../build/mutants/prove/28/flg_stlf_gate.sv
flg_stlf_miter.sv

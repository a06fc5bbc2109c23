[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top flg_coh_arb_miter flg_pkg.sv flg_coh_arb.sv flg_coh_arb_miter.sv
prep -top flg_coh_arb_miter

[files]
../../../rtl/flg_pkg.sv
../../../rtl/flg_coh_arb.sv
flg_coh_arb_miter.sv

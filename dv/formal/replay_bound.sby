[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top flg_replay_formal flg_pkg.sv flg_lq_pick.sv flg_replay.sv flg_formal_start.sv flg_replay_formal.sv
prep -top flg_replay_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lq_pick.sv
../../rtl/flg_replay.sv
flg_formal_start.sv
flg_replay_formal.sv

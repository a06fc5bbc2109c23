+incdir+dv/tb
dv/tb/flg_tb_mem_pkg.sv
dv/tb/flg_tb_pkg.sv
dv/tb/flg_tb_mh_pkg.sv
dv/models/flg_l2tlb_model.sv
dv/models/flg_l2_model.sv
dv/tb/flg_tb_mh_core.sv
dv/tb/flg_tb_mh_top.sv

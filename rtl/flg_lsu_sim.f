-f rtl/flg_lsu.f
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/checkers/flg_amo_checker.sv
rtl/checkers/flg_dcache_checker.sv
rtl/checkers/flg_dcache_state_checker.sv
rtl/checkers/flg_dtlb_checker.sv
rtl/checkers/flg_load_pipe_checker.sv
rtl/checkers/flg_load_value_checker.sv
rtl/checkers/flg_hold_checker.sv
rtl/checkers/flg_line_filter_checker.sv
rtl/checkers/flg_operand_hold_checker.sv
rtl/checkers/flg_loss_checker.sv
rtl/checkers/flg_lq_checker.sv
rtl/checkers/flg_lq_wake_checker.sv
rtl/checkers/flg_lsu_csr_checker.sv
rtl/checkers/flg_mshr_bound_checker.sv
rtl/checkers/flg_mshr_checker.sv
rtl/checkers/flg_mshr_dc_arb_checker.sv
rtl/checkers/flg_mshr_entry_checker.sv
rtl/checkers/flg_mshr_progress_checker.sv
rtl/checkers/flg_pmp_checker.sv
rtl/checkers/flg_replay_checker.sv
rtl/checkers/flg_resolve_flush_checker.sv
rtl/checkers/flg_sb_checker.sv
rtl/checkers/flg_sb_delivery_checker.sv
rtl/checkers/flg_sb_drain_checker.sv
rtl/checkers/flg_sq_push_checker.sv
rtl/checkers/flg_split_load_checker.sv
rtl/checkers/flg_split_store_checker.sv
rtl/checkers/flg_sq_checker.sv
rtl/checkers/flg_stlf_checker.sv
rtl/checkers/flg_uncached_checker.sv
rtl/checkers/flg_lsu_cover.sv

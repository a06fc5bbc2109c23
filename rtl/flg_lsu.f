rtl/flg_pkg.sv
rtl/flg_lsu_if.sv
rtl/flg_agu.sv
rtl/flg_amo.sv
rtl/flg_amo_alu.sv
rtl/flg_amo_mux.sv
rtl/flg_bank_arb.sv
rtl/flg_coh_arb.sv
rtl/flg_dcache.sv
rtl/flg_dcache_data.sv
rtl/flg_dcache_lookup.sv
rtl/flg_dcache_probe.sv
rtl/flg_dcache_return.sv
rtl/flg_dcache_state.sv
rtl/flg_dcache_tags.sv
rtl/flg_dcache_write_gate.sv
rtl/flg_dtlb.sv
rtl/flg_dtlb_miss.sv
rtl/flg_fill_buffer.sv
rtl/flg_load_pipe.sv
rtl/flg_load_pipe_writeback.sv
rtl/flg_load_pipe_align.sv
rtl/flg_mdp.sv
rtl/flg_line_tag_filter.sv
rtl/flg_lq.sv
rtl/flg_lq_alloc.sv
rtl/flg_lq_control.sv
rtl/flg_lq_va.sv
rtl/flg_lq_results.sv
rtl/flg_lq_status.sv
rtl/flg_lq_pipe_read.sv
rtl/flg_lq_update.sv
rtl/flg_lq_update_pass.sv
rtl/flg_lq_update_wake.sv
rtl/flg_lq_update_step.sv
rtl/flg_lq_update_va.sv
rtl/flg_lq_update_result.sv
rtl/flg_lq_dependence.sv
rtl/flg_lq_ordering.sv
rtl/flg_lq_order_status.sv
rtl/flg_lq_head.sv
rtl/flg_lq_handover.sv
rtl/flg_lq_line_match.sv
rtl/flg_lq_expose_match.sv
rtl/flg_lq_mark.sv
rtl/flg_lq_loss.sv
rtl/flg_lq_expose.sv
rtl/flg_lq_outcome.sv
rtl/flg_lq_pick.sv
rtl/flg_lq_search.sv
rtl/flg_lsu.sv
rtl/flg_lsu_csr.sv
rtl/flg_mshr.sv
rtl/flg_mshr_alloc.sv
rtl/flg_mshr_arb.sv
rtl/flg_mshr_coh_port.sv
rtl/flg_mshr_dc_arb.sv
rtl/flg_mshr_entry.sv
rtl/flg_mshr_notify.sv
rtl/flg_plru.sv
rtl/flg_pma.sv
rtl/flg_pmp.sv
rtl/flg_ram_sp.sv
rtl/flg_replay.sv
rtl/flg_sb.sv
rtl/flg_sb_data.sv
rtl/flg_sb_drain.sv
rtl/flg_sb_entries.sv
rtl/flg_sb_getm.sv
rtl/flg_sb_probe.sv
rtl/flg_sb_read.sv
rtl/flg_sb_uncached.sv
rtl/flg_snoop.sv
rtl/flg_split.sv
rtl/flg_split_load.sv
rtl/flg_sq.sv
rtl/flg_sq_alloc.sv
rtl/flg_sq_entries.sv
rtl/flg_sq_address.sv
rtl/flg_sq_data.sv
rtl/flg_sq_head.sv
rtl/flg_sta_pipe.sv
rtl/flg_stlf_match.sv
rtl/flg_stlf.sv
rtl/flg_uncached.sv
rtl/flg_way_pred.sv
rtl/flg_writeback.sv

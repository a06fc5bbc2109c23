[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top flg_lq_replay_formal flg_pkg.sv flg_lsu_if.sv flg_line_tag_filter.sv flg_lq_line_match.sv flg_lq_pick.sv flg_replay.sv flg_lq_outcome.sv flg_lq_update.sv flg_lq_update_pass.sv flg_lq_update_wake.sv flg_lq_update_step.sv flg_lq_update_va.sv flg_lq_update_result.sv flg_lq_head.sv flg_lq_dependence.sv flg_lq_handover.sv flg_lq_search.sv flg_lq_expose_match.sv flg_lq_loss.sv flg_lq_expose.sv flg_lq_mark.sv flg_lq_order_status.sv flg_lq_ordering.sv flg_lq_alloc.sv flg_lq_control.sv flg_lq_va.sv flg_lq_results.sv flg_lq_status.sv flg_lq_pipe_read.sv flg_lq.sv flg_formal_start.sv flg_lq_replay_formal.sv
prep -top flg_lq_replay_formal

[files]
../../rtl/flg_pkg.sv
../../rtl/flg_lsu_if.sv
../../rtl/flg_line_tag_filter.sv
../../rtl/flg_lq_line_match.sv
../../rtl/flg_lq_pick.sv
../../rtl/flg_replay.sv
../../rtl/flg_lq_outcome.sv
../../rtl/flg_lq_update.sv
../../rtl/flg_lq_update_pass.sv
../../rtl/flg_lq_update_wake.sv
../../rtl/flg_lq_update_step.sv
../../rtl/flg_lq_update_va.sv
../../rtl/flg_lq_update_result.sv
../../rtl/flg_lq_head.sv
../../rtl/flg_lq_dependence.sv
../../rtl/flg_lq_handover.sv
../../rtl/flg_lq_search.sv
../../rtl/flg_lq_expose_match.sv
../../rtl/flg_lq_loss.sv
../../rtl/flg_lq_expose.sv
../../rtl/flg_lq_mark.sv
../../rtl/flg_lq_order_status.sv
../../rtl/flg_lq_ordering.sv
../../rtl/flg_lq_alloc.sv
../../rtl/flg_lq_control.sv
../../rtl/flg_lq_va.sv
../../rtl/flg_lq_results.sv
../../rtl/flg_lq_status.sv
../../rtl/flg_lq_pipe_read.sv
../../rtl/flg_lq.sv
flg_formal_start.sv
flg_lq_replay_formal.sv

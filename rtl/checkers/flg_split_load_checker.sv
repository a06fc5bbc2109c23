// Split load checker

module flg_split_load_checker #(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int LqPosWidth   = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic                  flush_valid,
    input logic                  first_in_wb,
    input logic                  slow,
    input logic                  second_in_wb,
    input logic [LqPosWidth-1:0] wb_pos,

    input logic writes,
    input logic fault,
    input logic held_done,
    input logic second_done,
    input logic held_fault,
    input logic tval_first,

    input logic reread,
    input logic split_in_wb,
    input logic lookup,
    input logic lookup_split,
    input logic lookup_clean,
    input logic wake_first
);

  // Keep the two parts in consecutive cycles
  a_second_follows :
  assert property (@(posedge clk) disable iff (rst)
      first_in_wb && !slow && !flush_valid ##1 !flush_valid |-> second_in_wb && wb_pos == $past(
      wb_pos
  ))
  else $error("split load: first part not followed by its second part");

  // Write back data only when both parts have it
  a_both_done :
  assert property (@(posedge clk) disable iff (rst)
      second_in_wb && writes && !fault |-> held_done && second_done)
  else $error("split load: data written back without both parts");

  // Report the first part's fault ahead of the second part's
  a_first_fault_first :
  assert property (@(posedge clk) disable iff (rst)
      second_in_wb && writes && held_fault |-> fault && tval_first)
  else $error("split load: first part's fault not reported");

  // Leave the re-read, the wakeup and the MSHRs to whole passes
  a_no_reread :
  assert property (@(posedge clk) disable iff (rst) split_in_wb |-> !reread)
  else $error("split load: part sent to the re-read");

  a_clean_lookup :
  assert property (@(posedge clk) disable iff (rst) lookup && lookup_split |-> lookup_clean)
  else $error("split load: MSHR lookup before both parts passed their checks");

  a_first_no_wake :
  assert property (@(posedge clk) disable iff (rst) !wake_first)
  else $error("split load: first part woke a dependent");

endmodule

bind flg_load_pipe flg_split_load_checker #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_split_load_checker (
    .clk(clk),
    .rst(rst),
    .flush_valid(flush_valid),
    .first_in_wb(u_writeback.wb_report && u_writeback.wb_first),
    .slow(u_writeback.wb_slow_q),
    .second_in_wb(wb_live && u_writeback.wb_second),
    .wb_pos(wb_info_q.pos),
    .writes(u_writeback.wb_writes_now),
    .fault(u_writeback.wb_fault),
    .held_done(u_writeback.u_split_load.held_done),
    .second_done(u_writeback.wb_outcome == flg_pkg::OUTCOME_DONE && (!u_writeback.wb_mispredict_q || u_writeback.wb_slow_q)),
    .held_fault(u_writeback.u_split_load.held_valid_q && u_writeback.u_split_load.held_outcome_q == flg_pkg::OUTCOME_FAULT),
    .tval_first(u_writeback.split_tval == u_writeback.split_first_va && u_writeback.wb_fault_cause == u_writeback.u_split_load.held_cause_q),
    .reread(u_writeback.wb_to_reread),
    .split_in_wb(wb_live && u_writeback.wb_split_q && !u_writeback.wb_slow_q),
    .lookup(miss.lookup_valid),
    .lookup_split(data_info_q.split),
    .lookup_clean(data_info_q.clean),
    .wake_first(tlb_wake && tlb_info_q.split && !tlb_info_q.second)
);

// Load pipe checker

module flg_load_pipe_checker #(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int LqPosWidth   = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic                  issue_ready,
    input logic                  flush_valid,
    input logic [LqPosWidth-1:0] flush_lq_tail,
    input logic                  claimed,
    input logic                  replay_valid,
    input logic                  retry_next,
    input logic                  retry,

    input logic                                   ag_take,
    input logic                                   ag_pair,
    input logic                                   ag_pair_slow,
    input logic                                   second_gap,
    input logic                                   second_pending,
    input logic [                 LqPosWidth-1:0] ag_pos,
    input logic                                   ag_park,
    input logic                                   park_valid,
    input logic [                 LqPosWidth-1:0] park_pos,
    input logic                                   report_valid,
    input logic [flg_pkg::LOAD_OUTCOME_WIDTH-1:0] report_outcome,
    input logic [                 LqPosWidth-1:0] report_pos,
    input logic                                   report_mispredict,

    input logic                           wb_valid,
    input logic [         LqPosWidth-1:0] wb_pos,
    input logic [flg_pkg::DEST_WIDTH-1:0] wb_dest,
    input logic                           wb_writes_now,
    input logic                           reread_writes,
    input logic                           atomic_writes,
    input logic                           reread_needs_l1,
    input logic                           dc_wb_data_valid,

    input logic                           wakeup_valid,
    input logic [flg_pkg::DEST_WIDTH-1:0] wakeup_dest,
    input logic [         LqPosWidth-1:0] wakeup_pos,
    input logic                           cancel_valid,
    input logic [flg_pkg::DEST_WIDTH-1:0] cancel_dest
);

  logic report_done;
  logic report_fault;
  logic past_valid;

  assign report_done  = report_valid && report_outcome == flg_pkg::OUTCOME_DONE;
  assign report_fault = report_valid && report_outcome == flg_pkg::OUTCOME_FAULT;

  always_ff @(posedge clk) begin
    if (rst) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Reset
  assert property (@(posedge clk) rst |-> !issue_ready && !wb_valid && !wakeup_valid &&
                   !cancel_valid && !report_valid && !ag_take)
  else $error("load pipe: output active in reset");

  // Replay only in a claimed cycle
  assert property (@(posedge clk) disable iff (rst) replay_valid |-> claimed)
  else $error("load pipe: replay presented in an unclaimed cycle");

  assert property (@(posedge clk) disable iff (rst) claimed |-> !issue_ready)
  else $error("load pipe: issue ready in a claimed cycle");

  // A bank retry takes the next cycle from new issue and from replays, and retries once
  assert property (@(posedge clk) disable iff (rst) retry |-> !issue_ready && !claimed)
  else $error("load pipe: bank retry met an issue or a replay claim");

  assert property (@(posedge clk) disable iff (rst) retry_next |=> ag_take && ag_pos == $past(
      ag_pos
  ) || flush_valid)
  else $error("load pipe: bank retry did not take the next cycle with the same load");

  // Every pass reports to the LQ in its WB stage, unless it was retried
  assert property (@(posedge clk) disable iff (rst)
                   ag_take && !retry_next && !flush_valid ##1 !flush_valid [* 3] |-> report_valid &&
                   report_pos == $past(
      ag_pos, 3
  ))
  else $error("load pipe: pass lost before its LQ report");

  // A parked issue makes no pass and hands its address to the LQ in the next cycle
  assert property (@(posedge clk) disable iff (rst)
                   ag_park && !flush_valid |=> park_valid && park_pos == $past(
      ag_pos
  ))
  else $error("load pipe: parked load not handed to the LQ");

  assert property (@(posedge clk) disable iff (rst) ag_park |-> !claimed && !retry)
  else $error("load pipe: replay or bank retry parked");

  // A split load reports once, from its second part, a cycle later
  assert property (@(posedge clk) disable iff (rst)
                   ag_pair && !ag_pair_slow && !flush_valid ##1 !flush_valid [* 4] |-> report_valid &&
                   report_pos == $past(
      ag_pos, 4
  ))
  else $error("load pipe: split load lost before its LQ report");

  assert property (@(posedge clk) disable iff (rst)
                   ag_pair_slow && !flush_valid ##1 !flush_valid [* 5] |-> report_valid &&
                   report_pos == $past(
      ag_pos, 5
  ))
  else $error("load pipe: slow split load lost before its LQ report");

  assert property (@(posedge clk) disable iff (rst) ag_pair_slow && !flush_valid |=> second_gap && !issue_ready)
  else $error("load pipe: slow split load without its gap cycle");

  assert property (@(posedge clk) disable iff (rst)
                   ag_pair && !ag_pair_slow && !flush_valid |=> second_pending && !issue_ready)
  else $error("load pipe: split load without its second part in the next cycle");

  assert property (@(posedge clk) disable iff (rst) second_gap && !flush_valid |=> second_pending && !issue_ready)
  else $error("load pipe: slow split load without its second part two cycles later");

  assert property (@(posedge clk) disable iff (rst) (second_pending || second_gap) |-> !ag_take)
  else $error("load pipe: second part of a split load met another pass");

  // One writeback per completed pass
  assert property (@(posedge clk) disable iff (rst)
                   (report_done && !report_mispredict || report_fault) ##1 !flush_valid |->
                   wb_valid && wb_pos == $past(
      report_pos
  ))
  else $error("load pipe: completed pass did not write back in t+4");

  // Delay only a pass that returns data for the re-read. A fault beside a way mispredict
  // writes back at once.
  assert property (@(posedge clk) disable iff (rst)
                   report_done && report_mispredict ##1 !flush_valid ##1 !flush_valid
                   |-> wb_valid && wb_pos == $past(
      report_pos, 2
  ))
  else $error("load pipe: mispredicted pass did not write back in t+5");

  assert property (@(posedge clk) disable iff (rst || !past_valid) wb_valid |-> $past(
      wb_writes_now || reread_writes || atomic_writes
  ))
  else $error("load pipe: writeback without a completed pass");

  // Flushed loads stay silent
  assert property (@(posedge clk) disable iff (rst) wb_valid && flush_valid |-> flg_pkg::position_older(
      flg_pkg::QUEUE_POS_MAX_WIDTH'(wb_pos),
      flg_pkg::QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      LqIndexWidth
  ))
  else $error("load pipe: writeback for a flushed load");

  assert property (@(posedge clk) disable iff (rst) wakeup_valid && flush_valid |-> flg_pkg::position_older(
      flg_pkg::QUEUE_POS_MAX_WIDTH'(wakeup_pos),
      flg_pkg::QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      LqIndexWidth
  ))
  else $error("load pipe: wakeup for a flushed load");

  assert property (@(posedge clk) disable iff (rst) report_valid && flush_valid |-> flg_pkg::position_older(
      flg_pkg::QUEUE_POS_MAX_WIDTH'(report_pos),
      flg_pkg::QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      LqIndexWidth
  ))
  else $error("load pipe: LQ report for a flushed load");

  // One writeback slot
  assert property (@(posedge clk) disable iff (rst) !(wb_writes_now && reread_writes))
  else $error("load pipe: two loads want the writeback port");

  assert property (@(posedge clk) disable iff (rst)
                   !(atomic_writes && (wb_writes_now || reread_writes)))
  else $error("load pipe: an atomic result took a load's writeback slot");

  // Cancel follows a wakeup
  assert property (@(posedge clk) disable iff (rst || !past_valid) cancel_valid |-> $past(
      wakeup_valid
  ) && cancel_dest == $past(
      wakeup_dest
  ))
  else $error("load pipe: cancel without a wakeup in the previous cycle");

  // A wakeup is kept or revoked
  assert property (@(posedge clk) disable iff (rst)
                   wakeup_valid ##1 !cancel_valid && !flush_valid ##1 !flush_valid |->
                   wb_valid && wb_dest == $past(
      wakeup_dest, 2
  ))
  else $error("load pipe: wakeup neither cancelled nor written back");

  // The re-read returns data
  assert property (@(posedge clk) disable iff (rst) reread_needs_l1 |=> dc_wb_data_valid)
  else $error("load pipe: no data from the mispredict re-read");

endmodule

bind flg_load_pipe flg_load_pipe_checker #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_load_pipe_checker (
    .clk              (clk),
    .rst              (rst),
    .issue_ready      (issue_ready),
    .flush_valid      (flush_valid),
    .flush_lq_tail    (flush_lq_tail),
    .claimed          (claimed_q),
    .replay_valid     (lq.replay_valid),
    .retry_next       (retry_next),
    .retry            (retry_q),
    .ag_take          (ag_take && !ag_pair && !ag_park),
    .ag_pair          (ag_pair),
    .ag_pair_slow     (ag_pair && ag_info.slow),
    .second_gap       (second_gap_q),
    .second_pending   (second_pending_q),
    .ag_pos           (ag_pos),
    .ag_park          (ag_park),
    .park_valid       (lq.park_valid),
    .park_pos         (tlb_info_q.pos),
    .report_valid     (lq.wb_valid),
    .report_outcome   (lq.wb_outcome),
    .report_pos       (wb_info_q.pos),
    .report_mispredict(u_writeback.wb_to_reread && !u_writeback.wb_first),
    .wb_valid         (wb_valid),
    .wb_pos           (u_writeback.out_pos_q),
    .wb_dest          (wb_dest),
    .wb_writes_now    (u_writeback.wb_writes_now),
    .reread_writes    (u_writeback.reread_writes),
    .atomic_writes    (u_writeback.atomic_writes),
    .reread_needs_l1  (u_writeback.wb_to_reread && wb_done && !u_writeback.wb_full_forward),
    .dc_wb_data_valid (dc.wb_data_valid),
    .wakeup_valid     (wakeup_valid),
    .wakeup_dest      (wakeup_dest),
    .wakeup_pos       (wake_pos_q),
    .cancel_valid     (cancel_valid),
    .cancel_dest      (cancel_dest)
);

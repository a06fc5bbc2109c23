// Load queue checker

module flg_lq_checker
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    input logic                          dispatch_ready,
    input logic [    DISPATCH_WIDTH-1:0] dispatch_valid,
    input logic [    DISPATCH_WIDTH-1:0] lq_take,
    input logic                          flush_valid,
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic [        LqIndexWidth:0] head,
    input logic [        LqIndexWidth:0] tail,
    input logic [      LqCountWidth-1:0] free_count,

    input logic [LQ_ENTRIES-1:0] entry_free,
    input logic [LQ_ENTRIES-1:0] entry_ready,
    input logic [LQ_ENTRIES-1:0] entry_waiting,
    input logic [LQ_ENTRIES-1:0] entry_in_flight,
    input logic [LQ_ENTRIES-1:0] entry_done,
    input logic [LQ_ENTRIES-1:0] entry_handover,
    input logic [LQ_ENTRIES-1:0] entry_uncached,
    input logic [LQ_ENTRIES-1:0] entry_fault,

    input logic [LOAD_PIPES-1:0][  LQ_ENTRIES-1:0] pick_onehot,
    input logic [LOAD_PIPES-1:0]                   replay_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index,

    input logic [LOAD_PIPES-1:0]                         wb_valid,
    input logic [LOAD_PIPES-1:0][      LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,

    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0]                   stage_valid,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][LqIndexWidth-1:0] stage_lq_index,

    input logic [           LQ_ENTRIES-1:0]                 accept_hit,
    input logic [           LQ_ENTRIES-1:0]                 violation_flagged,
    input logic                                             violation_valid,
    input logic [           LQ_ENTRIES-1:0]                 exposed,
    input logic                                             expose_valid,
    input logic [           LQ_ENTRIES-1:0]                 kill,
    input logic [           LQ_ENTRIES-1:0]                 commit_hit,
    input logic [2**COMMIT_COUNT_WIDTH-1:0][LQ_ENTRIES-1:0] near_head,

    input logic [LQ_ENTRIES-1:0] completed,
    input logic [LQ_ENTRIES-1:0] marked,
    input logic                  oldest_marked,

    input logic                    uncached_done_valid,
    input logic [LqIndexWidth-1:0] uncached_done_lq_index
);

  localparam logic [LqIndexWidth:0] LqEntriesWide = (LqIndexWidth + 1)'(LQ_ENTRIES);

  logic [LqCountWidth-1:0] occupancy;
  logic [LqCountWidth-1:0] span;
  logic [LqCountWidth-1:0] taken;
  logic                    commit_completed;
  logic                    stage_not_waiting;
  logic                    stage_live;
  logic [LqIndexWidth-1:0] stage_entry;

  // Count the queue from both ends
  always_comb begin
    logic [LqIndexWidth+1:0] difference;
    difference = {2'b00, tail[LqIndexWidth-1:0]} - {2'b00, head[LqIndexWidth-1:0]};
    if (head[LqIndexWidth] != tail[LqIndexWidth]) begin
      difference = difference + {1'b0, LqEntriesWide};
    end
    span = LqCountWidth'(difference);
    occupancy = LqCountWidth'(LQ_ENTRIES - $countones(entry_free));
    taken = LqCountWidth'($countones(lq_take));
  end

  // Check the committed heads
  always_comb begin
    logic [LqIndexWidth:0] index;
    commit_completed = 1'b1;
    index = {1'b0, head[LqIndexWidth-1:0]};
    for (int k = 0; k < 3; k++) begin
      if (COMMIT_COUNT_WIDTH'(k) < commit_lq_count && !entry_done[index[LqIndexWidth-1:0]]) begin
        commit_completed = 1'b0;
      end
      index = index + 1'b1;
      if (index == LqEntriesWide) begin
        index = '0;
      end
    end
  end

  // Check the loads in the pipe stages
  always_comb begin
    stage_not_waiting = 1'b1;
    stage_live = 1'b1;
    stage_entry = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int s = 0; s < PIPE_SEARCH_STAGES; s++) begin
        if (stage_valid[p][s] && entry_waiting[stage_lq_index[p][s]]) begin
          stage_not_waiting = 1'b0;
          stage_entry = stage_lq_index[p][s];
        end
        if (stage_valid[p][s] && !entry_in_flight[stage_lq_index[p][s]]) begin
          stage_live  = 1'b0;
          stage_entry = stage_lq_index[p][s];
        end
      end
    end
  end

  // Track answered faults and the oldest marked load
  logic [LQ_ENTRIES-1:0] fault_pending;
  logic [LQ_ENTRIES-1:0] fault_pending_q;
  logic [LQ_ENTRIES-1:0] entry_settled;
  logic                  oldest_expected_q;
  logic [LQ_ENTRIES-1:0] uncached_answered_q;

  // Entries that are neither waiting nor in flight are free, done or held by the atomics unit
  assign entry_settled = ~(entry_waiting | entry_in_flight);
  assign fault_pending = entry_fault & ~entry_settled;

  // Note each load that the uncached path has answered, until it writes back or leaves
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (rst || entry_settled[i]) uncached_answered_q[i] <= 1'b0;
      else if (uncached_done_valid && uncached_done_lq_index == LqIndexWidth'(i))
        uncached_answered_q[i] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_pending_q   <= '0;
      oldest_expected_q <= 1'b0;
    end else begin
      fault_pending_q   <= fault_pending;
      oldest_expected_q <= |(completed & marked & ~commit_hit & ~kill);
    end
  end

  // Dispatch
  a_dispatch_within_free :
  assert property (@(posedge clk) disable iff (rst) taken <= free_count)
  else $error("flg_lq: %0d loads dispatched with %0d entries free", taken, free_count);

  a_dispatch_when_ready :
  assert property (@(posedge clk) disable iff (rst) |dispatch_valid |-> dispatch_ready && !flush_valid)
  else $error("flg_lq: dispatch while not ready or during a flush");

  // Commit
  a_commit_completed :
  assert property (@(posedge clk) disable iff (rst) commit_completed)
  else $error("flg_lq: commit of a load that has not completed");

  a_commit_within_queue :
  assert property (@(posedge clk) disable iff (rst) LqCountWidth'(commit_lq_count) <= occupancy)
  else $error("flg_lq: commit of more loads than the queue holds");

  // Free count
  a_free_count_span :
  assert property (@(posedge clk) disable iff (rst) free_count == LqCountWidth'(LQ_ENTRIES) - span)
  else $error("flg_lq: free count %0d against head and tail span %0d", free_count, span);

  a_free_count_entries :
  assert property (@(posedge clk) disable iff (rst) occupancy == span)
  else $error("flg_lq: %0d live entries against head and tail span %0d", occupancy, span);

  // Replay selection
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe
    a_pick_ready :
    assert property (@(posedge clk) disable iff (rst) (pick_onehot[p] & ~entry_ready) == '0)
    else $error("flg_lq: pipe %0d replay pick of an entry that is not ready", p);

    a_pick_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(pick_onehot[p]))
    else $error("flg_lq: pipe %0d replay pick of several entries", p);

    a_replay_live :
    assert property (@(posedge clk) disable iff (rst)
        replay_valid[p] |-> entry_in_flight[replay_index[p]])
    else $error("flg_lq: pipe %0d replay of an entry that is not in flight", p);

    a_outcome_live :
    assert property (@(posedge clk) disable iff (rst)
        wb_valid[p] |-> entry_in_flight[wb_lq_index[p]])
    else $error("flg_lq: pipe %0d outcome for entry %0d that is not in flight", p, wb_lq_index[p]);

    a_outcome_known :
    assert property (@(posedge clk) disable iff (rst)
        wb_valid[p] |-> wb_outcome[p] <= LOAD_OUTCOME_WIDTH'(OUTCOME_ATOMIC))
    else $error("flg_lq: pipe %0d unknown outcome %0d", p, wb_outcome[p]);
  end

  a_picks_distinct :
  assert property (@(posedge clk) disable iff (rst) (pick_onehot[0] & pick_onehot[1]) == '0)
  else $error("flg_lq: one entry picked for both pipes");

  a_replays_distinct :
  assert property (@(posedge clk) disable iff (rst)
      &replay_valid |-> replay_index[0] != replay_index[1])
  else $error("flg_lq: one entry replayed on both pipes");

  a_outcomes_distinct :
  assert property (@(posedge clk) disable iff (rst) &wb_valid |-> wb_lq_index[0] != wb_lq_index[1])
  else $error("flg_lq: two outcomes for one entry in a cycle");

  // Pipe occupancy
  a_stage_not_waiting :
  assert property (@(posedge clk) disable iff (rst) stage_not_waiting)
  else $error("flg_lq: entry %0d is both waiting and in a pipe", stage_entry);

  a_stage_live :
  assert property (@(posedge clk) disable iff (rst) stage_live)
  else $error("flg_lq: a pipe stage holds entry %0d, which is not in flight", stage_entry);

  // Hand-over and ordering
  a_accept_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(accept_hit))
  else $error("flg_lq: hand-over accepted for several entries");

  a_handover_waiting :
  assert property (@(posedge clk) disable iff (rst) (entry_handover & ~entry_waiting) == '0)
  else $error("flg_lq: entry in hand-over is not waiting");

  a_violation_live :
  assert property (@(posedge clk) disable iff (rst) (violation_flagged & entry_free) == '0)
  else $error("flg_lq: ordering violation flagged on a free entry");

  // Flush and commit after the picks
  a_violation_after_flush :
  assert property (@(posedge clk) disable iff (rst) violation_valid == |(violation_flagged & ~kill))
  else $error("flg_lq: violation pick disagrees with the flush of this cycle");

  a_exposed_not_committed :
  assert property (@(posedge clk) disable iff (rst) (exposed & commit_hit) == '0)
  else $error("flg_lq: an exposed marked load commits before its flush request");

  a_commit_choice :
  assert property (@(posedge clk) disable iff (rst) near_head[commit_lq_count] == commit_hit)
  else $error("flg_lq: oldest marked pick for %0d commits masks other entries", commit_lq_count);

  a_expose_after_flush :
  assert property (@(posedge clk) disable iff (rst) expose_valid == |(exposed & ~kill))
  else $error("flg_lq: exposed load pick disagrees with the flush of this cycle");

  a_oldest_marked_kept :
  assert property (@(posedge clk) disable iff (rst) oldest_marked == oldest_expected_q)
  else $error("flg_lq: oldest marked register disagrees with last cycle's flush and commit");

  // Answered faults
  a_fault_kept :
  assert property (@(posedge clk) disable iff (rst)
      (fault_pending_q & ~fault_pending & ~entry_settled) == '0)
  else
    $error(
        "flg_lq: fault of entries %h lost before its pass reported it",
        fault_pending_q & ~fault_pending & ~entry_settled
    );

  a_uncached_answer_kept :
  assert property (@(posedge clk) disable iff (rst) (uncached_answered_q & entry_uncached) == '0)
  else
    $error(
        "flg_lq: entries %h wait for a second uncached read before writing back",
        uncached_answered_q & entry_uncached
    );

endmodule

bind flg_lq flg_lq_checker #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_flg_lq_checker (
    .clk                   (clk),
    .rst                   (rst),
    .dispatch_ready        (dispatch_ready),
    .dispatch_valid        (dispatch_valid),
    .lq_take               (lq_take),
    .flush_valid           (flush_valid),
    .commit_lq_count       (commit_lq_count),
    .head                  (head_q),
    .tail                  (tail_q),
    .free_count            (free_count_q),
    .entry_free            (entry_free),
    .entry_ready           (entry_ready),
    .entry_waiting         (entry_waiting),
    .entry_in_flight       (entry_in_flight),
    .entry_done            (entry_done),
    .entry_handover        (entry_handover),
    .entry_uncached        (entry_uncached),
    .entry_fault           (entry_fault),
    .pick_onehot           (pick_onehot),
    .replay_valid          (replay_valid),
    .replay_index          (replay_index),
    .wb_valid              (wb_valid),
    .wb_lq_index           (wb_lq_index),
    .wb_outcome            (wb_outcome),
    .stage_valid           (stage_valid),
    .stage_lq_index        (stage_lq_index),
    .accept_hit            (accept_hit),
    .violation_flagged     (violation_flagged),
    .violation_valid       (u_ordering.order_violation_valid),
    .exposed               (u_ordering.u_mark.u_expose.exposed_q),
    .expose_valid          (u_ordering.order_expose_valid),
    .kill                  (kill),
    .commit_hit            (commit_hit),
    .near_head             (u_ordering.u_mark.u_expose.near_head),
    .completed             (u_ordering.u_mark.u_expose.completed),
    .marked                (u_ordering.u_mark.u_expose.marked),
    .oldest_marked         (u_ordering.u_mark.u_expose.oldest_valid_q),
    .uncached_done_valid   (u_update.uncached_done_valid),
    .uncached_done_lq_index(u_update.uncached_done_lq_index)
);

bind flg_lq flg_hold_checker #(
    .NAME   ("flg_lq static fields"),
    .ENTRIES(LQ_ENTRIES),
    .WIDTH  ($bits(static_q) / LQ_ENTRIES)
) u_static_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (static_enable),
    .payload(static_q)
);

bind flg_lq flg_hold_checker #(
    .NAME   ("flg_lq pass results"),
    .ENTRIES(LQ_ENTRIES),
    .WIDTH  ($bits(pass_q) / LQ_ENTRIES)
) u_result_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (result_enable),
    .payload(pass_q)
);

bind flg_lq flg_hold_checker #(
    .NAME   ("flg_lq addresses"),
    .ENTRIES(LQ_ENTRIES),
    .WIDTH  (VA_WIDTH)
) u_va_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (va_enable),
    .payload(entry_va)
);

bind flg_lq flg_hold_checker #(
    .NAME   ("flg_lq control"),
    .ENTRIES(LQ_ENTRIES),
    .WIDTH  ($bits(control_q) / LQ_ENTRIES)
) u_control_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (control_enable),
    .payload(control_q)
);

bind flg_lq flg_hold_checker #(
    .NAME   ("flg_lq dependence store"),
    .ENTRIES(LQ_ENTRIES),
    .WIDTH  (SqPosWidth)
) u_dependence_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (u_dependence.dep_set),
    .payload(u_dependence.dep_pos_q)
);

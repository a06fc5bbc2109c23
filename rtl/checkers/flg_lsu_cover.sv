// Test plan cover points

module flg_lsu_cover
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SB_ENTRIES = 16
) (
    input logic clk,
    input logic rst,

    // Load passes ending in the WB stage
    input logic [LOAD_PIPES-1:0]                         wb_valid,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,

    // Parked loads picked for their replay
    input logic park_picked,

    // Pipe passes and hand-over answers that switch a load to the other alias index
    input logic [LOAD_PIPES:0] resolved_valid,
    input logic [LOAD_PIPES:0] alias_toggle,
    input logic                fill_alias,

    // Way mispredicts and bank conflicts
    input logic [LOAD_PIPES-1:0] way_mispredict,
    input logic [LOAD_PIPES-1:0] bank_conflict,

    // Split loads in their second part's WB stage
    input logic [LOAD_PIPES-1:0] split_second_fault,

    // Line losses that search the LQ
    input logic                  loss_valid,
    input logic                  loss_snoop,
    input logic [LQ_ENTRIES-1:0] mark_set,
    input logic [LOAD_PIPES-1:0] wb_mark,
    input logic                  expose_valid,

    // Reservation and line losses seen by the atomics
    input logic                       reserve_valid,
    input logic [LINE_ADDR_WIDTH-1:0] reserve_line,
    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,
    input logic                       sc_done,
    input logic                       sc_fail,

    // Atomic at the LQ head and the store buffer
    input logic                  head_valid,
    input logic                  head_fault,
    input logic [KIND_WIDTH-1:0] head_kind,
    input logic                  head_aq,
    input logic [SB_ENTRIES-1:0] sb_entry_valid,

    // Snoops held by a lock and MSHR hand-over
    input logic snoop_wait,
    input logic handover_valid,
    input logic handover_accept
);

  // Count the pipes whose pass ended with each outcome
  function automatic logic outcome_seen(input logic [LOAD_OUTCOME_WIDTH-1:0] outcome);
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wb_valid[p] && wb_outcome[p] == outcome) seen = 1'b1;
    end
    return seen;
  endfunction

  // Replay causes
  c_replay_bank_conflict :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_BANK_CONFLICT));
  c_replay_tlb_miss :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_TLB_MISS));
  c_replay_l1_miss :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_L1_MISS));
  c_replay_no_mshr :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_NO_MSHR));
  c_replay_alias :
  cover property (@(posedge clk) disable iff (rst) |(resolved_valid & alias_toggle) || fill_alias);
  c_replay_fwd_wait :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_FWD_WAIT));
  c_replay_dependence :
  cover property (@(posedge clk) disable iff (rst) park_picked);
  c_replay_split :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_SPLIT));
  c_replay_cancelled :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_CANCELLED));
  c_replay_uncached :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_UNCACHED));
  c_replay_atomic :
  cover property (@(posedge clk) disable iff (rst) outcome_seen(OUTCOME_ATOMIC));

  // Way mispredict in the cycle of a bank conflict
  c_mispredict_bank_conflict :
  cover property (@(posedge clk) disable iff (rst) |way_mispredict && |bank_conflict);

  // Split load whose second part faults
  c_split_second_fault :
  cover property (@(posedge clk) disable iff (rst) |split_second_fault);

  // Invalidation marking two or more completed loads of one line, or loads in WB
  c_inval_marks_two_loads :
  cover property (@(posedge clk) disable iff (rst) loss_valid && loss_snoop && $countones(
      {mark_set, wb_mark}
  ) >= 2);

  // Marked load exposed by an older load of its bytes
  c_marked_load_exposed :
  cover property (@(posedge clk) disable iff (rst) expose_valid);

  // Reserved line evicted, then the SC fails
  logic reserve_evicted_q;

  always_ff @(posedge clk) begin
    if (rst || sc_done) reserve_evicted_q <= 1'b0;
    else if (reserve_valid && lost_valid && !lost_snoop && lost_line == reserve_line)
      reserve_evicted_q <= 1'b1;
  end

  c_sc_reserve_evicted :
  cover property (@(posedge clk) disable iff (rst)
      reserve_valid && lost_valid && !lost_snoop && lost_line == reserve_line);
  c_sc_fail_after_eviction :
  cover property (@(posedge clk) disable iff (rst) sc_done && sc_fail && reserve_evicted_q);

  // Acquire AMO at the LQ head with the store buffer full
  c_amo_aq_full_sb :
  cover property (@(posedge clk) disable iff (rst)
      head_valid && !head_fault && mem_kind_e'(head_kind) == KIND_AMO && head_aq &&
      &sb_entry_valid);

  // Snoop held by the lock-out window or a locked line
  c_snoop_lockout_wait :
  cover property (@(posedge clk) disable iff (rst) snoop_wait);

  // Load taking a freed MSHR by direct hand-over
  c_mshr_handover :
  cover property (@(posedge clk) disable iff (rst) handover_valid && handover_accept);

endmodule

bind flg_lsu flg_lsu_cover #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SB_ENTRIES(SB_ENTRIES)
) u_cover (
    .clk(clk),
    .rst(rst),
    .wb_valid(u_lq.wb_valid),
    .wb_outcome(u_lq.wb_outcome),
    .park_picked(|(u_lq.release_ready & (u_lq.pick_onehot[0] | u_lq.pick_onehot[1]))),
    .resolved_valid({handover.done_valid, u_lq.wb_valid}),
    .alias_toggle(u_lq.u_update.u_pass.resolved_alias_toggle),
    .fill_alias(lq_wake.fill_valid && lq_wake.fill_alias),
    .way_mispredict(evt_way_mispredict),
    .bank_conflict(evt_bank_conflict),
    .split_second_fault({
      u_load_pipe1.wb_live && u_load_pipe1.u_writeback.wb_second && u_load_pipe1.wb_fault &&
          u_load_pipe1.u_writeback.u_split_load.held_valid_q &&
          u_load_pipe1.u_writeback.u_split_load.held_outcome_q != flg_pkg::OUTCOME_FAULT,
      u_load_pipe0.wb_live && u_load_pipe0.u_writeback.wb_second && u_load_pipe0.wb_fault &&
          u_load_pipe0.u_writeback.u_split_load.held_valid_q &&
          u_load_pipe0.u_writeback.u_split_load.held_outcome_q != flg_pkg::OUTCOME_FAULT
    }),
    .loss_valid(u_lq.u_ordering.u_mark.u_loss.loss_q),
    .loss_snoop(u_lq.u_ordering.u_mark.u_loss.loss_snoop_q),
    .mark_set(u_lq.u_ordering.u_mark.mark_set),
    .wb_mark(u_lq.u_ordering.u_mark.wb_mark),
    .expose_valid(u_lq.u_ordering.u_mark.expose_valid),
    .reserve_valid(u_amo.reserve_valid),
    .reserve_line(u_amo.reserve_line),
    .lost_valid(sb_coh.lost_valid),
    .lost_snoop(sb_coh.lost_snoop),
    .lost_line(sb_coh.lost_line),
    .sc_done(u_amo.sc_done),
    .sc_fail(u_amo.result_sc_fail),
    .head_valid(atomic.head_valid),
    .head_fault(atomic.head_fault),
    .head_kind(atomic.head_kind),
    .head_aq(atomic.head_aq),
    .sb_entry_valid(u_sq.u_sb.entry_valid),
    .snoop_wait(evt_snoop_wait),
    .handover_valid(handover.valid),
    .handover_accept(handover.accept)
);

// Load queue replay wake and starvation proof

module flg_lq_replay_formal
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int READY_BOUND  = 1,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    input logic [DISPATCH_WIDTH-1:0] dispatch_valid,
    input logic [DISPATCH_WIDTH-1:0][KIND_WIDTH-1:0] dispatch_kind,
    input logic [DISPATCH_WIDTH-1:0][ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input logic [DISPATCH_WIDTH-1:0][DEST_WIDTH-1:0] dispatch_dest,
    input logic [DISPATCH_WIDTH-1:0][SIZE_WIDTH-1:0] dispatch_size,
    input logic [DISPATCH_WIDTH-1:0] dispatch_unsigned,
    input logic [DISPATCH_WIDTH-1:0] dispatch_aq,
    input logic [DISPATCH_WIDTH-1:0][AMO_OP_WIDTH-1:0] dispatch_amo_op,
    input logic [SqIndexWidth:0] sq_tail,
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic [ROB_ID_WIDTH-1:0] oldest_rob_id,
    input logic flush_valid,
    input logic [LqIndexWidth:0] flush_lq_tail,
    // Pipe, MSHR, DTLB, SQ, predictor and uncached answers
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] pipe_ag_lq_index,
    input logic [LOAD_PIPES-1:0] pipe_wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] pipe_wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] pipe_wb_outcome,
    input logic [LOAD_PIPES-1:0][MSHR_ID_WIDTH-1:0] pipe_wb_wait_id,
    input logic [LOAD_PIPES-1:0] pipe_wb_wait_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] pipe_wb_wait_sq_pos,
    input logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] pipe_wb_va,
    input logic [LOAD_PIPES-1:0][PA_WIDTH-1:0] pipe_wb_pa,
    input logic [LOAD_PIPES-1:0] pipe_wb_alias_flip,
    input logic [LOAD_PIPES-1:0] pipe_wb_fwd_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] pipe_wb_fwd_oldest,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] pipe_wb_fwd_mask,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] pipe_wb_byte_mask,
    input logic [LOAD_PIPES-1:0] pipe_wb_atomic_fault,
    input logic [LOAD_PIPES-1:0][CAUSE_WIDTH-1:0] pipe_wb_cause,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] pipe_wb_word2,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] pipe_wb_byte_mask2,
    input logic [LOAD_PIPES-1:0] pipe_wb_alias_flip2,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0] pipe_stage_valid,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][LqIndexWidth-1:0] pipe_stage_lq_index,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][WORD_ADDR_WIDTH-1:0] pipe_stage_word,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][BYTES_PER_WORD-1:0] pipe_stage_byte_mask,
    input logic wake_tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_tlb_refill_id,
    input logic wake_fill_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_fill_mshr_id,
    input logic wake_fill_error,
    input logic wake_fill_alias,
    input logic wake_alloc_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_alloc_mshr_id,
    input logic [LINE_ADDR_WIDTH-1:0] wake_alloc_line,
    input logic wake_lost_valid,
    input logic wake_lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] wake_lost_line,
    input logic handover_accept,
    input logic handover_done_valid,
    input logic [LqIndexWidth-1:0] handover_done_lq_index,
    input logic handover_done_present,
    input logic [MSHR_ID_WIDTH-1:0] handover_done_mshr_id,
    input logic order_search_valid,
    input logic [WORD_ADDR_WIDTH-1:0] order_search_word,
    input logic [BYTES_PER_WORD-1:0] order_search_byte_mask,
    input logic [SqPosWidth-1:0] order_search_sq_pos,
    input logic order_data_ready_valid,
    input logic [SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic order_addr_ready_valid,
    input logic [SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [SqPosWidth-1:0] order_sq_head,
    input logic [DISPATCH_WIDTH-1:0] mdp_predict_valid,
    input logic [DISPATCH_WIDTH-1:0][LqIndexWidth-1:0] mdp_predict_lq_index,
    input logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] mdp_predict_sq_pos,
    input logic mdp_enable,
    input logic uncached_done_valid,
    input logic [LqIndexWidth-1:0] uncached_done_lq_index,
    input logic uncached_done_error
);

  flg_lq_pipe_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) pipe0 ();
  flg_lq_pipe_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) pipe1 ();
  flg_lq_wake_if wake ();
  flg_handover_if #(.LQ_ENTRIES(LQ_ENTRIES)) handover ();
  flg_order_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) order ();
  flg_mdp_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) mdp ();
  flg_atomic_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) atomic ();
  flg_uncached_load_if #(.LQ_ENTRIES(LQ_ENTRIES)) uncached ();

  // Drive every input of the LQ from the free inputs, apart from split loads and atomics,
  // which are left to their own tests
  assign pipe0.ag_lq_index = pipe_ag_lq_index[0];
  assign pipe0.wb_valid = pipe_wb_valid[0];
  assign pipe0.wb_lq_index = pipe_wb_lq_index[0];
  assign pipe0.wb_outcome = pipe_wb_outcome[0];
  assign pipe0.wb_wait_id = pipe_wb_wait_id[0];
  assign pipe0.wb_wait_any = pipe_wb_wait_any[0];
  assign pipe0.wb_wait_sq_pos = pipe_wb_wait_sq_pos[0];
  assign pipe0.wb_va = pipe_wb_va[0];
  assign pipe0.wb_pa = pipe_wb_pa[0];
  assign pipe0.wb_alias_flip = pipe_wb_alias_flip[0];
  assign pipe0.wb_fwd_any = pipe_wb_fwd_any[0];
  assign pipe0.wb_fwd_oldest = pipe_wb_fwd_oldest[0];
  assign pipe0.wb_fwd_mask = pipe_wb_fwd_mask[0];
  assign pipe0.wb_byte_mask = pipe_wb_byte_mask[0];
  assign pipe0.park_valid = 1'b0;
  assign pipe0.park_lq_index = '0;
  assign pipe0.park_va = '0;
  assign pipe0.wb_atomic_fault = pipe_wb_atomic_fault[0];
  assign pipe0.wb_cause = pipe_wb_cause[0];
  assign pipe0.wb_word2 = pipe_wb_word2[0];
  assign pipe0.wb_byte_mask2 = pipe_wb_byte_mask2[0];
  assign pipe0.wb_alias_flip2 = pipe_wb_alias_flip2[0];
  assign pipe0.stage_valid = pipe_stage_valid[0];
  assign pipe0.stage_lq_index = pipe_stage_lq_index[0];
  assign pipe0.stage_word = pipe_stage_word[0];
  assign pipe0.stage_byte_mask = pipe_stage_byte_mask[0];
  assign pipe0.wb_split = 1'b0;
  assign pipe0.wb_split_checked = 1'b0;
  assign pipe0.wb_wait_second = 1'b0;
  assign pipe0.wb_split_slow = 1'b0;
  assign pipe1.ag_lq_index = pipe_ag_lq_index[1];
  assign pipe1.wb_valid = pipe_wb_valid[1];
  assign pipe1.wb_lq_index = pipe_wb_lq_index[1];
  assign pipe1.wb_outcome = pipe_wb_outcome[1];
  assign pipe1.wb_wait_id = pipe_wb_wait_id[1];
  assign pipe1.wb_wait_any = pipe_wb_wait_any[1];
  assign pipe1.wb_wait_sq_pos = pipe_wb_wait_sq_pos[1];
  assign pipe1.wb_va = pipe_wb_va[1];
  assign pipe1.wb_pa = pipe_wb_pa[1];
  assign pipe1.wb_alias_flip = pipe_wb_alias_flip[1];
  assign pipe1.wb_fwd_any = pipe_wb_fwd_any[1];
  assign pipe1.wb_fwd_oldest = pipe_wb_fwd_oldest[1];
  assign pipe1.wb_fwd_mask = pipe_wb_fwd_mask[1];
  assign pipe1.wb_byte_mask = pipe_wb_byte_mask[1];
  assign pipe1.park_valid = 1'b0;
  assign pipe1.park_lq_index = '0;
  assign pipe1.park_va = '0;
  assign pipe1.wb_atomic_fault = pipe_wb_atomic_fault[1];
  assign pipe1.wb_cause = pipe_wb_cause[1];
  assign pipe1.wb_word2 = pipe_wb_word2[1];
  assign pipe1.wb_byte_mask2 = pipe_wb_byte_mask2[1];
  assign pipe1.wb_alias_flip2 = pipe_wb_alias_flip2[1];
  assign pipe1.stage_valid = pipe_stage_valid[1];
  assign pipe1.stage_lq_index = pipe_stage_lq_index[1];
  assign pipe1.stage_word = pipe_stage_word[1];
  assign pipe1.stage_byte_mask = pipe_stage_byte_mask[1];
  assign pipe1.wb_split = 1'b0;
  assign pipe1.wb_split_checked = 1'b0;
  assign pipe1.wb_wait_second = 1'b0;
  assign pipe1.wb_split_slow = 1'b0;
  assign wake.tlb_refill_valid = wake_tlb_refill_valid;
  assign wake.tlb_refill_id = wake_tlb_refill_id;
  assign wake.fill_valid = wake_fill_valid;
  assign wake.fill_mshr_id = wake_fill_mshr_id;
  assign wake.fill_error = wake_fill_error;
  assign wake.fill_alias = wake_fill_alias;
  assign wake.alloc_valid = wake_alloc_valid;
  assign wake.alloc_mshr_id = wake_alloc_mshr_id;
  assign wake.alloc_line = wake_alloc_line;
  assign wake.lost_valid = wake_lost_valid;
  assign wake.lost_snoop = wake_lost_snoop;
  assign wake.lost_line = wake_lost_line;
  assign handover.accept = handover_accept;
  assign handover.done_valid = handover_done_valid;
  assign handover.done_lq_index = handover_done_lq_index;
  assign handover.done_present = handover_done_present;
  assign handover.done_mshr_id = handover_done_mshr_id;
  assign order.search_valid = order_search_valid;
  assign order.search_word = order_search_word;
  assign order.search_byte_mask = order_search_byte_mask;
  assign order.search_sq_pos = order_search_sq_pos;
  assign order.data_ready_valid = order_data_ready_valid;
  assign order.data_ready_sq_pos = order_data_ready_sq_pos;
  assign order.addr_ready_valid = order_addr_ready_valid;
  assign order.addr_ready_sq_pos = order_addr_ready_sq_pos;
  assign order.sq_head = order_sq_head;
  assign mdp.predict_valid = mdp_predict_valid;
  assign mdp.predict_lq_index = mdp_predict_lq_index;
  assign mdp.predict_sq_pos = mdp_predict_sq_pos;
  assign mdp.enable = mdp_enable;
  assign mdp.tie_valid = '0;
  assign mdp.tie_lq_index = '0;
  assign uncached.done_valid = uncached_done_valid;
  assign uncached.done_lq_index = uncached_done_lq_index;
  assign uncached.done_error = uncached_done_error;
  assign atomic.done_valid = 1'b0;
  assign atomic.done_index = '0;
  assign atomic.resolved_valid = 1'b0;
  assign atomic.resolved_lq_index = '0;
  assign atomic.resolved_va = '0;
  assign atomic.resolved_word = '0;
  assign atomic.resolved_fault = 1'b0;
  assign atomic.resolved_cause = '0;

  logic                    dispatch_ready;
  logic [  LqIndexWidth:0] lq_tail;
  logic [LqCountWidth-1:0] lq_free_count;
  logic                    nonspec_busy;
  logic                    evt_lq_full_search;
  logic                    evt_lq_mark;

  flg_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_lq (
      .clk               (clk),
      .rst               (rst),
      .dispatch_ready    (dispatch_ready),
      .dispatch_valid    (dispatch_valid),
      .dispatch_kind     (dispatch_kind),
      .dispatch_rob_id   (dispatch_rob_id),
      .dispatch_dest     (dispatch_dest),
      .dispatch_size     (dispatch_size),
      .dispatch_unsigned (dispatch_unsigned),
      .dispatch_aq       (dispatch_aq),
      .dispatch_amo_op   (dispatch_amo_op),
      .lq_tail           (lq_tail),
      .lq_free_count     (lq_free_count),
      .sq_tail           (sq_tail),
      .commit_lq_count   (commit_lq_count),
      .oldest_rob_id     (oldest_rob_id),
      .flush_valid       (flush_valid),
      .flush_lq_tail     (flush_lq_tail),
      .pipe0             (pipe0),
      .pipe1             (pipe1),
      .wake              (wake),
      .handover          (handover),
      .order             (order),
      .mdp               (mdp),
      .atomic            (atomic),
      .uncached          (uncached),
      .nonspec_busy      (nonspec_busy),
      .evt_lq_full_search(evt_lq_full_search),
      .evt_lq_mark       (evt_lq_mark)
  );

  // Start in reset
  logic started;

  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  // Gather the pipe passes
  logic [LOAD_PIPES-1:0]                         pass_valid;
  logic [LOAD_PIPES-1:0][      LqIndexWidth-1:0] pass_index;
  logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] pass_outcome;
  logic [LOAD_PIPES-1:0][     MSHR_ID_WIDTH-1:0] pass_wait_id;
  logic [LOAD_PIPES-1:0]                         pass_wait_any;
  logic [LOAD_PIPES-1:0][        SqPosWidth-1:0] pass_wait_sq_pos;

  assign pass_valid       = pipe_wb_valid;
  assign pass_index       = pipe_wb_lq_index;
  assign pass_outcome     = pipe_wb_outcome;
  assign pass_wait_id     = pipe_wb_wait_id;
  assign pass_wait_any    = pipe_wb_wait_any;
  assign pass_wait_sq_pos = pipe_wb_wait_sq_pos;

  logic [LOAD_PIPES-1:0]                   replay_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index;

  assign replay_valid = {pipe1.replay_valid, pipe0.replay_valid};
  assign replay_index = {pipe1.replay_lq_index, pipe0.replay_lq_index};

  // Keep the core, the pipes and the other units to their side of each port: dispatch fits the
  // free entries outside a flush, only a completed head load commits, a flush keeps the loads
  // older than its tail, and a pipe reports one outcome for a load it carries. Split loads and atomics are
  // left to their own tests.
  logic [LqIndexWidth:0] head_pos;
  logic [LqIndexWidth:0] occupancy;

  assign head_pos  = u_lq.head_q;
  assign occupancy = lq_tail - head_pos;

  logic [LQ_ENTRIES-1:0] entry_carried;
  logic [LQ_ENTRIES-1:0] entry_done;

  // Read the entries' control registers as one flat vector and slice the fields out of it, from
  // the replay count at bit 0 up to the state at the top of each entry
  localparam int CountWidth = $clog2(REPLAY_STARVE_LIMIT + 2);
  localparam int SqPosAt = CountWidth + 8;
  localparam int AnyAt = SqPosAt + SqPosWidth;
  localparam int IdAt = AnyAt + 1;
  localparam int CauseAt = IdAt + MSHR_ID_WIDTH;
  localparam int StateAt = CauseAt + 3 + 1;
  localparam int ControlBits = StateAt + 3;

  logic [LQ_ENTRIES*ControlBits-1:0] control_flat;

  assign control_flat = u_lq.control_q;

  // Read the queue's entry summaries and the replay pick as whole vectors
  logic [LQ_ENTRIES-1:0] entry_free;
  logic [LQ_ENTRIES-1:0] entry_ready;
  logic [LQ_ENTRIES-1:0] entry_starved;
  logic [LQ_ENTRIES-1:0] entry_kill;
  logic [LQ_ENTRIES-1:0] entry_commit;
  logic [LQ_ENTRIES-1:0] first_pick;
  logic [LQ_ENTRIES-1:0] pipe0_pick;
  logic                  pipe0_held;

  assign entry_carried = u_lq.entry_in_flight;
  assign entry_done    = u_lq.entry_done;
  assign entry_free    = u_lq.entry_free;
  assign entry_ready   = u_lq.entry_ready;
  assign entry_starved = u_lq.entry_starved;
  assign entry_kill    = u_lq.kill;
  assign entry_commit  = u_lq.commit_hit;
  assign first_pick    = u_lq.u_replay.first_onehot;
  assign pipe0_pick    = u_lq.pick_onehot[0];
  assign pipe0_held    = u_lq.u_replay.hold_q[0];

  always_comb begin
    if (!rst) begin
      assume (LqCountWidth'($countones(dispatch_valid)) <= lq_free_count);
      assume (commit_lq_count <= COMMIT_COUNT_WIDTH'(1));
      if (commit_lq_count != '0) begin
        assume (occupancy != '0);
        assume (entry_done[head_pos[LqIndexWidth-1:0]]);
        assume (!flush_valid);
      end
      if (flush_valid) assume ((LqIndexWidth + 1)'(flush_lq_tail - head_pos) <= occupancy);
      if (flush_valid) assume (dispatch_valid == '0);
      if (pass_valid[0]) begin
        assume (entry_carried[pass_index[0]]);
        assume (pass_outcome[0] <= LOAD_OUTCOME_WIDTH'(OUTCOME_UNCACHED));
      end
      if (pass_valid[1]) begin
        assume (entry_carried[pass_index[1]]);
        assume (pass_outcome[1] <= LOAD_OUTCOME_WIDTH'(OUTCOME_UNCACHED));
      end
      if (pass_valid[0] && pass_valid[1]) assume (pass_index[0] != pass_index[1]);
    end
  end

  // Track one entry, chosen freely
  logic [LqIndexWidth-1:0] tracked;

  always_ff @(posedge clk) tracked <= tracked;

  logic tracked_free;
  logic tracked_ready;
  logic tracked_pass;
  logic tracked_pipe;

  assign tracked_free  = entry_free[tracked];
  assign tracked_ready = entry_ready[tracked];
  assign tracked_pipe  = pass_valid[1] && pass_index[1] == tracked;
  assign tracked_pass  = (pass_valid[0] && pass_index[0] == tracked) || tracked_pipe;

  // Decode the tracked pass's wait from its outcome
  localparam logic [1:0] KindReady = 2'd0;
  localparam logic [1:0] KindTlb = 2'd1;
  localparam logic [1:0] KindFill = 2'd2;
  localparam logic [1:0] KindStore = 2'd3;

  logic                              pass_checked;
  logic          [              1:0] pass_kind;
  logic          [MSHR_ID_WIDTH-1:0] pass_id;
  logic                              pass_any;
  logic          [   SqPosWidth-1:0] pass_sq_pos;
  load_outcome_e                     outcome;

  always_comb begin
    outcome = load_outcome_e'(tracked_pipe ? pass_outcome[1] : pass_outcome[0]);
    pass_id = tracked_pipe ? pass_wait_id[1] : pass_wait_id[0];
    pass_any = tracked_pipe ? pass_wait_any[1] : pass_wait_any[0];
    pass_sq_pos = tracked_pipe ? pass_wait_sq_pos[1] : pass_wait_sq_pos[0];
    pass_checked = 1'b1;
    pass_kind = KindReady;
    unique case (outcome)
      OUTCOME_BANK_CONFLICT, OUTCOME_SPLIT, OUTCOME_CANCELLED: pass_kind = KindReady;
      OUTCOME_TLB_MISS: pass_kind = KindTlb;
      OUTCOME_L1_MISS: pass_kind = KindFill;
      OUTCOME_FWD_WAIT, OUTCOME_DEPENDENCE: pass_kind = KindStore;
      default: pass_checked = 1'b0;
    endcase
  end

  // Match the wake events against a wait
  function automatic logic sq_gone(input logic [SqPosWidth-1:0] pos,
                                   input logic [SqPosWidth-1:0] head);
    return position_older(QUEUE_POS_MAX_WIDTH'(pos), QUEUE_POS_MAX_WIDTH'(head), SqPosWidth - 1);
  endfunction

  logic                          tlb_wake_q;
  logic [DTLB_MISS_ID_WIDTH-1:0] tlb_wake_id_q;
  logic                          fill_wake_q;
  logic [     MSHR_ID_WIDTH-1:0] fill_wake_id_q;
  logic                          data_wake_q;
  logic [        SqPosWidth-1:0] data_wake_pos_q;
  logic                          addr_wake_q;
  logic [        SqPosWidth-1:0] addr_wake_pos_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_wake_q  <= 1'b0;
      fill_wake_q <= 1'b0;
      data_wake_q <= 1'b0;
      addr_wake_q <= 1'b0;
    end else begin
      tlb_wake_q  <= wake_tlb_refill_valid;
      fill_wake_q <= wake_fill_valid;
      data_wake_q <= order_data_ready_valid;
      addr_wake_q <= order_addr_ready_valid;
    end
    tlb_wake_id_q   <= wake_tlb_refill_id;
    fill_wake_id_q  <= wake_fill_mshr_id;
    data_wake_pos_q <= order_data_ready_sq_pos;
    addr_wake_pos_q <= order_addr_ready_sq_pos;
  end

  function automatic logic woken_by(input logic [1:0] kind, input logic [MSHR_ID_WIDTH-1:0] id,
                                    input logic any, input logic [SqPosWidth-1:0] sq_pos,
                                    input logic tlb_valid,
                                    input logic [DTLB_MISS_ID_WIDTH-1:0] tlb_id,
                                    input logic fill_valid, input logic [MSHR_ID_WIDTH-1:0] fill_id,
                                    input logic data_valid, input logic [SqPosWidth-1:0] data_pos,
                                    input logic addr_valid, input logic [SqPosWidth-1:0] addr_pos);
    unique case (kind)
      KindTlb: return tlb_valid && (any || tlb_id == id[DTLB_MISS_ID_WIDTH-1:0]);
      KindFill: return fill_valid && fill_id == id;
      KindStore:
      return (data_valid && data_pos == sq_pos) || (addr_valid && addr_pos == sq_pos) || sq_gone(
          sq_pos, order_sq_head
      );
      default: return 1'b1;
    endcase
  endfunction

  // Record the wait of each pass of the tracked load. A wake in the cycle of the pass or the one
  // before, its DATA stage, counts, because the LQ keeps a window of recent wakes for that.
  logic                     waiting_q;
  logic                     woken_q;
  logic [              1:0] wait_kind_q;
  logic [MSHR_ID_WIDTH-1:0] wait_id_q;
  logic                     wait_any_q;
  logic [   SqPosWidth-1:0] wait_sq_pos_q;
  logic                     pass_woken;
  logic                     later_woken;
  logic [              3:0] woken_cycles;

  assign pass_woken = woken_by(
      pass_kind,
      pass_id,
      pass_any,
      pass_sq_pos,
      wake_tlb_refill_valid,
      wake_tlb_refill_id,
      wake_fill_valid,
      wake_fill_mshr_id,
      order_data_ready_valid,
      order_data_ready_sq_pos,
      order_addr_ready_valid,
      order_addr_ready_sq_pos
  ) || woken_by(
      pass_kind,
      pass_id,
      pass_any,
      pass_sq_pos,
      tlb_wake_q,
      tlb_wake_id_q,
      fill_wake_q,
      fill_wake_id_q,
      data_wake_q,
      data_wake_pos_q,
      addr_wake_q,
      addr_wake_pos_q
  );
  assign later_woken = woken_by(
      wait_kind_q,
      wait_id_q,
      wait_any_q,
      wait_sq_pos_q,
      wake_tlb_refill_valid,
      wake_tlb_refill_id,
      wake_fill_valid,
      wake_fill_mshr_id,
      order_data_ready_valid,
      order_data_ready_sq_pos,
      order_addr_ready_valid,
      order_addr_ready_sq_pos
  );

  always_ff @(posedge clk) begin
    if (rst || entry_kill[tracked] || entry_commit[tracked]) begin
      waiting_q <= 1'b0;
      woken_q   <= 1'b0;
    end else if (tracked_pass) begin
      waiting_q <= pass_checked;
      woken_q   <= pass_checked && pass_woken;
    end else if (tracked_ready || tracked_free) begin
      waiting_q <= 1'b0;
      woken_q   <= 1'b0;
    end else if (waiting_q && later_woken) begin
      woken_q <= 1'b1;
    end
    if (tracked_pass) begin
      wait_kind_q   <= pass_kind;
      wait_id_q     <= pass_id;
      wait_any_q    <= pass_any;
      wait_sq_pos_q <= pass_sq_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !woken_q || tracked_ready || tracked_free) woken_cycles <= '0;
    else if (woken_cycles != 4'hf) woken_cycles <= woken_cycles + 1'b1;
  end

  // Tie the record to the entry's own wait, and the entries to the queue pointers, which the
  // induction cannot find alone: a recorded wait is the entry's wait until the entry is ready,
  // and exactly the entries from head to tail are in use
  logic [LQ_ENTRIES-1:0][2:0] entry_state;
  logic [LQ_ENTRIES-1:0] entry_wrap;
  logic [LQ_ENTRIES-1:0][2:0] entry_cause;
  logic [LQ_ENTRIES-1:0][MSHR_ID_WIDTH-1:0] entry_wait_id;
  logic [LQ_ENTRIES-1:0] entry_wait_any;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] entry_wait_sq_pos;
  logic record_matches;

  for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_wait
    assign entry_state[i] = control_flat[ControlBits*i+StateAt+:3];
    assign entry_wrap[i] = control_flat[ControlBits*i+StateAt-1];
    assign entry_cause[i] = control_flat[ControlBits*i+CauseAt+:3];
    assign entry_wait_id[i] = control_flat[ControlBits*i+IdAt+:MSHR_ID_WIDTH];
    assign entry_wait_any[i] = control_flat[ControlBits*i+AnyAt];
    assign entry_wait_sq_pos[i] = control_flat[ControlBits*i+SqPosAt+:SqPosWidth];
  end

  always_comb begin
    record_matches = entry_state[tracked] == ENTRY_READY;
    if (entry_state[tracked] == ENTRY_WAIT) begin
      unique case (wait_kind_q)
        KindTlb:
        record_matches = entry_cause[tracked] == WAIT_TLB &&
            entry_wait_any[tracked] == wait_any_q &&
            entry_wait_id[tracked][DTLB_MISS_ID_WIDTH-1:0] == wait_id_q[DTLB_MISS_ID_WIDTH-1:0];
        KindFill:
        record_matches = entry_cause[tracked] == WAIT_FILL && entry_wait_id[tracked] == wait_id_q;
        KindStore:
        record_matches = entry_cause[tracked] == WAIT_STORE &&
            entry_wait_sq_pos[tracked] == wait_sq_pos_q;
        default: record_matches = 1'b0;
      endcase
    end
    if (!rst) begin
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        logic [LqIndexWidth:0] distance;
        distance = (LqIndexWidth + 1)'(i) - (LqIndexWidth + 1)'(head_pos[LqIndexWidth-1:0]);
        if (distance[LqIndexWidth]) distance = distance + (LqIndexWidth + 1)'(LQ_ENTRIES);
        assert (entry_free[i] == (entry_state[i] == ENTRY_FREE));
        assert (entry_ready[i] == (entry_state[i] == ENTRY_READY));
        assert (entry_free[i] == (distance >= occupancy));
        assert (entry_free[i] || (LqIndexWidth + 1)'({entry_wrap[i], LqIndexWidth'(i)} - head_pos) <
                occupancy);
      end
      assert (occupancy <= (LqIndexWidth + 1)'(LQ_ENTRIES));
      assert (lq_free_count == LqCountWidth'((LqIndexWidth + 1)'(LQ_ENTRIES) - occupancy));
      // Parks are tied off here, so no load is ever parked
      a_none_parked : assert (u_lq.u_dependence.parked_q == '0);
      a_record_matches : assert (!waiting_q || record_matches);
      a_woken_waits : assert (!woken_q || waiting_q);
    end
  end

  // A woken load is ready again within READY_BOUND cycles
  always_comb begin
    if (!rst) a_ready_after_wake : assert (woken_cycles < 4'(READY_BOUND));
  end

  // Count the tracked load's replays since its dispatch
  logic [4:0] replays;

  always_ff @(posedge clk) begin
    if (rst || tracked_free) replays <= '0;
    else if (replays != 5'h1f)
      replays <= replays + 5'((replay_valid[0] && replay_index[0] == tracked) +
                              (replay_valid[1] && replay_index[1] == tracked));
  end

  // A load replayed past the starvation limit is starved, and a starved load that is the
  // oldest ready one goes to pipe 0 unless pipe 0 is held for a split load
  // The queue counts a pick two cycles before the pipe sees the replay, so its own count never
  // trails the replays seen. Stating this lets the induction close.
  logic [LQ_ENTRIES-1:0][CountWidth-1:0] replay_counts;
  logic [CountWidth-1:0] tracked_count;

  for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_count
    assign replay_counts[i] = control_flat[ControlBits*i+:CountWidth];
  end

  assign tracked_count = replay_counts[tracked];

  // Count the tracked load's picks still on their way to a pipe
  logic [LOAD_PIPES-1:0]                   claim_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] claim_index;
  logic [LOAD_PIPES-1:0]                   present_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] present_index;
  logic [           2:0]                   replays_in_flight;

  assign claim_valid   = u_lq.u_replay.claim_valid;
  assign claim_index   = u_lq.u_replay.claim_index;
  assign present_valid = u_lq.u_replay.present_q;
  assign present_index = u_lq.u_replay.replay_index;

  always_comb begin
    replays_in_flight = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (claim_valid[p] && claim_index[p] == tracked) replays_in_flight = replays_in_flight + 1'b1;
      if (present_valid[p] && present_index[p] == tracked)
        replays_in_flight = replays_in_flight + 1'b1;
    end
  end

  always_comb begin
    if (!rst && !tracked_free) begin
      a_count_range : assert (tracked_count <= CountWidth'(REPLAY_STARVE_LIMIT + 1));
      a_count_covers_replays :
      assert (tracked_count == CountWidth'(REPLAY_STARVE_LIMIT + 1) ||
                                       5'(tracked_count) >= replays + 5'(replays_in_flight));
      a_starved : assert (replays <= 5'(REPLAY_STARVE_LIMIT) || entry_starved[tracked]);
    end
    if (!rst && entry_starved[tracked] && first_pick[tracked] && !pipe0_held) begin
      a_starved_urgent : assert (pipe0_pick[tracked]);
    end
  end

  // Reach each kind of wake, the window, and a load replayed twice
  always_comb begin
    if (!rst) begin
      c_fill_wake : cover (woken_q && wait_kind_q == KindFill && tracked_ready);
      c_tlb_wake : cover (woken_q && wait_kind_q == KindTlb && tracked_ready);
      c_store_wake : cover (woken_q && wait_kind_q == KindStore && tracked_ready);
      c_window_wake :
      cover (tracked_pass && pass_kind == KindFill && !wake_fill_valid &&
                             fill_wake_q && fill_wake_id_q == pass_id);
      c_replayed_twice : cover (replays >= 5'd2 && tracked_ready);
    end
  end

endmodule

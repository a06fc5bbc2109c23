// Load queue

module flg_lq
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    // Dispatch
    output logic                                        dispatch_ready,
    input  logic [DISPATCH_WIDTH-1:0]                   dispatch_valid,
    input  logic [DISPATCH_WIDTH-1:0][  KIND_WIDTH-1:0] dispatch_kind,
    input  logic [DISPATCH_WIDTH-1:0][ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input  logic [DISPATCH_WIDTH-1:0][  DEST_WIDTH-1:0] dispatch_dest,
    input  logic [DISPATCH_WIDTH-1:0][  SIZE_WIDTH-1:0] dispatch_size,
    input  logic [DISPATCH_WIDTH-1:0]                   dispatch_unsigned,
    input  logic [DISPATCH_WIDTH-1:0]                   dispatch_aq,
    input  logic [DISPATCH_WIDTH-1:0][AMO_OP_WIDTH-1:0] dispatch_amo_op,
    output logic [    LqIndexWidth:0]                   lq_tail,
    output logic [  LqCountWidth-1:0]                   lq_free_count,
    input  logic [    SqIndexWidth:0]                   sq_tail,

    // Commit and flush
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic [      ROB_ID_WIDTH-1:0] oldest_rob_id,
    input logic                          flush_valid,
    input logic [        LqIndexWidth:0] flush_lq_tail,

    // Unit interfaces
    flg_lq_pipe_if.lq  pipe0,
    flg_lq_pipe_if.lq  pipe1,
    flg_lq_wake_if.lq  wake,
    flg_handover_if.lq handover,
    flg_order_if.lq    order,
    flg_mdp_if.lq      mdp,
    flg_atomic_if.lq   atomic,

    flg_uncached_load_if.lq uncached,

    output logic nonspec_busy,
    output logic evt_lq_full_search,
    output logic evt_lq_mark
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int SqPosWidth = SqIndexWidth + 1;
  localparam int ReplayCountWidth = $clog2(REPLAY_STARVE_LIMIT + 2);
  localparam logic [LqIndexWidth:0] LqEntriesWide = LqPosWidth'(LQ_ENTRIES);
  localparam logic [SqIndexWidth:0] SqEntriesWide = SqPosWidth'(SQ_ENTRIES);

  // Check that positions fit the shared age compare
  if (LqIndexWidth > QUEUE_INDEX_MAX_WIDTH || SqIndexWidth > QUEUE_INDEX_MAX_WIDTH) begin : g_bad_depth
    $error("flg_lq: LQ_ENTRIES and SQ_ENTRIES must fit QUEUE_INDEX_MAX_WIDTH index bits");
  end

  // Written at dispatch
  typedef struct packed {
    logic [KIND_WIDTH-1:0]   kind;
    logic [ROB_ID_WIDTH-1:0] rob_id;
    logic [DEST_WIDTH-1:0]   dest;
    logic [SIZE_WIDTH-1:0]   size;
    logic                    is_unsigned;
    logic                    aq;
    logic [AMO_OP_WIDTH-1:0] amo_op;
    logic [SqPosWidth-1:0]   sq_tail;
  } entry_static_t;

  // Written by every pass
  typedef struct packed {
    logic [VA_WIDTH-1:0]        va;
    logic [WORD_ADDR_WIDTH-1:0] word;
    logic [BYTES_PER_WORD-1:0]  byte_mask;
    logic                       fwd_any;
    logic [SqPosWidth-1:0]      fwd_oldest;
    logic [BYTES_PER_WORD-1:0]  fwd_mask;
    logic                       split;
    logic [WORD_ADDR_WIDTH-1:0] word2;
    logic [BYTES_PER_WORD-1:0]  byte_mask2;
    logic [BYTES_PER_WORD-1:0]  fwd_mask2;
  } entry_result_t;

  typedef struct packed {
    wait_cause_e              cause;
    logic [MSHR_ID_WIDTH-1:0] id;
    logic                     any;
    logic [SqPosWidth-1:0]    sq_pos;
  } entry_wait_t;

  // Replay and ordering state
  typedef struct packed {
    entry_state_e                state;
    logic                        wrap;
    entry_wait_t                 wait_for;
    logic                        alias_flip;
    logic                        alias_flip2;
    logic                        split_clean;
    logic                        split_slow;
    logic                        wait_second;
    logic                        fault;
    logic                        checked;
    logic                        marked;
    logic [ReplayCountWidth-1:0] replay_count;
  } entry_control_t;

  // Outcome of a pass or hand-over, after the wake window
  typedef struct packed {
    entry_state_e state;
    entry_wait_t  wait_for;
    logic         fault;
    logic         alias_toggle;
    logic         checked;
  } entry_update_t;

  entry_static_t [LQ_ENTRIES-1:0] static_q;
  entry_static_t [LQ_ENTRIES-1:0] static_next;
  logic [LQ_ENTRIES-1:0] static_enable;
  entry_result_t [LQ_ENTRIES-1:0] result_q;
  entry_result_t [LQ_ENTRIES-1:0] result_next;
  logic [LQ_ENTRIES-1:0] result_enable;
  entry_control_t [LQ_ENTRIES-1:0] control_q;
  entry_control_t [LQ_ENTRIES-1:0] control_next;
  logic [LQ_ENTRIES-1:0] control_enable;

  logic [LqPosWidth-1:0] head_q;
  logic [LqPosWidth-1:0] head_next;
  logic [LqPosWidth-1:0] tail_q;
  logic [LqPosWidth-1:0] tail_next;
  logic [LqCountWidth-1:0] free_count_q;

  // Pipe ports as arrays
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] ag_lq_index;
  logic [LOAD_PIPES-1:0] wb_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index;
  logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome;
  logic [LOAD_PIPES-1:0][MSHR_ID_WIDTH-1:0] wb_wait_id;
  logic [LOAD_PIPES-1:0] wb_wait_any;
  logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_wait_sq_pos;
  logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] wb_va;
  logic [LOAD_PIPES-1:0][PA_WIDTH-1:0] wb_pa;
  logic [LOAD_PIPES-1:0] wb_alias_flip;
  logic [LOAD_PIPES-1:0] wb_fwd_any;
  logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_fwd_oldest;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask;
  logic [LOAD_PIPES-1:0] wb_split_checked;
  logic [LOAD_PIPES-1:0] wb_wait_second;
  logic [LOAD_PIPES-1:0] wb_alias_flip2;
  logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0] stage_valid;
  logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][LqIndexWidth-1:0] stage_lq_index;
  logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][WORD_ADDR_WIDTH-1:0] stage_word;
  logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][BYTES_PER_WORD-1:0] stage_byte_mask;

  // Dispatch slots
  logic [DISPATCH_WIDTH-1:0] lq_take;
  logic [DISPATCH_WIDTH-1:0] sq_take;
  logic [DISPATCH_WIDTH-1:0][LqPosWidth-1:0] slot_lq_pos;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] slot_sq_pos;
  logic [1:0] alloc_count;
  logic [LQ_ENTRIES-1:0] alloc_hit;
  logic [LQ_ENTRIES-1:0] alloc_wrap;
  entry_static_t [DISPATCH_WIDTH-1:0] slot_static;

  // Per-entry events
  logic flush_discards;
  logic [LQ_ENTRIES-1:0] kill;
  logic [LQ_ENTRIES-1:0] commit_hit;
  logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit;
  logic [LQ_ENTRIES-1:0] accept_hit;
  logic [LQ_ENTRIES-1:0] atomic_resolved_hit;
  logic [LQ_ENTRIES-1:0][CAUSE_WIDTH-1:0] atomic_cause_q;
  logic [LOAD_PIPES-1:0] wb_atomic_fault;
  logic [LOAD_PIPES-1:0][CAUSE_WIDTH-1:0] wb_cause;
  logic [LQ_ENTRIES-1:0] mark_set;
  logic [LOAD_PIPES-1:0] wb_mark;


  entry_result_t [LOAD_PIPES-1:0] pass_result;

  // Replay selection
  logic [LQ_ENTRIES-1:0] entry_ready;
  logic [LQ_ENTRIES-1:0] entry_starved;
  logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot;
  logic [LOAD_PIPES-1:0] claim_valid;
  logic [LQ_ENTRIES-1:0] entry_in_pipe;
  logic [LQ_ENTRIES-1:0] entry_split;
  logic [LQ_ENTRIES-1:0] entry_slow;
  logic [LOAD_PIPES-1:0] replay_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index;
  logic [LOAD_PIPES-1:0] replay_shown_q;
  entry_static_t [LOAD_PIPES-1:0] ag_static;
  logic [LOAD_PIPES-1:0] ag_wrap;
  logic head_rob_oldest;

  // Hand-over
  logic [LQ_ENTRIES-1:0] waiting_mshr;
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] entry_va;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic [LQ_ENTRIES-1:0] entry_alias_flip;
  logic [LQ_ENTRIES-1:0] entry_second;
  logic [LQ_ENTRIES-1:0] entry_wrap;


  // State views read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_ENTRIES-1:0] violation_flagged;
  logic [LQ_ENTRIES-1:0] entry_free;
  logic [LQ_ENTRIES-1:0] entry_waiting;
  logic [LQ_ENTRIES-1:0] entry_in_flight;
  logic [LQ_ENTRIES-1:0] entry_done;
  logic [LQ_ENTRIES-1:0] entry_handover;
  // verilator lint_on UNUSEDSIGNAL


  function automatic logic [LqPosWidth-1:0] lq_advance(input logic [LqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [LqIndexWidth:0] sum;
    sum = {1'b0, pos[LqIndexWidth-1:0]} + LqPosWidth'(count);
    if (sum >= LqEntriesWide) begin
      sum = sum - LqEntriesWide;
      return {~pos[LqIndexWidth], sum[LqIndexWidth-1:0]};
    end
    return {pos[LqIndexWidth], sum[LqIndexWidth-1:0]};
  endfunction

  function automatic logic [SqPosWidth-1:0] sq_advance(input logic [SqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [SqIndexWidth:0] sum;
    sum = {1'b0, pos[SqIndexWidth-1:0]} + SqPosWidth'(count);
    if (sum >= SqEntriesWide) begin
      sum = sum - SqEntriesWide;
      return {~pos[SqIndexWidth], sum[SqIndexWidth-1:0]};
    end
    return {pos[SqIndexWidth], sum[SqIndexWidth-1:0]};
  endfunction

  function automatic logic [LqCountWidth-1:0] lq_distance(input logic [LqPosWidth-1:0] from_pos,
                                                          input logic [LqPosWidth-1:0] to_pos);
    logic [LqIndexWidth+1:0] span;
    span = {2'b00, to_pos[LqIndexWidth-1:0]} - {2'b00, from_pos[LqIndexWidth-1:0]};
    if (from_pos[LqIndexWidth] != to_pos[LqIndexWidth]) begin
      span = span + {1'b0, LqEntriesWide};
    end
    return LqCountWidth'(span);
  endfunction

  logic mdp_disabled;

  // Gather the pipe ports
  assign ag_lq_index[0] = pipe0.ag_lq_index;
  assign ag_lq_index[1] = pipe1.ag_lq_index;
  assign wb_valid[0] = pipe0.wb_valid;
  assign wb_valid[1] = pipe1.wb_valid;
  assign wb_lq_index[0] = pipe0.wb_lq_index;
  assign wb_lq_index[1] = pipe1.wb_lq_index;
  assign wb_outcome[0] = pipe0.wb_outcome;
  assign wb_outcome[1] = pipe1.wb_outcome;
  assign wb_wait_id[0] = pipe0.wb_wait_id;
  assign wb_wait_id[1] = pipe1.wb_wait_id;
  assign wb_wait_any[0] = pipe0.wb_wait_any;
  assign wb_wait_any[1] = pipe1.wb_wait_any;
  assign wb_wait_sq_pos[0] = pipe0.wb_wait_sq_pos;
  assign wb_wait_sq_pos[1] = pipe1.wb_wait_sq_pos;
  assign wb_va[0] = pipe0.wb_va;
  assign wb_va[1] = pipe1.wb_va;
  assign wb_pa[0] = pipe0.wb_pa;
  assign wb_pa[1] = pipe1.wb_pa;
  assign wb_alias_flip[0] = pipe0.wb_alias_flip;
  assign wb_alias_flip[1] = pipe1.wb_alias_flip;
  assign wb_fwd_any[0] = pipe0.wb_fwd_any;
  assign wb_fwd_any[1] = pipe1.wb_fwd_any;
  assign wb_fwd_oldest[0] = pipe0.wb_fwd_oldest;
  assign wb_fwd_oldest[1] = pipe1.wb_fwd_oldest;
  assign wb_fwd_mask[0] = pipe0.wb_fwd_mask;
  assign wb_fwd_mask[1] = pipe1.wb_fwd_mask;
  assign wb_byte_mask[0] = pipe0.wb_byte_mask;
  assign wb_byte_mask[1] = pipe1.wb_byte_mask;
  assign wb_atomic_fault[0] = pipe0.wb_atomic_fault;
  assign wb_atomic_fault[1] = pipe1.wb_atomic_fault;
  assign wb_cause[0] = pipe0.wb_cause;
  assign wb_cause[1] = pipe1.wb_cause;
  assign wb_split_checked[0] = pipe0.wb_split_checked;
  assign wb_split_checked[1] = pipe1.wb_split_checked;
  assign wb_wait_second[0] = pipe0.wb_wait_second;
  assign wb_wait_second[1] = pipe1.wb_wait_second;
  assign wb_alias_flip2[0] = pipe0.wb_alias_flip2;
  assign wb_alias_flip2[1] = pipe1.wb_alias_flip2;
  assign stage_valid[0] = pipe0.stage_valid;
  assign stage_valid[1] = pipe1.stage_valid;
  assign stage_lq_index[0] = pipe0.stage_lq_index;
  assign stage_lq_index[1] = pipe1.stage_lq_index;
  assign stage_word[0] = pipe0.stage_word;
  assign stage_word[1] = pipe1.stage_word;
  assign stage_byte_mask[0] = pipe0.stage_byte_mask;
  assign stage_byte_mask[1] = pipe1.stage_byte_mask;

  // Read the entry fields for AG
  // A pipe in its replay cycle reads the presented entry, whose index comes
  // from a register, so the core's late issue index reaches the read alone.
  always_ff @(posedge clk) begin
    if (rst) replay_shown_q <= '0;
    else replay_shown_q <= claim_valid;
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (replay_shown_q[p]) begin
        ag_static[p] = static_q[replay_index[p]];
        ag_wrap[p]   = control_q[replay_index[p]].wrap;
      end else begin
        ag_static[p] = static_q[ag_lq_index[p]];
        ag_wrap[p]   = control_q[ag_lq_index[p]].wrap;
      end
    end
  end

  assign pipe0.ag_lq_wrap = ag_wrap[0];
  assign pipe0.ag_size = ag_static[0].size;
  assign pipe0.ag_unsigned = ag_static[0].is_unsigned;
  assign pipe0.ag_dest = ag_static[0].dest;
  assign pipe0.ag_rob_id = ag_static[0].rob_id;
  assign pipe0.ag_sq_tail = ag_static[0].sq_tail;
  assign pipe0.ag_atomic = mem_kind_e'(ag_static[0].kind) == KIND_LR;
  assign pipe1.ag_lq_wrap = ag_wrap[1];
  assign pipe1.ag_size = ag_static[1].size;
  assign pipe1.ag_unsigned = ag_static[1].is_unsigned;
  assign pipe1.ag_dest = ag_static[1].dest;
  assign pipe1.ag_rob_id = ag_static[1].rob_id;
  assign pipe1.ag_sq_tail = ag_static[1].sq_tail;
  assign pipe1.ag_atomic = mem_kind_e'(ag_static[1].kind) == KIND_LR;

  // Place the dispatch slots
  always_comb begin
    logic [1:0] lq_count;
    logic [1:0] sq_count;
    lq_count = '0;
    sq_count = '0;
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      unique case (mem_kind_e'(dispatch_kind[s]))
        KIND_LOAD, KIND_LR: begin
          lq_take[s] = dispatch_valid[s];
          sq_take[s] = 1'b0;
        end
        KIND_SC, KIND_AMO: begin
          lq_take[s] = dispatch_valid[s];
          sq_take[s] = dispatch_valid[s];
        end
        default: begin
          lq_take[s] = 1'b0;
          sq_take[s] = dispatch_valid[s];
        end
      endcase
      slot_lq_pos[s] = lq_advance(tail_q, lq_count);
      slot_sq_pos[s] = sq_advance(sq_tail, sq_count);
      lq_count = lq_count + {1'b0, lq_take[s]};
      sq_count = sq_count + {1'b0, sq_take[s]};
      slot_static[s].kind = dispatch_kind[s];
      slot_static[s].rob_id = dispatch_rob_id[s];
      slot_static[s].dest = dispatch_dest[s];
      slot_static[s].size = dispatch_size[s];
      slot_static[s].is_unsigned = dispatch_unsigned[s];
      slot_static[s].aq = dispatch_aq[s];
      slot_static[s].amo_op = dispatch_amo_op[s];
      slot_static[s].sq_tail = slot_sq_pos[s];
    end
    alloc_count = lq_count;
  end

  // Decode allocation, commit and flush per entry
  // A flush to the current tail discards nothing. On a full queue the head
  // sits a whole ring behind that tail, where the position compare fails.
  assign flush_discards = flush_valid && flush_lq_tail != tail_q;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic [LqPosWidth-1:0] commit_pos;
      alloc_hit[i]   = 1'b0;
      alloc_wrap[i]  = 1'b0;
      static_next[i] = slot_static[0];
      for (int s = 0; s < DISPATCH_WIDTH; s++) begin
        if (lq_take[s] && slot_lq_pos[s][LqIndexWidth-1:0] == LqIndexWidth'(i)) begin
          alloc_hit[i]   = 1'b1;
          alloc_wrap[i]  = slot_lq_pos[s][LqIndexWidth];
          static_next[i] = slot_static[s];
        end
      end

      commit_hit[i] = 1'b0;
      commit_pos = head_q;
      for (int k = 0; k < 3; k++) begin
        if (COMMIT_COUNT_WIDTH'(k) < commit_lq_count
            && commit_pos[LqIndexWidth-1:0] == LqIndexWidth'(i)) begin
          commit_hit[i] = 1'b1;
        end
        commit_pos = lq_advance(commit_pos, 2'd1);
      end

      kill[i] = flush_discards && control_q[i].state != ENTRY_FREE && !position_older(
        QUEUE_POS_MAX_WIDTH'({control_q[i].wrap, LqIndexWidth'(i)}),
        QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
        LqIndexWidth
      );
    end
  end

  assign static_enable = alloc_hit;

  // Move the queue pointers
  always_comb begin
    head_next = lq_advance(head_q, commit_lq_count);
    tail_next = flush_valid ? flush_lq_tail : lq_advance(tail_q, alloc_count);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_q <= '0;
      tail_q <= '0;
      free_count_q <= LqCountWidth'(LQ_ENTRIES);
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
      free_count_q <= LqCountWidth'(LQ_ENTRIES) - lq_distance(head_next, tail_next);
    end
  end

  // Refuse dispatch only in reset
  // A register cleared by reset would also refuse the first cycle after it,
  // and the free count already limits what the core may send.
  assign dispatch_ready = !rst;
  assign lq_tail = tail_q;
  assign lq_free_count = free_count_q;

  // Resolve passes and step every entry
  flg_lq_update #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_control_t(entry_control_t),
      .entry_result_t (entry_result_t),
      .entry_update_t (entry_update_t)
  ) u_update (
      .clk                     (clk),
      .rst                     (rst),
      .control_q               (control_q),
      .control_next            (control_next),
      .control_enable          (control_enable),
      .result_next             (result_next),
      .result_enable           (result_enable),
      .entry_line              (entry_line),
      .alloc_hit               (alloc_hit),
      .alloc_wrap              (alloc_wrap),
      .kill                    (kill),
      .commit_hit              (commit_hit),
      .pick_onehot             (pick_onehot),
      .accept_hit              (accept_hit),
      .mark_set                (mark_set),
      .wb_mark                 (wb_mark),
      .mdp_disabled            (mdp_disabled),
      .wb_valid                (wb_valid),
      .wb_lq_index             (wb_lq_index),
      .wb_outcome              (wb_outcome),
      .wb_wait_id              (wb_wait_id),
      .wb_wait_any             (wb_wait_any),
      .wb_wait_sq_pos          (wb_wait_sq_pos),
      .wb_va                   (wb_va),
      .wb_pa                   (wb_pa),
      .wb_alias_flip           (wb_alias_flip),
      .wb_fwd_any              (wb_fwd_any),
      .wb_fwd_oldest           (wb_fwd_oldest),
      .wb_fwd_mask             (wb_fwd_mask),
      .wb_byte_mask            (wb_byte_mask),
      .wb_split_checked        (wb_split_checked),
      .wb_wait_second          (wb_wait_second),
      .wb_alias_flip2          (wb_alias_flip2),
      .wb_atomic_fault         (wb_atomic_fault),
      .wb_hit                  (wb_hit),
      .atomic_resolved_hit     (atomic_resolved_hit),
      .pass_result             (pass_result),
      .pipe0_wb_split          (pipe0.wb_split),
      .pipe0_wb_word2          (pipe0.wb_word2),
      .pipe0_wb_byte_mask2     (pipe0.wb_byte_mask2),
      .pipe0_wb_fwd_mask2      (pipe0.wb_fwd_mask2),
      .pipe0_wb_split_slow     (pipe0.wb_split_slow),
      .pipe1_wb_split          (pipe1.wb_split),
      .pipe1_wb_word2          (pipe1.wb_word2),
      .pipe1_wb_byte_mask2     (pipe1.wb_byte_mask2),
      .pipe1_wb_fwd_mask2      (pipe1.wb_fwd_mask2),
      .pipe1_wb_split_slow     (pipe1.wb_split_slow),
      .wake_tlb_refill_valid   (wake.tlb_refill_valid),
      .wake_tlb_refill_id      (wake.tlb_refill_id),
      .wake_fill_valid         (wake.fill_valid),
      .wake_fill_mshr_id       (wake.fill_mshr_id),
      .wake_fill_error         (wake.fill_error),
      .wake_fill_alias         (wake.fill_alias),
      .wake_alloc_valid        (wake.alloc_valid),
      .wake_alloc_mshr_id      (wake.alloc_mshr_id),
      .wake_alloc_line         (wake.alloc_line),
      .handover_done_valid     (handover.done_valid),
      .handover_done_lq_index  (handover.done_lq_index),
      .handover_done_present   (handover.done_present),
      .handover_done_mshr_id   (handover.done_mshr_id),
      .order_data_ready_valid  (order.data_ready_valid),
      .order_data_ready_sq_pos (order.data_ready_sq_pos),
      .order_addr_ready_valid  (order.addr_ready_valid),
      .order_addr_ready_sq_pos (order.addr_ready_sq_pos),
      .order_sq_head           (order.sq_head),
      .atomic_done_valid       (atomic.done_valid),
      .atomic_done_index       (atomic.done_index),
      .atomic_resolved_valid   (atomic.resolved_valid),
      .atomic_resolved_lq_index(atomic.resolved_lq_index),
      .atomic_resolved_va      (atomic.resolved_va),
      .atomic_resolved_word    (atomic.resolved_word),
      .atomic_resolved_fault   (atomic.resolved_fault),
      .uncached_done_valid     (uncached.done_valid),
      .uncached_done_lq_index  (uncached.done_lq_index),
      .uncached_done_error     (uncached.done_error)
  );

  // Update the entries under their enables
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (rst) begin
        control_q[i] <= '0;
      end else if (control_enable[i]) begin
        control_q[i] <= control_next[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (static_enable[i]) begin
        static_q[i] <= static_next[i];
      end
      if (result_enable[i]) begin
        result_q[i] <= result_next[i];
      end
      if (atomic_resolved_hit[i]) begin
        atomic_cause_q[i] <= atomic.resolved_cause;
      end else if (wb_hit[1][i] && wb_atomic_fault[1]) begin
        atomic_cause_q[i] <= wb_cause[1];
      end else if (wb_hit[0][i] && wb_atomic_fault[0]) begin
        atomic_cause_q[i] <= wb_cause[0];
      end
    end
  end

  // Offer the head load to the atomics unit and the uncached path
  flg_lq_head #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_static_t (entry_static_t),
      .entry_control_t(entry_control_t),
      .entry_result_t (entry_result_t)
  ) u_head (
      .clk                     (clk),
      .rst                     (rst),
      .static_q                (static_q),
      .control_q               (control_q),
      .result_q                (result_q),
      .atomic_cause_q          (atomic_cause_q),
      .head_q                  (head_q),
      .tail_q                  (tail_q),
      .head_rob_oldest         (head_rob_oldest),
      .kill                    (kill),
      .atomic_head_valid       (atomic.head_valid),
      .atomic_head_pos         (atomic.head_pos),
      .atomic_head_kind        (atomic.head_kind),
      .atomic_head_rob_id      (atomic.head_rob_id),
      .atomic_head_dest        (atomic.head_dest),
      .atomic_head_size        (atomic.head_size),
      .atomic_head_amo_op      (atomic.head_amo_op),
      .atomic_head_aq          (atomic.head_aq),
      .atomic_head_fault       (atomic.head_fault),
      .atomic_head_cause       (atomic.head_cause),
      .atomic_head_va          (atomic.head_va),
      .atomic_head_pa          (atomic.head_pa),
      .atomic_head_sq_index    (atomic.head_sq_index),
      .uncached_offer_valid    (uncached.offer_valid),
      .uncached_offer_pos      (uncached.offer_pos),
      .uncached_offer_pa       (uncached.offer_pa),
      .uncached_offer_byte_mask(uncached.offer_byte_mask)
  );

  // Hold predicted loads for their stores
  flg_lq_dependence #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_dependence (
      .clk                        (clk),
      .rst                        (rst),
      .alloc_hit                  (alloc_hit),
      .kill                       (kill),
      .mdp_disabled               (mdp_disabled),
      .pipe0_tlb_lq_index         (pipe0.tlb_lq_index),
      .pipe0_tlb_dependence       (pipe0.tlb_dependence),
      .pipe0_tlb_dependence_sq_pos(pipe0.tlb_dependence_sq_pos),
      .pipe1_tlb_lq_index         (pipe1.tlb_lq_index),
      .pipe1_tlb_dependence       (pipe1.tlb_dependence),
      .pipe1_tlb_dependence_sq_pos(pipe1.tlb_dependence_sq_pos),
      .order_data_ready_valid     (order.data_ready_valid),
      .order_data_ready_sq_pos    (order.data_ready_sq_pos),
      .order_addr_ready_valid     (order.addr_ready_valid),
      .order_addr_ready_sq_pos    (order.addr_ready_sq_pos),
      .order_sq_head              (order.sq_head),
      .mdp                        (mdp)
  );

  // Select replays
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_split[i]   = result_q[i].split;
      entry_slow[i]    = result_q[i].split && control_q[i].split_slow;
      entry_ready[i]   = control_q[i].state == ENTRY_READY;
      entry_in_pipe[i] = control_q[i].state == ENTRY_PIPE;
      entry_starved[i] = control_q[i].replay_count > ReplayCountWidth'(REPLAY_STARVE_LIMIT);
    end
  end

  assign head_rob_oldest = static_q[head_q[LqIndexWidth-1:0]].rob_id == oldest_rob_id;

  flg_replay #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_replay (
      .clk            (clk),
      .rst            (rst),
      .ready          (entry_ready),
      .starved        (entry_starved),
      .head           (head_q[LqIndexWidth-1:0]),
      .head_rob_oldest(head_rob_oldest),
      .in_pipe        (entry_in_pipe),
      .kill           (kill),
      .split          (entry_split),
      .slow           (entry_slow),
      .pick_onehot    (pick_onehot),
      .claim_valid    (claim_valid),
      .replay_valid   (replay_valid),
      .replay_index   (replay_index)
  );

  assign pipe0.replay_claim = claim_valid[0];
  assign pipe0.replay_valid = replay_valid[0];
  assign pipe0.replay_lq_index = replay_index[0];
  assign pipe0.replay_va = result_q[replay_index[0]].va;
  assign pipe0.replay_alias_flip = control_q[replay_index[0]].alias_flip;
  assign pipe0.replay_fault = control_q[replay_index[0]].fault;
  assign pipe0.replay_alias_flip2 = control_q[replay_index[0]].alias_flip2;
  assign pipe0.replay_split_clean = control_q[replay_index[0]].split_clean;
  assign pipe0.replay_fault_second = control_q[replay_index[0]].wait_second;
  assign pipe0.replay_split_slow = control_q[replay_index[0]].split_slow;
  assign pipe1.replay_claim = claim_valid[1];
  assign pipe1.replay_valid = replay_valid[1];
  assign pipe1.replay_lq_index = replay_index[1];
  assign pipe1.replay_va = result_q[replay_index[1]].va;
  assign pipe1.replay_alias_flip = control_q[replay_index[1]].alias_flip;
  assign pipe1.replay_fault = control_q[replay_index[1]].fault;
  assign pipe1.replay_alias_flip2 = control_q[replay_index[1]].alias_flip2;
  assign pipe1.replay_split_clean = control_q[replay_index[1]].split_clean;
  assign pipe1.replay_fault_second = control_q[replay_index[1]].wait_second;
  assign pipe1.replay_split_slow = control_q[replay_index[1]].split_slow;

  // Offer the oldest load without an MSHR
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      waiting_mshr[i] = control_q[i].state == ENTRY_WAIT
          && control_q[i].wait_for.cause == WAIT_MSHR;
      entry_va[i] = result_q[i].va;
      entry_wrap[i] = control_q[i].wrap;
      entry_second[i] = control_q[i].wait_second;
      entry_line[i] = control_q[i].wait_second ?
          result_q[i].word2[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH] :
          result_q[i].word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
      entry_alias_flip[i] = control_q[i].wait_second ? control_q[i].alias_flip2 :
          control_q[i].alias_flip;
    end
  end

  flg_lq_handover #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_handover (
      .clk             (clk),
      .rst             (rst),
      .waiting         (waiting_mshr),
      .wrap            (entry_wrap),
      .head            (head_q[LqIndexWidth-1:0]),
      .flush_discards  (flush_discards),
      .flush_lq_tail   (flush_lq_tail),
      .entry_va        (entry_va),
      .entry_line      (entry_line),
      .entry_alias_flip(entry_alias_flip),
      .entry_second    (entry_second),
      .accept          (handover.accept),
      .accept_hit      (accept_hit),
      .offer_valid     (handover.valid),
      .offer_index     (handover.lq_index),
      .offer_line      (handover.line),
      .offer_set       (handover.set),
      .offer_va_hash   (handover.va_hash)
  );

  // Report the ROB-oldest load waiting on an MSHR
  assign handover.oldest_valid = !flush_valid && head_rob_oldest
      && control_q[head_q[LqIndexWidth-1:0]].state == ENTRY_WAIT
      && control_q[head_q[LqIndexWidth-1:0]].wait_for.cause == WAIT_FILL;
  assign handover.oldest_mshr_id = control_q[head_q[LqIndexWidth-1:0]].wait_for.id;

  // Filter, search and mark for ordering
  flg_lq_ordering #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_static_t (entry_static_t),
      .entry_control_t(entry_control_t),
      .entry_result_t (entry_result_t)
  ) u_ordering (
      .clk                     (clk),
      .rst                     (rst),
      .static_q                (static_q),
      .control_q               (control_q),
      .result_q                (result_q),
      .head_q                  (head_q),
      .kill                    (kill),
      .commit_hit              (commit_hit),
      .commit_lq_count         (commit_lq_count),
      .flush_valid             (flush_valid),
      .flush_discards          (flush_discards),
      .flush_lq_tail           (flush_lq_tail),
      .wb_valid                (wb_valid),
      .pass_result             (pass_result),
      .stage_valid             (stage_valid),
      .stage_lq_index          (stage_lq_index),
      .stage_word              (stage_word),
      .stage_byte_mask         (stage_byte_mask),
      .mark_set                (mark_set),
      .wb_mark                 (wb_mark),
      .violation_flagged       (violation_flagged),
      .wake_lost_valid         (wake.lost_valid),
      .wake_lost_snoop         (wake.lost_snoop),
      .wake_lost_line          (wake.lost_line),
      .order_search_valid      (order.search_valid),
      .order_search_word       (order.search_word),
      .order_search_byte_mask  (order.search_byte_mask),
      .order_search_sq_pos     (order.search_sq_pos),
      .order_violation_valid   (order.violation_valid),
      .order_violation_lq_index(order.violation_lq_index),
      .order_violation_rob_id  (order.violation_rob_id),
      .order_expose_valid      (order.expose_valid),
      .order_expose_rob_id     (order.expose_rob_id),
      .order_marked_valid      (order.marked_valid),
      .order_marked_rob_id     (order.marked_rob_id),
      .evt_lq_full_search      (evt_lq_full_search),
      .evt_lq_mark             (evt_lq_mark)
  );

  // Non-speculative operations are not executed here yet
  assign nonspec_busy = 1'b0;

  // Summarize entry states for the checker
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_free[i] = control_q[i].state == ENTRY_FREE;
      entry_waiting[i] = control_q[i].state == ENTRY_WAIT || control_q[i].state == ENTRY_READY;
      entry_in_flight[i] = control_q[i].state == ENTRY_ISSUE || control_q[i].state == ENTRY_PIPE;
      entry_done[i] = control_q[i].state == ENTRY_DONE;
      entry_handover[i] = control_q[i].state == ENTRY_WAIT
          && control_q[i].wait_for.cause == WAIT_HANDOVER;
    end
  end

endmodule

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
  localparam int Sources = LOAD_PIPES + 1;
  localparam int HandoverSource = LOAD_PIPES;
  localparam logic [LqIndexWidth:0] LqEntriesWide = LqPosWidth'(LQ_ENTRIES);
  localparam logic [SqIndexWidth:0] SqEntriesWide = SqPosWidth'(SQ_ENTRIES);
  localparam logic [ReplayCountWidth-1:0] ReplayCountMax = ReplayCountWidth'(REPLAY_STARVE_LIMIT + 1);

  // Check that positions fit the shared age compare
  if (LqIndexWidth > QUEUE_INDEX_MAX_WIDTH || SqIndexWidth > QUEUE_INDEX_MAX_WIDTH) begin : g_bad_depth
    $error("flg_lq: LQ_ENTRIES and SQ_ENTRIES must fit QUEUE_INDEX_MAX_WIDTH index bits");
  end

  typedef enum logic [2:0] {
    ENTRY_FREE   = 3'd0,
    ENTRY_ISSUE  = 3'd1,
    ENTRY_PIPE   = 3'd2,
    ENTRY_WAIT   = 3'd3,
    ENTRY_READY  = 3'd4,
    ENTRY_DONE   = 3'd5,
    ENTRY_ATOMIC = 3'd6
  } entry_state_e;

  typedef enum logic [2:0] {
    WAIT_TLB      = 3'd0,
    WAIT_FILL     = 3'd1,
    WAIT_MSHR     = 3'd2,
    WAIT_HANDOVER = 3'd3,
    WAIT_STORE    = 3'd4,
    WAIT_UNCACHED = 3'd5
  } wait_cause_e;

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
  logic [LQ_ENTRIES-1:0] picked;
  logic [LQ_ENTRIES-1:0] accept_hit;
  logic [LQ_ENTRIES-1:0] done_hit;
  logic [LQ_ENTRIES-1:0] atomic_resolved_hit;
  logic [LQ_ENTRIES-1:0] atomic_done_hit;
  logic [LQ_ENTRIES-1:0][CAUSE_WIDTH-1:0] atomic_cause_q;
  logic [LOAD_PIPES-1:0] wb_atomic_fault;
  logic [LOAD_PIPES-1:0][CAUSE_WIDTH-1:0] wb_cause;
  logic [LQ_ENTRIES-1:0] mark_set;
  logic [LOAD_PIPES-1:0] wb_mark;

  // Resolved outcomes, one per pipe and one for the hand-over
  logic [Sources-1:0] resolved_complete;
  logic [Sources-1:0] resolved_checked;
  logic [Sources-1:0] resolved_ready;
  logic [Sources-1:0] resolved_wait_tlb;
  logic [Sources-1:0] resolved_wait_fill;
  logic [Sources-1:0] resolved_wait_mshr;
  logic [Sources-1:0] resolved_wait_store;
  logic [Sources-1:0] resolved_wait_uncached;
  logic [Sources-1:0] resolved_fault;
  logic [Sources-1:0] resolved_alias_toggle;

  entry_update_t [Sources-1:0] update;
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
  logic head_rob_oldest;

  // Hand-over
  logic [LQ_ENTRIES-1:0] waiting_mshr;
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] entry_va;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic [LQ_ENTRIES-1:0] entry_alias_flip;
  logic [LQ_ENTRIES-1:0] entry_second;

  // Ordering search
  logic [LQ_ENTRIES-1:0] search_completed;
  logic [LQ_ENTRIES-1:0] search_in_flight;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask;
  logic [LQ_ENTRIES-1:0] entry_split2;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask2;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] entry_sq_tail;
  logic [LQ_ENTRIES-1:0] entry_fwd_any;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] entry_fwd_oldest;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_fwd_mask;
  logic [LQ_ENTRIES-1:0][ROB_ID_WIDTH-1:0] entry_rob_id;

  // State views read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_ENTRIES-1:0] violation_flagged;
  logic [LQ_ENTRIES-1:0] entry_free;
  logic [LQ_ENTRIES-1:0] entry_waiting;
  logic [LQ_ENTRIES-1:0] entry_in_flight;
  logic [LQ_ENTRIES-1:0] entry_done;
  logic [LQ_ENTRIES-1:0] entry_handover;
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic lq_older(input logic [LqPosWidth-1:0] a, input logic [LqPosWidth-1:0] b);
    return queue_older(
        a[LqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(a[LqIndexWidth-1:0]),
        b[LqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(b[LqIndexWidth-1:0])
    );
  endfunction

  function automatic logic sq_older(input logic [SqPosWidth-1:0] a, input logic [SqPosWidth-1:0] b);
    return queue_older(
        a[SqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(a[SqIndexWidth-1:0]),
        b[SqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(b[SqIndexWidth-1:0])
    );
  endfunction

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

  // Match a store whose address and data have both arrived
  function automatic logic store_ready(input logic [SqPosWidth-1:0] pos);
    return (order.data_ready_valid && order.data_ready_sq_pos == pos) ||
        (order.addr_ready_valid && order.addr_ready_sq_pos == pos);
  endfunction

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
  assign pipe0.ag_lq_wrap = control_q[ag_lq_index[0]].wrap;
  assign pipe0.ag_size = static_q[ag_lq_index[0]].size;
  assign pipe0.ag_unsigned = static_q[ag_lq_index[0]].is_unsigned;
  assign pipe0.ag_dest = static_q[ag_lq_index[0]].dest;
  assign pipe0.ag_rob_id = static_q[ag_lq_index[0]].rob_id;
  assign pipe0.ag_sq_tail = static_q[ag_lq_index[0]].sq_tail;
  assign pipe0.ag_atomic = mem_kind_e'(static_q[ag_lq_index[0]].kind) == KIND_LR;
  assign pipe1.ag_lq_wrap = control_q[ag_lq_index[1]].wrap;
  assign pipe1.ag_size = static_q[ag_lq_index[1]].size;
  assign pipe1.ag_unsigned = static_q[ag_lq_index[1]].is_unsigned;
  assign pipe1.ag_dest = static_q[ag_lq_index[1]].dest;
  assign pipe1.ag_rob_id = static_q[ag_lq_index[1]].rob_id;
  assign pipe1.ag_sq_tail = static_q[ag_lq_index[1]].sq_tail;
  assign pipe1.ag_atomic = mem_kind_e'(static_q[ag_lq_index[1]].kind) == KIND_LR;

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

      kill[i] = flush_discards && control_q[i].state != ENTRY_FREE &&
          !lq_older({control_q[i].wrap, LqIndexWidth'(i)}, flush_lq_tail);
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

  // Resolve outcomes against the wake window
  flg_lq_outcome #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_outcome (
      .clk              (clk),
      .rst              (rst),
      .outcome          (wb_outcome),
      .wait_id          (wb_wait_id),
      .wait_any         (wb_wait_any),
      .wait_sq_pos      (wb_wait_sq_pos),
      .done_present     (handover.done_present),
      .done_mshr_id     (handover.done_mshr_id),
      .tlb_refill_valid (wake.tlb_refill_valid),
      .tlb_refill_id    (wake.tlb_refill_id),
      .fill_valid       (wake.fill_valid),
      .fill_mshr_id     (wake.fill_mshr_id),
      .fill_error       (wake.fill_error),
      .fill_alias       (wake.fill_alias),
      .data_ready_valid (order.data_ready_valid),
      .data_ready_sq_pos(order.data_ready_sq_pos),
      .addr_ready_valid (order.addr_ready_valid),
      .addr_ready_sq_pos(order.addr_ready_sq_pos),
      .sq_head          (order.sq_head),
      .complete         (resolved_complete),
      .checked          (resolved_checked),
      .ready            (resolved_ready),
      .wait_tlb         (resolved_wait_tlb),
      .wait_fill        (resolved_wait_fill),
      .wait_mshr        (resolved_wait_mshr),
      .wait_store       (resolved_wait_store),
      .wait_uncached    (resolved_wait_uncached),
      .fault            (resolved_fault),
      .alias_toggle     (resolved_alias_toggle)
  );

  always_comb begin
    for (int src = 0; src < Sources; src++) begin
      update[src] = '0;
      if (src < LOAD_PIPES) begin
        update[src].wait_for.id = wb_wait_id[src];
        update[src].wait_for.any = wb_wait_any[src];
        update[src].wait_for.sq_pos = wb_wait_sq_pos[src];
      end else begin
        update[src].wait_for.id = handover.done_mshr_id;
      end
      if (resolved_wait_tlb[src]) begin
        update[src].wait_for.cause = WAIT_TLB;
      end else if (resolved_wait_fill[src]) begin
        update[src].wait_for.cause = WAIT_FILL;
      end else if (resolved_wait_mshr[src]) begin
        update[src].wait_for.cause = WAIT_MSHR;
      end else if (resolved_wait_store[src]) begin
        update[src].wait_for.cause = WAIT_STORE;
      end else if (resolved_wait_uncached[src]) begin
        update[src].wait_for.cause = WAIT_UNCACHED;
      end else begin
        update[src].wait_for.cause = WAIT_TLB;
      end

      if (resolved_complete[src]) begin
        update[src].state = ENTRY_DONE;
      end else if (resolved_ready[src]) begin
        update[src].state = ENTRY_READY;
      end else begin
        update[src].state = ENTRY_WAIT;
      end
      update[src].fault = resolved_fault[src];
      update[src].alias_toggle = resolved_alias_toggle[src];
      update[src].checked = resolved_checked[src];
    end
  end

  // Collect the stored pass results
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      pass_result[p].va = wb_va[p];
      pass_result[p].word = wb_pa[p][PA_WIDTH-1:PA_WIDTH-WORD_ADDR_WIDTH];
      pass_result[p].byte_mask = wb_byte_mask[p];
      pass_result[p].fwd_any = wb_fwd_any[p];
      pass_result[p].fwd_oldest = wb_fwd_oldest[p];
      pass_result[p].fwd_mask = wb_fwd_mask[p];
      pass_result[p].split = p == 0 ? pipe0.wb_split : pipe1.wb_split;
      pass_result[p].word2 = p == 0 ? pipe0.wb_word2 : pipe1.wb_word2;
      pass_result[p].byte_mask2 = p == 0 ? pipe0.wb_byte_mask2 : pipe1.wb_byte_mask2;
    end
  end

  // Decode the per-entry strobes
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        wb_hit[p][i] = wb_valid[p] && wb_lq_index[p] == LqIndexWidth'(i);
      end
      picked[i] = pick_onehot[0][i] | pick_onehot[1][i];
      done_hit[i] = handover.done_valid && handover.done_lq_index == LqIndexWidth'(i);
      atomic_resolved_hit[i] = atomic.resolved_valid &&
          atomic.resolved_lq_index == LqIndexWidth'(i);
      atomic_done_hit[i] = atomic.done_valid && atomic.done_index == LqIndexWidth'(i);
    end
  end

  // Step every entry
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_control_t current;
      entry_update_t  pass_update;
      logic           pass_alias;
      logic           pass_atomic;
      logic           pass_marked;
      logic           pass_atomic_fault;
      logic           pass_alias2;
      logic           pass_wait_second;
      logic           store_gone;
      current = control_q[i];
      store_gone = sq_older(current.wait_for.sq_pos, order.sq_head);
      pass_update = wb_hit[1][i] ? update[1] : update[0];
      pass_alias = wb_hit[1][i] ? wb_alias_flip[1] : wb_alias_flip[0];
      pass_atomic = wb_hit[1][i] ? wb_outcome[1] == OUTCOME_ATOMIC :
          wb_outcome[0] == OUTCOME_ATOMIC;
      pass_alias2 = wb_hit[1][i] ? wb_alias_flip2[1] : wb_alias_flip2[0];
      pass_wait_second = wb_hit[1][i] ? wb_wait_second[1] : wb_wait_second[0];
      control_next[i] = current;
      control_enable[i] = 1'b0;
      pass_marked = wb_hit[1][i] ? wb_mark[1] : wb_mark[0];
      pass_atomic_fault = wb_hit[1][i] ? wb_atomic_fault[1] : wb_atomic_fault[0];
      result_enable[i] = 1'b0;
      result_next[i] = wb_hit[1][i] ? pass_result[1] : pass_result[0];

      if (kill[i] || commit_hit[i]) begin
        control_next[i].state = ENTRY_FREE;
        control_enable[i] = 1'b1;
      end else if (alloc_hit[i]) begin
        control_next[i] = '0;
        control_next[i].state = ENTRY_ISSUE;
        control_next[i].wrap = alloc_wrap[i];
        control_enable[i] = 1'b1;
      end else if (atomic_done_hit[i]) begin
        control_next[i].state = ENTRY_DONE;
        control_enable[i] = 1'b1;
      end else if (atomic_resolved_hit[i]) begin
        control_next[i].state = ENTRY_ATOMIC;
        control_next[i].fault = atomic.resolved_fault;
        control_enable[i] = 1'b1;
        result_enable[i] = 1'b1;
        result_next[i].va = atomic.resolved_va;
        result_next[i].word = atomic.resolved_word;
      end else if (wb_hit[0][i] || wb_hit[1][i]) begin
        control_next[i].state = pass_atomic ? ENTRY_ATOMIC : pass_update.state;
        control_next[i].wait_for = pass_update.wait_for;
        control_next[i].fault = pass_atomic ? pass_atomic_fault : pass_update.fault;
        control_next[i].checked = pass_update.checked;
        // An alias found for a split load's second part turns that part's set
        control_next[i].wait_second = pass_wait_second;
        control_next[i].alias_flip = pass_alias ^ (pass_update.alias_toggle && !pass_wait_second);
        control_next[i].alias_flip2 = pass_alias2 ^ (pass_update.alias_toggle && pass_wait_second);
        control_next[i].split_clean = current.split_clean ||
            (wb_hit[1][i] ? wb_split_checked[1] : wb_split_checked[0]);
        control_next[i].split_slow = current.split_slow ||
            (wb_hit[1][i] ? pipe1.wb_split_slow : pipe0.wb_split_slow);
        control_next[i].marked = pass_marked;
        control_enable[i] = 1'b1;
        result_enable[i] = 1'b1;
      end else if (mark_set[i]) begin
        control_next[i].marked = 1'b1;
        control_enable[i] = 1'b1;
      end else if (picked[i]) begin
        control_next[i].state = ENTRY_PIPE;
        if (current.replay_count != ReplayCountMax) begin
          control_next[i].replay_count = current.replay_count + 1'b1;
        end
        control_enable[i] = 1'b1;
      end else if (current.state == ENTRY_WAIT) begin
        unique case (current.wait_for.cause)
          WAIT_TLB: begin
            if (wake.tlb_refill_valid && (current.wait_for.any
                || wake.tlb_refill_id == current.wait_for.id[DTLB_MISS_ID_WIDTH-1:0])) begin
              control_next[i].state = ENTRY_READY;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_FILL: begin
            if (wake.fill_valid && wake.fill_mshr_id == current.wait_for.id) begin
              control_next[i].state = ENTRY_READY;
              control_next[i].fault = wake.fill_error;
              control_next[i].alias_flip = current.alias_flip ^
                  (wake.fill_alias && !current.wait_second);
              control_next[i].alias_flip2 = current.alias_flip2 ^
                  (wake.fill_alias && current.wait_second);
              control_enable[i] = 1'b1;
            end
          end
          WAIT_MSHR: begin
            if (accept_hit[i]) begin
              control_next[i].wait_for.cause = WAIT_HANDOVER;
              control_enable[i] = 1'b1;
            end else if (wake.alloc_valid && wake.alloc_line == entry_line[i]) begin
              control_next[i].wait_for.cause = WAIT_FILL;
              control_next[i].wait_for.id = wake.alloc_mshr_id;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_HANDOVER: begin
            if (done_hit[i]) begin
              control_next[i].state = update[HandoverSource].state;
              control_next[i].wait_for = update[HandoverSource].wait_for;
              control_next[i].fault = update[HandoverSource].fault;
              control_next[i].alias_flip = current.alias_flip ^
                  (update[HandoverSource].alias_toggle && !current.wait_second);
              control_next[i].alias_flip2 = current.alias_flip2 ^
                  (update[HandoverSource].alias_toggle && current.wait_second);
              control_enable[i] = 1'b1;
            end
          end
          WAIT_STORE: begin
            if (store_gone || store_ready(current.wait_for.sq_pos) || mdp_disabled) begin
              control_next[i].state = ENTRY_READY;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_UNCACHED: begin
            if (uncached.done_valid && uncached.done_lq_index == LqIndexWidth'(i)) begin
              control_next[i].state = ENTRY_READY;
              control_next[i].fault = uncached.done_error;
              control_enable[i] = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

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

  // Offer the head atomic once its address is known
  logic [LqIndexWidth-1:0] head_index;

  assign head_index = head_q[LqIndexWidth-1:0];
  assign atomic.head_valid = head_q != tail_q && control_q[head_index].state == ENTRY_ATOMIC;
  assign atomic.head_pos = head_q;
  assign atomic.head_kind = static_q[head_index].kind;
  assign atomic.head_rob_id = static_q[head_index].rob_id;
  assign atomic.head_dest = static_q[head_index].dest;
  assign atomic.head_size = static_q[head_index].size;
  assign atomic.head_amo_op = static_q[head_index].amo_op;
  assign atomic.head_aq = static_q[head_index].aq;
  assign atomic.head_fault = control_q[head_index].fault;
  assign atomic.head_cause = atomic_cause_q[head_index];
  assign atomic.head_va = result_q[head_index].va;
  assign atomic.head_pa = {result_q[head_index].word, result_q[head_index].va[2:0]};
  assign atomic.head_sq_index = static_q[head_index].sq_tail[SqIndexWidth-1:0];

  // Release waiting loads once when the predictor is switched off
  // A load waiting for forwarding data is released too, and waits again on its next pass.
  logic mdp_enable_q;

  always_ff @(posedge clk) begin
    if (rst) mdp_enable_q <= 1'b0;
    else mdp_enable_q <= mdp.enable;
  end

  assign mdp_disabled = mdp_enable_q && !mdp.enable;

  // Tie predicted loads to their store until its address and data arrive
  logic [LQ_ENTRIES-1:0] dep_valid_q;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] dep_pos_q;
  logic [LQ_ENTRIES-1:0] dep_set;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] dep_set_pos;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      dep_set[i] = 1'b0;
      dep_set_pos[i] = mdp.predict_sq_pos[0];
      for (int s = 0; s < DISPATCH_WIDTH; s++) begin
        if (mdp.predict_valid[s] && mdp.predict_lq_index[s] == LqIndexWidth'(i)) begin
          dep_set[i] = 1'b1;
          dep_set_pos[i] = mdp.predict_sq_pos[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (rst || !mdp.enable || alloc_hit[i] || kill[i]) begin
        dep_valid_q[i] <= 1'b0;
      end else if (dep_set[i]) begin
        dep_valid_q[i] <= !store_ready(dep_set_pos[i]) && !sq_older(dep_set_pos[i], order.sq_head);
      end else if (dep_valid_q[i] && (store_ready(
              dep_pos_q[i]
          ) || sq_older(
              dep_pos_q[i], order.sq_head
          ))) begin
        dep_valid_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (dep_set[i]) dep_pos_q[i] <= dep_set_pos[i];
    end
  end

  // Answer the TLB stages, taking a prediction that arrives in this cycle directly.
  // The entry bit already excludes a store that has left the SQ, which keeps the
  // head compare off this path, and a fresh prediction was checked by the predictor.
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      logic [LqIndexWidth-1:0] index;
      logic                    tied;
      logic [  SqPosWidth-1:0] pos;
      index = p == 0 ? pipe0.tlb_lq_index : pipe1.tlb_lq_index;
      tied  = dep_valid_q[index];
      pos   = dep_pos_q[index];
      if (dep_set[index]) begin
        tied = 1'b1;
        pos  = dep_set_pos[index];
      end
      tied = tied && mdp.enable;
      if (p == 0) begin
        pipe0.tlb_dependence = tied;
        pipe0.tlb_dependence_sq_pos = pos;
      end else begin
        pipe1.tlb_dependence = tied;
        pipe1.tlb_dependence_sq_pos = pos;
      end
    end
  end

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
  assign pipe0.replay_cause = CAUSE_LOAD_ACCESS;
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
  assign pipe1.replay_cause = CAUSE_LOAD_ACCESS;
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
      .kill            (kill),
      .head            (head_q[LqIndexWidth-1:0]),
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

  // Filter the searches by the lines of completed loads
  // A split load can hold a second line, so each entry and each write brings two filter
  // slots, the second one valid only for a split load.
  localparam int FilterLoss = 0;
  localparam int FilterStore = 1;

  logic [1:0][LQ_ENTRIES-1:0] filter_entry;
  logic [1:0][LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] filter_entry_line;
  logic [1:0][LOAD_PIPES-1:0] filter_fill;
  logic [1:0][LOAD_PIPES-1:0][LINE_ADDR_WIDTH-1:0] filter_fill_line;
  logic [1:0] filter_query;
  logic [1:0][LINE_ADDR_WIDTH-1:0] filter_query_line;
  logic [1:0] filter_search;
  logic loss_valid;
  logic loss_snoop;
  logic [LINE_ADDR_WIDTH-1:0] loss_line;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      filter_entry[0][i] = mem_kind_e'(static_q[i].kind) == KIND_LOAD &&
          control_q[i].state == ENTRY_DONE;
      filter_entry[1][i] = filter_entry[0][i] && result_q[i].split;
      filter_entry_line[0][i] = result_q[i].word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
      filter_entry_line[1][i] =
          result_q[i].word2[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      filter_fill[0][p] = wb_valid[p];
      filter_fill[1][p] = wb_valid[p] && pass_result[p].split;
      filter_fill_line[0][p] = wb_pa[p][PA_WIDTH-1:LINE_OFFSET_WIDTH];
      filter_fill_line[1][p] =
          pass_result[p].word2[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
    end
    filter_query[FilterLoss] = loss_valid;
    filter_query_line[FilterLoss] = loss_line;
    filter_query[FilterStore] = order.search_valid;
    filter_query_line[FilterStore] = order.search_word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
  end

  flg_line_filter #(
      .ENTRIES(2 * LQ_ENTRIES),
      .FILLS  (2 * LOAD_PIPES),
      .QUERIES(2)
  ) u_filter (
      .clk         (clk),
      .rst         (rst),
      .entry_valid (filter_entry),
      .entry_line  (filter_entry_line),
      .fill_valid  (filter_fill),
      .fill_line   (filter_fill_line),
      .query_valid (filter_query),
      .query_line  (filter_query_line),
      .query_search(filter_search)
  );

  // Count the full searches made for snoops
  always_ff @(posedge clk) begin
    if (rst) evt_lq_full_search <= 1'b0;
    else evt_lq_full_search <= loss_snoop && filter_search[FilterLoss];
  end

  // Search younger loads for a resolving store
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic plain_load;
      plain_load = mem_kind_e'(static_q[i].kind) == KIND_LOAD;
      search_completed[i] = plain_load && control_q[i].state == ENTRY_DONE && control_q[i].checked;
      search_in_flight[i] = plain_load
          && (control_q[i].state == ENTRY_ISSUE || control_q[i].state == ENTRY_PIPE);
      entry_word[i] = result_q[i].word;
      entry_byte_mask[i] = result_q[i].byte_mask;
      entry_split2[i] = result_q[i].split;
      entry_word2[i] = result_q[i].word2;
      entry_byte_mask2[i] = result_q[i].byte_mask2;
      entry_sq_tail[i] = static_q[i].sq_tail;
      entry_fwd_any[i] = result_q[i].fwd_any;
      entry_fwd_oldest[i] = result_q[i].fwd_oldest;
      entry_fwd_mask[i] = result_q[i].fwd_mask;
      entry_rob_id[i] = static_q[i].rob_id;
    end
  end

  flg_lq_search #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_search (
      .clk               (clk),
      .rst               (rst),
      .search_valid      (order.search_valid),
      .search_word       (order.search_word),
      .search_byte_mask  (order.search_byte_mask),
      .search_sq_pos     (order.search_sq_pos),
      .completed         (search_completed & {LQ_ENTRIES{filter_search[FilterStore]}}),
      .in_flight         (search_in_flight),
      .entry_word        (entry_word),
      .entry_byte_mask   (entry_byte_mask),
      .entry_split       (entry_split2),
      .entry_word2       (entry_word2),
      .entry_byte_mask2  (entry_byte_mask2),
      .entry_sq_tail     (entry_sq_tail),
      .entry_fwd_any     (entry_fwd_any),
      .entry_fwd_oldest  (entry_fwd_oldest),
      .entry_fwd_mask    (entry_fwd_mask),
      .entry_rob_id      (entry_rob_id),
      .stage_valid       (stage_valid),
      .stage_lq_index    (stage_lq_index),
      .stage_word        (stage_word),
      .stage_byte_mask   (stage_byte_mask),
      .kill              (kill),
      .head              (head_q[LqIndexWidth-1:0]),
      .violation_valid   (order.violation_valid),
      .violation_lq_index(order.violation_lq_index),
      .violation_rob_id  (order.violation_rob_id),
      .flagged           (violation_flagged)
  );

  // Mark completed loads whose line leaves the L1, and find the ones that must re-execute
  logic [LQ_ENTRIES-1:0] mark_completed;
  logic [LQ_ENTRIES-1:0] mark_current;
  logic [LQ_ENTRIES-1:0] entry_wrap;
  logic [LOAD_PIPES-1:0] mark_wb_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] mark_wb_index;
  logic [LOAD_PIPES-1:0] mark_wb_wrap;
  logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] mark_wb_word;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] mark_wb_byte_mask;
  logic [LOAD_PIPES-1:0] mark_first_valid;
  logic [LOAD_PIPES-1:0] mark_held_valid;

  // Take the WB stage of the store-address search export, ahead of the held split part
  localparam int MarkStage = 2;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      mark_completed[i] = mem_kind_e'(static_q[i].kind) == KIND_LOAD &&
          control_q[i].state == ENTRY_DONE && !control_q[i].fault;
      mark_current[i] = control_q[i].marked;
      entry_wrap[i] = control_q[i].wrap;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      mark_wb_valid[p] = stage_valid[p][MarkStage] && wb_valid[p];
      mark_wb_index[p] = stage_lq_index[p][MarkStage];
      mark_wb_wrap[p] = control_q[mark_wb_index[p]].wrap;
      mark_wb_word[p] = pass_result[p].word;
      mark_wb_byte_mask[p] = pass_result[p].byte_mask;
      mark_first_valid[p] = stage_valid[p][MarkStage] && !wb_valid[p];
      mark_held_valid[p] = stage_valid[p][MarkStage+1];
    end
  end

  flg_lq_mark #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_mark (
      .clk            (clk),
      .rst            (rst),
      .flush_valid    (flush_valid),
      .flush_lq_tail  (flush_lq_tail),
      .lost_valid     (wake.lost_valid),
      .lost_snoop     (wake.lost_snoop),
      .lost_line      (wake.lost_line),
      .loss_valid     (loss_valid),
      .loss_snoop     (loss_snoop),
      .loss_line      (loss_line),
      .loss_search    (filter_search[FilterLoss]),
      .completed      (mark_completed),
      .marked         (mark_current),
      .wrap           (entry_wrap),
      .entry_word     (entry_word),
      .entry_byte_mask(entry_byte_mask),
      .entry_rob_id   (entry_rob_id),
      .entry_split    (entry_split2),
      .entry_word2    (entry_word2),
      .entry_mask2    (entry_byte_mask2),
      .kill           (kill),
      .retire         (commit_hit),
      .head           (head_q[LqIndexWidth-1:0]),
      .wb_valid       (mark_wb_valid),
      .wb_lq_index    (mark_wb_index),
      .wb_wrap        (mark_wb_wrap),
      .wb_word        (mark_wb_word),
      .wb_byte_mask   (mark_wb_byte_mask),
      .wb_split       ({pass_result[1].split, pass_result[0].split}),
      .wb_word2       ({pass_result[1].word2, pass_result[0].word2}),
      .wb_byte_mask2  ({pass_result[1].byte_mask2, pass_result[0].byte_mask2}),
      .first_valid    (mark_first_valid),
      .first_word     ({stage_word[1][MarkStage], stage_word[0][MarkStage]}),
      .held_valid     (mark_held_valid),
      .held_word      ({stage_word[1][MarkStage+1], stage_word[0][MarkStage+1]}),
      .mark_set       (mark_set),
      .wb_mark        (wb_mark),
      .expose_valid   (order.expose_valid),
      .expose_rob_id  (order.expose_rob_id),
      .oldest_valid   (order.marked_valid),
      .oldest_rob_id  (order.marked_rob_id),
      .evt_mark       (evt_lq_mark)
  );


  // Offer the ROB-oldest load that waits for an uncached read
  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  logic head_uncached;

  assign head_uncached = head_rob_oldest && control_q[head_index].state == ENTRY_WAIT
      && control_q[head_index].wait_for.cause == WAIT_UNCACHED && !kill[head_index];

  always_ff @(posedge clk) begin
    if (rst) uncached.offer_valid <= 1'b0;
    else uncached.offer_valid <= head_uncached;
  end

  always_ff @(posedge clk) begin
    if (head_uncached) begin
      uncached.offer_pos <= {control_q[head_index].wrap, head_index};
      uncached.offer_pa <= {
        result_q[head_index].word, result_q[head_index].va[ByteOffsetWidth-1:0]
      };
      uncached.offer_byte_mask <= result_q[head_index].byte_mask;
    end
  end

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

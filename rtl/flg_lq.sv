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

  // The same without the address, which is held apart
  typedef struct packed {
    logic [WORD_ADDR_WIDTH-1:0] word;
    logic [BYTES_PER_WORD-1:0]  byte_mask;
    logic                       fwd_any;
    logic [SqPosWidth-1:0]      fwd_oldest;
    logic [BYTES_PER_WORD-1:0]  fwd_mask;
    logic                       split;
    logic [WORD_ADDR_WIDTH-1:0] word2;
    logic [BYTES_PER_WORD-1:0]  byte_mask2;
    logic [BYTES_PER_WORD-1:0]  fwd_mask2;
  } entry_pass_t;

  // Check that a pass result is its address above the other fields
  if ($bits(entry_result_t) != VA_WIDTH + $bits(entry_pass_t)) begin : g_bad_pass
    $error("flg_lq: entry_pass_t must hold the fields of entry_result_t below the address");
  end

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
  entry_result_t [LQ_ENTRIES-1:0] result_q;
  entry_result_t [LQ_ENTRIES-1:0] result_next;
  logic [LQ_ENTRIES-1:0] result_enable;
  entry_pass_t [LQ_ENTRIES-1:0] pass_q;
  entry_pass_t [LQ_ENTRIES-1:0] pass_next;
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_next;
  entry_control_t [LQ_ENTRIES-1:0] control_q;
  entry_control_t [LQ_ENTRIES-1:0] control_next;
  logic [LQ_ENTRIES-1:0] control_enable;
  logic [LQ_ENTRIES-1:0][CAUSE_WIDTH-1:0] atomic_cause_q;

  logic [LqPosWidth-1:0] head_q;
  logic [LqPosWidth-1:0] tail_q;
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

  // Per-entry events
  logic [LQ_ENTRIES-1:0] alloc_hit;
  logic [LQ_ENTRIES-1:0] alloc_wrap;
  logic flush_discards;
  logic [LQ_ENTRIES-1:0] kill;
  logic [LQ_ENTRIES-1:0] commit_hit;
  logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit;
  logic [LQ_ENTRIES-1:0] accept_hit;
  logic [LQ_ENTRIES-1:0] atomic_resolved_hit;
  logic [LOAD_PIPES-1:0] wb_atomic_fault;
  logic [LOAD_PIPES-1:0][CAUSE_WIDTH-1:0] wb_cause;
  logic [LQ_ENTRIES-1:0] mark_set;
  logic [LOAD_PIPES-1:0] wb_mark;
  logic mdp_disabled;

  // Loads parked at issue by the dependence predictor
  logic [LOAD_PIPES-1:0] ag_dependence;
  logic [LOAD_PIPES-1:0] park_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] park_lq_index;
  logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] park_va;
  logic [LQ_ENTRIES-1:0] release_ready;
  logic [LQ_ENTRIES-1:0] va_enable;
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_write;

  entry_result_t [LOAD_PIPES-1:0] pass_result;

  // Entry fields by name
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] entry_va;
  logic [LQ_ENTRIES-1:0][ROB_ID_WIDTH-1:0] entry_rob_id;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_first_line;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_second_line;
  logic [LQ_ENTRIES-1:0] entry_wrap;
  logic [LQ_ENTRIES-1:0] entry_second;
  logic [LQ_ENTRIES-1:0] entry_split;

  // Replay selection
  logic [LQ_ENTRIES-1:0] entry_state_ready;
  logic [LQ_ENTRIES-1:0] entry_ready;
  logic [LQ_ENTRIES-1:0] entry_starved;
  logic [LQ_ENTRIES-1:0] entry_in_pipe;
  logic [LQ_ENTRIES-1:0] entry_slow;
  logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot;
  logic [LOAD_PIPES-1:0] claim_valid;
  logic [LOAD_PIPES-1:0] replay_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index;
  logic head_rob_oldest;

  // Hand-over
  logic [LQ_ENTRIES-1:0] waiting_mshr;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic [LQ_ENTRIES-1:0] entry_alias_flip;

  // State views read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [DISPATCH_WIDTH-1:0] lq_take;
  logic [LQ_ENTRIES-1:0] static_enable;
  logic [LQ_ENTRIES-1:0] violation_flagged;
  logic [LQ_ENTRIES-1:0] entry_free;
  logic [LQ_ENTRIES-1:0] entry_waiting;
  logic [LQ_ENTRIES-1:0] entry_in_flight;
  logic [LQ_ENTRIES-1:0] entry_done;
  logic [LQ_ENTRIES-1:0] entry_handover;
  logic [LQ_ENTRIES-1:0] entry_uncached;
  logic [LQ_ENTRIES-1:0] entry_fault;
  // verilator lint_on UNUSEDSIGNAL

  // Gather the pipe ports
  assign ag_lq_index[0] = pipe0.ag_lq_index;
  assign ag_lq_index[1] = pipe1.ag_lq_index;
  assign pipe0.ag_dependence = ag_dependence[0];
  assign pipe1.ag_dependence = ag_dependence[1];
  assign park_valid[0] = pipe0.park_valid;
  assign park_valid[1] = pipe1.park_valid;
  assign park_lq_index[0] = pipe0.park_lq_index;
  assign park_lq_index[1] = pipe1.park_lq_index;
  assign park_va[0] = pipe0.park_va;
  assign park_va[1] = pipe1.park_va;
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

  // Place dispatched loads and move the pointers
  flg_lq_alloc #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_static_t (entry_static_t),
      .entry_control_t(entry_control_t)
  ) u_alloc (
      .clk              (clk),
      .rst              (rst),
      .dispatch_ready   (dispatch_ready),
      .dispatch_valid   (dispatch_valid),
      .dispatch_kind    (dispatch_kind),
      .dispatch_rob_id  (dispatch_rob_id),
      .dispatch_dest    (dispatch_dest),
      .dispatch_size    (dispatch_size),
      .dispatch_unsigned(dispatch_unsigned),
      .dispatch_aq      (dispatch_aq),
      .dispatch_amo_op  (dispatch_amo_op),
      .sq_tail          (sq_tail),
      .lq_take          (lq_take),
      .commit_lq_count  (commit_lq_count),
      .flush_valid      (flush_valid),
      .flush_lq_tail    (flush_lq_tail),
      .head_q           (head_q),
      .tail_q           (tail_q),
      .free_count_q     (free_count_q),
      .control_q        (control_q),
      .flush_discards   (flush_discards),
      .alloc_hit        (alloc_hit),
      .alloc_wrap       (alloc_wrap),
      .commit_hit       (commit_hit),
      .kill             (kill),
      .static_q         (static_q),
      .static_enable    (static_enable)
  );

  assign lq_tail = tail_q;
  assign lq_free_count = free_count_q;

  // Hold the entry state
  flg_lq_control #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .entry_control_t(entry_control_t)
  ) u_control (
      .clk                  (clk),
      .rst                  (rst),
      .control_next         (control_next),
      .control_enable       (control_enable),
      .control_q            (control_q),
      .atomic_resolved_hit  (atomic_resolved_hit),
      .atomic_resolved_cause(atomic.resolved_cause),
      .wb_hit               (wb_hit),
      .wb_atomic_fault      (wb_atomic_fault),
      .wb_cause             (wb_cause),
      .atomic_cause_q       (atomic_cause_q)
  );

  // Split each pass result into its address and the rest
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      va_next[i]   = result_next[i].va;
      pass_next[i] = result_next[i][$bits(entry_pass_t)-1:0];
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      result_q[i] = {entry_va[i], pass_q[i]};
    end
  end

  // Write the address of a parked load, which has no pass result
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      va_enable[i] = result_enable[i];
      va_write[i]  = va_next[i];
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (park_valid[p] && park_lq_index[p] == LqIndexWidth'(i)) begin
          va_enable[i] = 1'b1;
          va_write[i]  = park_va[p];
        end
      end
    end
  end

  flg_lq_va #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_va (
      .clk      (clk),
      .va_next  (va_write),
      .va_enable(va_enable),
      .va_q     (entry_va)
  );

  flg_lq_results #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .entry_pass_t(entry_pass_t)
  ) u_results (
      .clk        (clk),
      .pass_next  (pass_next),
      .pass_enable(result_enable),
      .pass_q     (pass_q)
  );

  // Name the entry fields that several children read
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_rob_id[i] = static_q[i].rob_id;
      entry_first_line[i] = result_q[i].word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
      entry_second_line[i] = result_q[i].word2[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
      entry_wrap[i] = control_q[i].wrap;
      entry_second[i] = control_q[i].wait_second;
      entry_split[i] = result_q[i].split;
    end
  end

  // Decode the entry states
  flg_lq_status #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .entry_control_t(entry_control_t)
  ) u_status (
      .control_q          (control_q),
      .entry_split        (entry_split),
      .entry_first_line   (entry_first_line),
      .entry_second_line  (entry_second_line),
      .entry_rob_id       (entry_rob_id),
      .head               (head_q[LqIndexWidth-1:0]),
      .oldest_rob_id      (oldest_rob_id),
      .flush_valid        (flush_valid),
      .entry_ready        (entry_state_ready),
      .entry_in_pipe      (entry_in_pipe),
      .entry_starved      (entry_starved),
      .entry_slow         (entry_slow),
      .head_rob_oldest    (head_rob_oldest),
      .waiting_mshr       (waiting_mshr),
      .entry_line         (entry_line),
      .entry_alias_flip   (entry_alias_flip),
      .oldest_waiting_fill(handover.oldest_valid),
      .oldest_mshr_id     (handover.oldest_mshr_id),
      .entry_free         (entry_free),
      .entry_waiting      (entry_waiting),
      .entry_in_flight    (entry_in_flight),
      .entry_done         (entry_done),
      .entry_handover     (entry_handover),
      .entry_uncached     (entry_uncached),
      .entry_fault        (entry_fault)
  );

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
      .clk                    (clk),
      .rst                    (rst),
      .alloc_hit              (alloc_hit),
      .kill                   (kill),
      .mdp_disabled           (mdp_disabled),
      .ag_lq_index            (ag_lq_index),
      .ag_dependence          (ag_dependence),
      .park_valid             (park_valid),
      .park_lq_index          (park_lq_index),
      .pick_onehot            (pick_onehot),
      .release_ready          (release_ready),
      .order_data_ready_valid (order.data_ready_valid),
      .order_data_ready_sq_pos(order.data_ready_sq_pos),
      .order_addr_ready_valid (order.addr_ready_valid),
      .order_addr_ready_sq_pos(order.addr_ready_sq_pos),
      .order_sq_head          (order.sq_head),
      .mdp                    (mdp)
  );

  // Read the entries for each pipe
  flg_lq_pipe_read #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_static_t (entry_static_t),
      .entry_control_t(entry_control_t),
      .entry_result_t (entry_result_t)
  ) u_read0 (
      .clk                (clk),
      .rst                (rst),
      .static_q           (static_q),
      .control_q          (control_q),
      .result_q           (result_q),
      .claim_valid        (claim_valid[0]),
      .replay_index       (replay_index[0]),
      .ag_lq_index        (ag_lq_index[0]),
      .ag_lq_wrap         (pipe0.ag_lq_wrap),
      .ag_size            (pipe0.ag_size),
      .ag_unsigned        (pipe0.ag_unsigned),
      .ag_dest            (pipe0.ag_dest),
      .ag_rob_id          (pipe0.ag_rob_id),
      .ag_sq_tail         (pipe0.ag_sq_tail),
      .ag_atomic          (pipe0.ag_atomic),
      .replay_va          (pipe0.replay_va),
      .replay_alias_flip  (pipe0.replay_alias_flip),
      .replay_fault       (pipe0.replay_fault),
      .replay_alias_flip2 (pipe0.replay_alias_flip2),
      .replay_split_clean (pipe0.replay_split_clean),
      .replay_fault_second(pipe0.replay_fault_second),
      .replay_split_slow  (pipe0.replay_split_slow)
  );

  flg_lq_pipe_read #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .SQ_ENTRIES     (SQ_ENTRIES),
      .entry_static_t (entry_static_t),
      .entry_control_t(entry_control_t),
      .entry_result_t (entry_result_t)
  ) u_read1 (
      .clk                (clk),
      .rst                (rst),
      .static_q           (static_q),
      .control_q          (control_q),
      .result_q           (result_q),
      .claim_valid        (claim_valid[1]),
      .replay_index       (replay_index[1]),
      .ag_lq_index        (ag_lq_index[1]),
      .ag_lq_wrap         (pipe1.ag_lq_wrap),
      .ag_size            (pipe1.ag_size),
      .ag_unsigned        (pipe1.ag_unsigned),
      .ag_dest            (pipe1.ag_dest),
      .ag_rob_id          (pipe1.ag_rob_id),
      .ag_sq_tail         (pipe1.ag_sq_tail),
      .ag_atomic          (pipe1.ag_atomic),
      .replay_va          (pipe1.replay_va),
      .replay_alias_flip  (pipe1.replay_alias_flip),
      .replay_fault       (pipe1.replay_fault),
      .replay_alias_flip2 (pipe1.replay_alias_flip2),
      .replay_split_clean (pipe1.replay_split_clean),
      .replay_fault_second(pipe1.replay_fault_second),
      .replay_split_slow  (pipe1.replay_split_slow)
  );

  // Replay ready entries and released parked loads
  assign entry_ready = entry_state_ready | release_ready;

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
  assign pipe1.replay_claim = claim_valid[1];
  assign pipe1.replay_valid = replay_valid[1];
  assign pipe1.replay_lq_index = replay_index[1];

  // Offer the oldest load without an MSHR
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

endmodule

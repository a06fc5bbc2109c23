// Load queue entry update

module flg_lq_update
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_control_t = logic,
    parameter type entry_result_t = logic,
    parameter type entry_update_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    output entry_control_t [LQ_ENTRIES-1:0] control_next,
    output logic [LQ_ENTRIES-1:0] control_enable,
    output entry_result_t [LQ_ENTRIES-1:0] result_next,
    output logic [LQ_ENTRIES-1:0] result_enable,
    input logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,

    // Allocation, commit, flush and replay
    input logic [LQ_ENTRIES-1:0] alloc_hit,
    input logic [LQ_ENTRIES-1:0] alloc_wrap,
    input logic [LQ_ENTRIES-1:0] kill,
    input logic [LQ_ENTRIES-1:0] commit_hit,
    input logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot,
    input logic [LQ_ENTRIES-1:0] accept_hit,
    input logic [LQ_ENTRIES-1:0] mark_set,
    input logic [LOAD_PIPES-1:0] wb_mark,
    input logic mdp_disabled,

    // Pipe passes
    input logic [LOAD_PIPES-1:0] wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,
    input logic [LOAD_PIPES-1:0][MSHR_ID_WIDTH-1:0] wb_wait_id,
    input logic [LOAD_PIPES-1:0] wb_wait_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_wait_sq_pos,
    input logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] wb_va,
    input logic [LOAD_PIPES-1:0][PA_WIDTH-1:0] wb_pa,
    input logic [LOAD_PIPES-1:0] wb_alias_flip,
    input logic [LOAD_PIPES-1:0] wb_fwd_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_fwd_oldest,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic [LOAD_PIPES-1:0] wb_split_checked,
    input logic [LOAD_PIPES-1:0] wb_wait_second,
    input logic [LOAD_PIPES-1:0] wb_alias_flip2,
    input logic [LOAD_PIPES-1:0] wb_atomic_fault,
    output logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit,
    output logic [LQ_ENTRIES-1:0] atomic_resolved_hit,
    output entry_result_t [LOAD_PIPES-1:0] pass_result,

    // Unit interfaces
    input logic pipe0_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe0_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_fwd_mask2,
    input logic pipe0_wb_split_slow,
    input logic pipe1_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe1_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_fwd_mask2,
    input logic pipe1_wb_split_slow,
    input logic wake_tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_tlb_refill_id,
    input logic wake_fill_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_fill_mshr_id,
    input logic wake_fill_error,
    input logic wake_fill_alias,
    input logic wake_alloc_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_alloc_mshr_id,
    input logic [LINE_ADDR_WIDTH-1:0] wake_alloc_line,
    input logic handover_done_valid,
    input logic [LqIndexWidth-1:0] handover_done_lq_index,
    input logic handover_done_present,
    input logic [MSHR_ID_WIDTH-1:0] handover_done_mshr_id,
    input logic order_data_ready_valid,
    input logic [SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic order_addr_ready_valid,
    input logic [SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [SqPosWidth-1:0] order_sq_head,
    input logic atomic_done_valid,
    input logic [LqIndexWidth-1:0] atomic_done_index,
    input logic atomic_resolved_valid,
    input logic [LqIndexWidth-1:0] atomic_resolved_lq_index,
    input logic [VA_WIDTH-1:0] atomic_resolved_va,
    input logic [WORD_ADDR_WIDTH-1:0] atomic_resolved_word,
    input logic atomic_resolved_fault,
    input logic uncached_done_valid,
    input logic [LqIndexWidth-1:0] uncached_done_lq_index,
    input logic uncached_done_error
);

  localparam int Sources = LOAD_PIPES + 1;

  entry_update_t [Sources-1:0] update;
  logic [LQ_ENTRIES-1:0][MSHR_ID_WIDTH-1:0] wait_id;
  logic [LQ_ENTRIES-1:0] wait_any;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] wait_sq_pos;
  logic [LQ_ENTRIES-1:0] tlb_match;
  logic [LQ_ENTRIES-1:0] fill_match;
  logic [LQ_ENTRIES-1:0] alloc_match;
  logic [LQ_ENTRIES-1:0] store_match;
  logic [LQ_ENTRIES-1:0] result_from_atomic;
  logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] pass_word;
  logic [LOAD_PIPES-1:0] pass_split;
  logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] pass_word2;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] pass_byte_mask2;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] pass_fwd_mask2;
  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_next;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] word_next;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] byte_mask_next;
  logic [LQ_ENTRIES-1:0] fwd_any_next;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] fwd_oldest_next;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] fwd_mask_next;
  logic [LQ_ENTRIES-1:0] split_next;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] word2_next;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] byte_mask2_next;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] fwd_mask2_next;

  // Resolve the passes and the hand-over
  flg_lq_update_pass #(
      .LQ_ENTRIES    (LQ_ENTRIES),
      .SQ_ENTRIES    (SQ_ENTRIES),
      .entry_result_t(entry_result_t),
      .entry_update_t(entry_update_t)
  ) u_pass (
      .clk                    (clk),
      .rst                    (rst),
      .wb_valid               (wb_valid),
      .wb_lq_index            (wb_lq_index),
      .wb_outcome             (wb_outcome),
      .wb_wait_id             (wb_wait_id),
      .wb_wait_any            (wb_wait_any),
      .wb_wait_sq_pos         (wb_wait_sq_pos),
      .wb_va                  (wb_va),
      .wb_pa                  (wb_pa),
      .wb_fwd_any             (wb_fwd_any),
      .wb_fwd_oldest          (wb_fwd_oldest),
      .wb_fwd_mask            (wb_fwd_mask),
      .wb_byte_mask           (wb_byte_mask),
      .pipe0_wb_split         (pipe0_wb_split),
      .pipe0_wb_word2         (pipe0_wb_word2),
      .pipe0_wb_byte_mask2    (pipe0_wb_byte_mask2),
      .pipe0_wb_fwd_mask2     (pipe0_wb_fwd_mask2),
      .pipe1_wb_split         (pipe1_wb_split),
      .pipe1_wb_word2         (pipe1_wb_word2),
      .pipe1_wb_byte_mask2    (pipe1_wb_byte_mask2),
      .pipe1_wb_fwd_mask2     (pipe1_wb_fwd_mask2),
      .handover_done_present  (handover_done_present),
      .handover_done_mshr_id  (handover_done_mshr_id),
      .wake_tlb_refill_valid  (wake_tlb_refill_valid),
      .wake_tlb_refill_id     (wake_tlb_refill_id),
      .wake_fill_valid        (wake_fill_valid),
      .wake_fill_mshr_id      (wake_fill_mshr_id),
      .wake_fill_error        (wake_fill_error),
      .wake_fill_alias        (wake_fill_alias),
      .order_data_ready_valid (order_data_ready_valid),
      .order_data_ready_sq_pos(order_data_ready_sq_pos),
      .order_addr_ready_valid (order_addr_ready_valid),
      .order_addr_ready_sq_pos(order_addr_ready_sq_pos),
      .order_sq_head          (order_sq_head),
      .update                 (update),
      .pass_result            (pass_result),
      .wb_hit                 (wb_hit)
  );

  // Pick the wait fields of every entry
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      wait_id[i] = control_q[i].wait_for.id;
      wait_any[i] = control_q[i].wait_for.any;
      wait_sq_pos[i] = control_q[i].wait_for.sq_pos;
    end
  end

  // Match the waits against the wake events
  flg_lq_update_wake #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_wake (
      .wait_id                (wait_id),
      .wait_any               (wait_any),
      .wait_sq_pos            (wait_sq_pos),
      .entry_line             (entry_line),
      .mdp_disabled           (mdp_disabled),
      .wake_tlb_refill_valid  (wake_tlb_refill_valid),
      .wake_tlb_refill_id     (wake_tlb_refill_id),
      .wake_fill_valid        (wake_fill_valid),
      .wake_fill_mshr_id      (wake_fill_mshr_id),
      .wake_alloc_valid       (wake_alloc_valid),
      .wake_alloc_line        (wake_alloc_line),
      .order_data_ready_valid (order_data_ready_valid),
      .order_data_ready_sq_pos(order_data_ready_sq_pos),
      .order_addr_ready_valid (order_addr_ready_valid),
      .order_addr_ready_sq_pos(order_addr_ready_sq_pos),
      .order_sq_head          (order_sq_head),
      .tlb_match              (tlb_match),
      .fill_match             (fill_match),
      .alloc_match            (alloc_match),
      .store_match            (store_match)
  );

  // Step the control state of every entry
  flg_lq_update_step #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .entry_control_t(entry_control_t),
      .entry_update_t (entry_update_t)
  ) u_step (
      .control_q               (control_q),
      .control_next            (control_next),
      .control_enable          (control_enable),
      .result_enable           (result_enable),
      .result_from_atomic      (result_from_atomic),
      .alloc_hit               (alloc_hit),
      .alloc_wrap              (alloc_wrap),
      .kill                    (kill),
      .commit_hit              (commit_hit),
      .pick_onehot             (pick_onehot),
      .accept_hit              (accept_hit),
      .mark_set                (mark_set),
      .wb_mark                 (wb_mark),
      .wb_hit                  (wb_hit),
      .update                  (update),
      .wb_outcome              (wb_outcome),
      .wb_alias_flip           (wb_alias_flip),
      .wb_split_checked        (wb_split_checked),
      .wb_wait_second          (wb_wait_second),
      .wb_alias_flip2          (wb_alias_flip2),
      .wb_atomic_fault         (wb_atomic_fault),
      .pipe0_wb_split_slow     (pipe0_wb_split_slow),
      .pipe1_wb_split_slow     (pipe1_wb_split_slow),
      .tlb_match               (tlb_match),
      .fill_match              (fill_match),
      .alloc_match             (alloc_match),
      .store_match             (store_match),
      .wake_fill_error         (wake_fill_error),
      .wake_fill_alias         (wake_fill_alias),
      .wake_alloc_mshr_id      (wake_alloc_mshr_id),
      .handover_done_valid     (handover_done_valid),
      .handover_done_lq_index  (handover_done_lq_index),
      .uncached_done_valid     (uncached_done_valid),
      .uncached_done_lq_index  (uncached_done_lq_index),
      .uncached_done_error     (uncached_done_error),
      .atomic_done_valid       (atomic_done_valid),
      .atomic_done_index       (atomic_done_index),
      .atomic_resolved_valid   (atomic_resolved_valid),
      .atomic_resolved_lq_index(atomic_resolved_lq_index),
      .atomic_resolved_fault   (atomic_resolved_fault),
      .atomic_resolved_hit     (atomic_resolved_hit)
  );

  // Gather the pass fields of both pipes
  assign pass_word = {
    wb_pa[1][PA_WIDTH-1:PA_WIDTH-WORD_ADDR_WIDTH], wb_pa[0][PA_WIDTH-1:PA_WIDTH-WORD_ADDR_WIDTH]
  };
  assign pass_split = {pipe1_wb_split, pipe0_wb_split};
  assign pass_word2 = {pipe1_wb_word2, pipe0_wb_word2};
  assign pass_byte_mask2 = {pipe1_wb_byte_mask2, pipe0_wb_byte_mask2};
  assign pass_fwd_mask2 = {pipe1_wb_fwd_mask2, pipe0_wb_fwd_mask2};

  // Write the virtual addresses
  flg_lq_update_va #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_va (
      .wb_va             (wb_va),
      .pipe1_hit         (wb_hit[1]),
      .result_from_atomic(result_from_atomic),
      .atomic_resolved_va(atomic_resolved_va),
      .va_next           (va_next)
  );

  // Write the physical records
  flg_lq_update_result #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_result (
      .wb_word             (pass_word),
      .wb_byte_mask        (wb_byte_mask),
      .wb_fwd_any          (wb_fwd_any),
      .wb_fwd_oldest       (wb_fwd_oldest),
      .wb_fwd_mask         (wb_fwd_mask),
      .wb_split            (pass_split),
      .wb_word2            (pass_word2),
      .wb_byte_mask2       (pass_byte_mask2),
      .wb_fwd_mask2        (pass_fwd_mask2),
      .pipe1_hit           (wb_hit[1]),
      .result_from_atomic  (result_from_atomic),
      .atomic_resolved_word(atomic_resolved_word),
      .word_next           (word_next),
      .byte_mask_next      (byte_mask_next),
      .fwd_any_next        (fwd_any_next),
      .fwd_oldest_next     (fwd_oldest_next),
      .fwd_mask_next       (fwd_mask_next),
      .split_next          (split_next),
      .word2_next          (word2_next),
      .byte_mask2_next     (byte_mask2_next),
      .fwd_mask2_next      (fwd_mask2_next)
  );

  // Pack the next result of every entry
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      result_next[i].va = va_next[i];
      result_next[i].word = word_next[i];
      result_next[i].byte_mask = byte_mask_next[i];
      result_next[i].fwd_any = fwd_any_next[i];
      result_next[i].fwd_oldest = fwd_oldest_next[i];
      result_next[i].fwd_mask = fwd_mask_next[i];
      result_next[i].split = split_next[i];
      result_next[i].word2 = word2_next[i];
      result_next[i].byte_mask2 = byte_mask2_next[i];
      result_next[i].fwd_mask2 = fwd_mask2_next[i];
    end
  end

endmodule

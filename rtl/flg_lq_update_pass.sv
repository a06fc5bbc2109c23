// Load queue pass resolution

module flg_lq_update_pass
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_result_t = logic,
    parameter type entry_update_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1,
    localparam int Sources = LOAD_PIPES + 1
) (
    input logic clk,
    input logic rst,

    // Pipe passes
    input logic [LOAD_PIPES-1:0] wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,
    input logic [LOAD_PIPES-1:0][MSHR_ID_WIDTH-1:0] wb_wait_id,
    input logic [LOAD_PIPES-1:0] wb_wait_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_wait_sq_pos,
    input logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] wb_va,
    input logic [LOAD_PIPES-1:0][PA_WIDTH-1:0] wb_pa,
    input logic [LOAD_PIPES-1:0] wb_fwd_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_fwd_oldest,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic pipe0_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe0_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_fwd_mask2,
    input logic pipe1_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe1_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_fwd_mask2,

    // Hand-over answer
    input logic                     handover_done_present,
    input logic [MSHR_ID_WIDTH-1:0] handover_done_mshr_id,

    // Wake events
    input logic                          wake_tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_tlb_refill_id,
    input logic                          wake_fill_valid,
    input logic [     MSHR_ID_WIDTH-1:0] wake_fill_mshr_id,
    input logic                          wake_fill_error,
    input logic                          wake_fill_alias,
    input logic                          order_data_ready_valid,
    input logic [        SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic                          order_addr_ready_valid,
    input logic [        SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [        SqPosWidth-1:0] order_sq_head,

    // Resolved passes
    output entry_update_t [Sources-1:0] update,
    output entry_result_t [LOAD_PIPES-1:0] pass_result,
    output logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit
);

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
      .done_present     (handover_done_present),
      .done_mshr_id     (handover_done_mshr_id),
      .tlb_refill_valid (wake_tlb_refill_valid),
      .tlb_refill_id    (wake_tlb_refill_id),
      .fill_valid       (wake_fill_valid),
      .fill_mshr_id     (wake_fill_mshr_id),
      .fill_error       (wake_fill_error),
      .fill_alias       (wake_fill_alias),
      .data_ready_valid (order_data_ready_valid),
      .data_ready_sq_pos(order_data_ready_sq_pos),
      .addr_ready_valid (order_addr_ready_valid),
      .addr_ready_sq_pos(order_addr_ready_sq_pos),
      .sq_head          (order_sq_head),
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

  // Build the entry update of each source
  always_comb begin
    for (int src = 0; src < Sources; src++) begin
      update[src] = '0;
      if (src < LOAD_PIPES) begin
        update[src].wait_for.id = wb_wait_id[src];
        update[src].wait_for.any = wb_wait_any[src];
        update[src].wait_for.sq_pos = wb_wait_sq_pos[src];
      end else begin
        update[src].wait_for.id = handover_done_mshr_id;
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
      pass_result[p].split = p == 0 ? pipe0_wb_split : pipe1_wb_split;
      pass_result[p].word2 = p == 0 ? pipe0_wb_word2 : pipe1_wb_word2;
      pass_result[p].byte_mask2 = p == 0 ? pipe0_wb_byte_mask2 : pipe1_wb_byte_mask2;
      pass_result[p].fwd_mask2 = p == 0 ? pipe0_wb_fwd_mask2 : pipe1_wb_fwd_mask2;
    end
  end

  // Decode the entry of each pass
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        wb_hit[p][i] = wb_valid[p] && wb_lq_index[p] == LqIndexWidth'(i);
      end
    end
  end

endmodule

// Load queue wake match

module flg_lq_update_wake
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    // What each entry waits for
    input logic [LQ_ENTRIES-1:0][  MSHR_ID_WIDTH-1:0] wait_id,
    input logic [LQ_ENTRIES-1:0]                      wait_any,
    input logic [LQ_ENTRIES-1:0][     SqPosWidth-1:0] wait_sq_pos,
    input logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic                                       mdp_disabled,

    // Wake events
    input logic                          wake_tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_tlb_refill_id,
    input logic                          wake_fill_valid,
    input logic [     MSHR_ID_WIDTH-1:0] wake_fill_mshr_id,
    input logic                          wake_alloc_valid,
    input logic [   LINE_ADDR_WIDTH-1:0] wake_alloc_line,
    input logic                          order_data_ready_valid,
    input logic [        SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic                          order_addr_ready_valid,
    input logic [        SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [        SqPosWidth-1:0] order_sq_head,

    // Entries whose wait an event matches
    output logic [LQ_ENTRIES-1:0] tlb_match,
    output logic [LQ_ENTRIES-1:0] fill_match,
    output logic [LQ_ENTRIES-1:0] alloc_match,
    output logic [LQ_ENTRIES-1:0] store_match
);

  // Match a store whose address and data have both arrived
  function automatic logic store_ready(input logic [SqPosWidth-1:0] pos);
    return (order_data_ready_valid && order_data_ready_sq_pos == pos) ||
        (order_addr_ready_valid && order_addr_ready_sq_pos == pos);
  endfunction

  // Match every entry against each event
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic store_gone;
      store_gone = position_older(QUEUE_POS_MAX_WIDTH'(wait_sq_pos[i]),
                                  QUEUE_POS_MAX_WIDTH'(order_sq_head), SqIndexWidth);
      tlb_match[i] = wake_tlb_refill_valid &&
          (wait_any[i] || wake_tlb_refill_id == wait_id[i][DTLB_MISS_ID_WIDTH-1:0]);
      fill_match[i] = wake_fill_valid && wake_fill_mshr_id == wait_id[i];
      alloc_match[i] = wake_alloc_valid && wake_alloc_line == entry_line[i];
      store_match[i] = store_gone || store_ready(wait_sq_pos[i]) || mdp_disabled;
    end
  end

endmodule

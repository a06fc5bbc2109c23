// Load queue allocation and pointers

module flg_lq_alloc
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_static_t = logic,
    parameter type entry_control_t = logic,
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
    input  logic [    SqIndexWidth:0]                   sq_tail,
    output logic [DISPATCH_WIDTH-1:0]                   lq_take,

    // Commit and flush
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic                          flush_valid,
    input logic [        LqIndexWidth:0] flush_lq_tail,

    // Pointers
    output logic [  LqIndexWidth:0] head_q,
    output logic [  LqIndexWidth:0] tail_q,
    output logic [LqCountWidth-1:0] free_count_q,

    // Entry events
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    output logic flush_discards,
    output logic [LQ_ENTRIES-1:0] alloc_hit,
    output logic [LQ_ENTRIES-1:0] alloc_wrap,
    output logic [LQ_ENTRIES-1:0] commit_hit,
    output logic [LQ_ENTRIES-1:0] kill,

    // Fields written at dispatch
    output entry_static_t [LQ_ENTRIES-1:0] static_q,
    output logic [LQ_ENTRIES-1:0] static_enable
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int SqPosWidth = SqIndexWidth + 1;
  localparam logic [LqIndexWidth:0] LqEntriesWide = LqPosWidth'(LQ_ENTRIES);
  localparam logic [SqIndexWidth:0] SqEntriesWide = SqPosWidth'(SQ_ENTRIES);

  logic [LqPosWidth-1:0] head_next;
  logic [LqPosWidth-1:0] tail_next;
  logic [DISPATCH_WIDTH-1:0] sq_take;
  logic [DISPATCH_WIDTH-1:0][LqPosWidth-1:0] slot_lq_pos;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] slot_sq_pos;
  logic [1:0] alloc_count;
  entry_static_t [DISPATCH_WIDTH-1:0] slot_static;
  entry_static_t [LQ_ENTRIES-1:0] static_next;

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

  // Store the dispatch fields
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (static_enable[i]) begin
        static_q[i] <= static_next[i];
      end
    end
  end

endmodule

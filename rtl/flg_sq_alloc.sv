// Store queue allocation

module flg_sq_alloc
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int LqPosWidth   = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Dispatch
    output logic                                      dispatch_ready,
    input  logic [DISPATCH_WIDTH-1:0]                 dispatch_valid,
    input  logic [DISPATCH_WIDTH-1:0][KIND_WIDTH-1:0] dispatch_kind,
    output logic [    SqPosWidth-1:0]                 sq_tail,
    output logic [  SqCountWidth-1:0]                 sq_free_count,
    input  logic [    LqPosWidth-1:0]                 lq_tail,
    output logic                                      std_issue_ready,

    // Slots placed in the queue
    output logic [DISPATCH_WIDTH-1:0][    SqPosWidth-1:0] slot_pos,
    output logic [DISPATCH_WIDTH-1:0][    LqPosWidth-1:0] slot_lq_tail,
    output logic [    SQ_ENTRIES-1:0][DISPATCH_WIDTH-1:0] alloc_slot,

    // Commit, flush and departure
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic                          flush_valid,
    input logic [        SqPosWidth-1:0] flush_sq_tail,
    input logic                          depart,

    // Pointers
    output logic [SqPosWidth-1:0] head,
    output logic [SqPosWidth-1:0] tail,
    output logic [SqPosWidth-1:0] commit_pos,
    output logic                  sq_drained
);

  function automatic logic [SqPosWidth-1:0] pos_add(input logic [SqPosWidth-1:0] pos,
                                                    input logic [1:0] count);
    logic [SqIndexWidth:0] index;
    index = {1'b0, pos[SqIndexWidth-1:0]} + (SqIndexWidth + 1)'(count);
    if (index >= (SqIndexWidth + 1)'(SQ_ENTRIES))
      return {~pos[SqIndexWidth], SqIndexWidth'(index - (SqIndexWidth + 1)'(SQ_ENTRIES))};
    return {pos[SqIndexWidth], index[SqIndexWidth-1:0]};
  endfunction

  function automatic logic [LqPosWidth-1:0] lq_pos_add(input logic [LqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [LqIndexWidth:0] index;
    index = {1'b0, pos[LqIndexWidth-1:0]} + (LqIndexWidth + 1)'(count);
    if (index >= (LqIndexWidth + 1)'(LQ_ENTRIES))
      return {~pos[LqIndexWidth], LqIndexWidth'(index - (LqIndexWidth + 1)'(LQ_ENTRIES))};
    return {pos[LqIndexWidth], index[LqIndexWidth-1:0]};
  endfunction

  function automatic logic [SqCountWidth-1:0] occupancy(input logic [SqPosWidth-1:0] from,
                                                        input logic [SqPosWidth-1:0] to);
    if (from[SqIndexWidth] == to[SqIndexWidth])
      return SqCountWidth'(to[SqIndexWidth-1:0]) - SqCountWidth'(from[SqIndexWidth-1:0]);
    return SqCountWidth'(SQ_ENTRIES) - SqCountWidth'(from[SqIndexWidth-1:0]) +
        SqCountWidth'(to[SqIndexWidth-1:0]);
  endfunction

  function automatic logic takes_sq(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO || kind == KIND_FENCE ||
        kind == KIND_FENCE_I || kind == KIND_SFENCE;
  endfunction

  function automatic logic takes_lq(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_LOAD || kind == KIND_LR || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  logic [    SqPosWidth-1:0] head_next;
  logic [    SqPosWidth-1:0] tail_next;
  logic [    SqPosWidth-1:0] commit_pos_next;
  logic [               1:0] alloc_count;
  logic [DISPATCH_WIDTH-1:0] slot_take;

  // Hold ready high through reset and mask it, so the first cycle after reset accepts traffic
  logic                      ready_q;

  assign dispatch_ready  = ready_q && !rst;
  assign std_issue_ready = ready_q && !rst;

  // Place each dispatch slot
  always_comb begin
    logic [1:0] sq_before;
    logic [1:0] lq_before;
    sq_before = '0;
    lq_before = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      slot_take[slot] = dispatch_valid[slot] && dispatch_ready && !flush_valid &&
          takes_sq(dispatch_kind[slot]);
      slot_pos[slot] = pos_add(tail, sq_before);
      slot_lq_tail[slot] = lq_pos_add(lq_tail, lq_before);
      if (dispatch_valid[slot] && takes_sq(dispatch_kind[slot])) sq_before = sq_before + 1'b1;
      if (dispatch_valid[slot] && takes_lq(dispatch_kind[slot])) lq_before = lq_before + 1'b1;
    end
    alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++)
    if (slot_take[slot]) alloc_count = alloc_count + 1'b1;
  end

  // Decode the entry each slot takes
  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        alloc_slot[entry][slot] = slot_take[slot] &&
            slot_pos[slot][SqIndexWidth-1:0] == SqIndexWidth'(entry);
      end
    end
  end

  // Advance the pointers and counts
  assign head_next = depart ? pos_add(head, 2'd1) : head;
  assign tail_next = flush_valid ? flush_sq_tail : pos_add(tail, alloc_count);
  assign commit_pos_next = pos_add(commit_pos, commit_sq_count);
  assign sq_drained = head_next == commit_pos_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      head          <= '0;
      tail          <= '0;
      commit_pos    <= '0;
      sq_tail       <= '0;
      sq_free_count <= SqCountWidth'(SQ_ENTRIES);
      ready_q       <= 1'b1;
    end else begin
      head          <= head_next;
      tail          <= tail_next;
      commit_pos    <= commit_pos_next;
      sq_tail       <= tail_next;
      sq_free_count <= SqCountWidth'(SQ_ENTRIES) - occupancy(head_next, tail_next);
      ready_q       <= 1'b1;
    end
  end

endmodule

// Load queue head offers

module flg_lq_head
  import flg_pkg::*;
#(
    parameter  int  LQ_ENTRIES      = 72,
    parameter  int  SQ_ENTRIES      = 48,
    parameter  type entry_static_t  = logic,
    parameter  type entry_control_t = logic,
    parameter  type entry_result_t  = logic,
    localparam int  LqIndexWidth    = $clog2(LQ_ENTRIES),
    localparam int  SqIndexWidth    = $clog2(SQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_static_t [LQ_ENTRIES-1:0] static_q,
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    input entry_result_t [LQ_ENTRIES-1:0] result_q,
    input logic [LQ_ENTRIES-1:0][CAUSE_WIDTH-1:0] atomic_cause_q,
    input logic [LqIndexWidth:0] head_q,
    input logic [LqIndexWidth:0] tail_q,
    input logic head_rob_oldest,
    input logic [LQ_ENTRIES-1:0] kill,

    // Unit interfaces
    output logic atomic_head_valid,
    output logic [LqIndexWidth:0] atomic_head_pos,
    output logic [KIND_WIDTH-1:0] atomic_head_kind,
    output logic [ROB_ID_WIDTH-1:0] atomic_head_rob_id,
    output logic [DEST_WIDTH-1:0] atomic_head_dest,
    output logic [SIZE_WIDTH-1:0] atomic_head_size,
    output logic [AMO_OP_WIDTH-1:0] atomic_head_amo_op,
    output logic atomic_head_aq,
    output logic atomic_head_fault,
    output logic [CAUSE_WIDTH-1:0] atomic_head_cause,
    output logic [VA_WIDTH-1:0] atomic_head_va,
    output logic [PA_WIDTH-1:0] atomic_head_pa,
    output logic [SqIndexWidth-1:0] atomic_head_sq_index,
    output logic uncached_offer_valid,
    output logic [LqIndexWidth:0] uncached_offer_pos,
    output logic [PA_WIDTH-1:0] uncached_offer_pa,
    output logic [BYTES_PER_WORD-1:0] uncached_offer_byte_mask
);

  // Offer the head atomic once its address is known
  logic [LqIndexWidth-1:0] head_index;

  assign head_index = head_q[LqIndexWidth-1:0];
  assign atomic_head_valid = head_q != tail_q && control_q[head_index].state == ENTRY_ATOMIC;
  assign atomic_head_pos = head_q;
  assign atomic_head_kind = static_q[head_index].kind;
  assign atomic_head_rob_id = static_q[head_index].rob_id;
  assign atomic_head_dest = static_q[head_index].dest;
  assign atomic_head_size = static_q[head_index].size;
  assign atomic_head_amo_op = static_q[head_index].amo_op;
  assign atomic_head_aq = static_q[head_index].aq;
  assign atomic_head_fault = control_q[head_index].fault;
  assign atomic_head_cause = atomic_cause_q[head_index];
  assign atomic_head_va = result_q[head_index].va;
  assign atomic_head_pa = {result_q[head_index].word, result_q[head_index].va[2:0]};
  assign atomic_head_sq_index = static_q[head_index].sq_tail[SqIndexWidth-1:0];

  // Offer the ROB-oldest load that waits for an uncached read
  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  logic head_uncached;

  assign head_uncached = head_rob_oldest && control_q[head_index].state == ENTRY_WAIT
      && control_q[head_index].wait_for.cause == WAIT_UNCACHED && !kill[head_index];

  always_ff @(posedge clk) begin
    if (rst) uncached_offer_valid <= 1'b0;
    else uncached_offer_valid <= head_uncached;
  end

  always_ff @(posedge clk) begin
    if (head_uncached) begin
      uncached_offer_pos <= {control_q[head_index].wrap, head_index};
      uncached_offer_pa <= {
        result_q[head_index].word, result_q[head_index].va[ByteOffsetWidth-1:0]
      };
      uncached_offer_byte_mask <= result_q[head_index].byte_mask;
    end
  end

endmodule

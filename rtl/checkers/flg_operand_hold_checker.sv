// Comparator operand hold checker

module flg_operand_hold_checker #(
    parameter string NAME  = "lookup",
    parameter int    WIDTH = 8
) (
    input logic clk,
    input logic rst,

    input logic             pass,
    input logic [WIDTH-1:0] operand
);

  // Keep last cycle's operand
  logic [WIDTH-1:0] operand_q;
  logic             operand_known;

  always_ff @(posedge clk) begin
    operand_q <= operand;
    if (rst) operand_known <= 1'b0;
    else operand_known <= 1'b1;
  end

  // The operand changes only in a cycle whose lookup the filter passes
  a_operand_held :
  assert property (@(posedge clk) disable iff (rst) operand_known && !pass |-> operand == operand_q)
  else $error("%s: the operand changed in a cycle whose lookup the filter skipped", NAME);

endmodule

bind flg_lq_ordering flg_operand_hold_checker #(
    .NAME ("LQ store-address search"),
    .WIDTH(SearchOffsetWidth + BYTES_PER_WORD + SqPosWidth)
) u_flg_operand_hold_checker (
    .clk    (clk),
    .rst    (rst),
    .pass   (filter_search[FilterStore]),
    .operand({store_offset, store_byte_mask, store_sq_pos})
);

// Load queue virtual addresses

module flg_lq_va
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72
) (
    input logic clk,

    input  logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_next,
    input  logic [LQ_ENTRIES-1:0]               va_enable,
    output logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_q
);

  // Store each pass's address for its replay under the pass enable
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (va_enable[i]) begin
        va_q[i] <= va_next[i];
      end
    end
  end

endmodule

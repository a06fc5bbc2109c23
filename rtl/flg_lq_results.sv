// Load queue pass results

module flg_lq_results #(
    parameter int  LQ_ENTRIES   = 72,
    parameter type entry_pass_t = logic
) (
    input logic clk,

    input  entry_pass_t [LQ_ENTRIES-1:0] pass_next,
    input  logic        [LQ_ENTRIES-1:0] pass_enable,
    output entry_pass_t [LQ_ENTRIES-1:0] pass_q
);

  // Store each pass's words, masks and forwarding under its enable
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (pass_enable[i]) begin
        pass_q[i] <= pass_next[i];
      end
    end
  end

endmodule

// Formal start in reset

module flg_formal_start (
    input  logic clk,
    input  logic rst,
    output logic started
);

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Hold reset in the first cycle
  always_comb begin
    if (!started) assume (rst);
  end

endmodule

// ASAP7 fakeram_32x46 simulation model

module fakeram_32x46 (
    output logic [45:0] rd_out,
    input  logic [ 4:0] addr_in,
    input  logic        we_in,
    input  logic [45:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [45:0] mem[32];

  // Write, or read with the data held until the next read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

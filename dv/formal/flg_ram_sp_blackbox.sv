// RAM wrapper left open for proofs

// The read data has no driver here, and the proof script makes it a free input in every
// cycle, so a proof holds for any macro contents.
module flg_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [    WIDTH-1:0] rdata
);

endmodule

// Single-port RAM wrapper

module flg_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // Pick the ASAP7 macro of this shape
  if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeram_32x46 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (ce)
    );
  end else begin : g_no_macro
    $error("flg_ram_sp: no ASAP7 macro is %0d x %0d", DEPTH, WIDTH);
  end

endmodule

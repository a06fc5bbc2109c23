// L1 data array

module flg_dcache_data
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int MacrosPerLane = L1_WAYS / 2,
    localparam int RowWidth = SET_WIDTH + 1
) (
    input  logic                                                                         clk,
    input  logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0]                 ce,
    input  logic [DATA_BANKS-1:0][ MacrosPerLane-1:0][     RowWidth-1:0]                 addr,
    input  logic [DATA_BANKS-1:0]                                                        we,
    input  logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][   LANE_WIDTH-1:0]                 wdata,
    output logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0][LANE_WIDTH-1:0] rdata
);

  // One macro per bank, lane and way pair
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES_PER_BANK; lane++) begin : g_lane
      for (genvar macro = 0; macro < MacrosPerLane; macro++) begin : g_macro
        flg_ram_sp #(
            .DEPTH(2 * L1_SETS),
            .WIDTH(LANE_WIDTH)
        ) u_ram (
            .clk  (clk),
            .ce   (ce[bank][lane][macro]),
            .we   (we[bank]),
            .addr (addr[bank][macro]),
            .wdata(wdata[bank][lane]),
            .rdata(rdata[bank][lane][macro])
        );
      end
    end
  end

endmodule

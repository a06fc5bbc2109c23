// Entry payload hold checker

module flg_hold_checker #(
    parameter string NAME    = "queue",
    parameter int    ENTRIES = 16,
    parameter int    WIDTH   = 8
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0]            enable,
    input logic [ENTRIES-1:0][WIDTH-1:0] payload
);

  // An entry's payload changes only in a cycle after its enable
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_payload_holds :
    assert property (@(posedge clk) disable iff (rst) !enable[e] |=> $stable(payload[e]))
    else $error("%s: entry %0d changed its payload without its enable", NAME, e);
  end

endmodule

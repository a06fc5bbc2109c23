// MSHR entry checker

module flg_mshr_entry_checker (
    input logic clk,
    input logic rst,
    input logic busy,
    input logic woken,
    input logic wake_grant
);

  // Once its wake has gone out, an entry reports it until it frees, so no load can join it
  // and then wait for a wake that never comes
  logic wake_seen;

  always_ff @(posedge clk) begin
    if (rst || !busy) wake_seen <= 1'b0;
    else if (wake_grant) wake_seen <= 1'b1;
  end

  a_woken_until_free :
  assert property (@(posedge clk) disable iff (rst) busy && wake_seen |-> woken)
  else $error("MSHR entry stopped reporting its wake before it freed");

endmodule

bind flg_mshr_entry flg_mshr_entry_checker u_entry_checker (
    .clk       (clk),
    .rst       (rst),
    .busy      (busy),
    .woken     (woken),
    .wake_grant(wake_grant)
);

// MSHR L1 port checker

module flg_mshr_dc_arb_checker
  import flg_pkg::*;
#(
    parameter int MSHR_COUNT = 16
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  probe_valid,
    input logic                  probe_ready,
    input logic                  probe_snoop,
    input logic [ SET_WIDTH-1:0] probe_set,
    input logic [ TAG_WIDTH-1:0] probe_ptag,
    input logic                  probe_resp_valid,
    input logic                  probe_taken_q,
    input logic [MSHR_COUNT-1:0] probe_grant,
    input logic [MSHR_COUNT-1:0] probe_resp_mine,
    input logic                  snoop_probe_request,
    input logic                  snoop_probe_grant,
    input logic                  snoop_probe_resp
);

  localparam int FieldWidth = 1 + SET_WIDTH + TAG_WIDTH;

  logic                  waiting_q;
  logic [FieldWidth-1:0] fields_q;
  logic [  MSHR_COUNT:0] answer_owner;
  logic                  answer_routed;

  // Remember a probe that the L1 did not take
  always_ff @(posedge clk) begin
    waiting_q <= !rst && probe_valid && !probe_ready;
    fields_q  <= {probe_snoop, probe_set, probe_ptag};
  end

  assign answer_owner  = {probe_resp_mine, snoop_probe_resp};
  assign answer_routed = $onehot0(answer_owner) && (probe_resp_valid == |answer_owner);

  // Route answers by the registered take, which needs the L1 to answer exactly a cycle later
  a_probe_answer_next :
  assert property (@(posedge clk) disable iff (rst) probe_resp_valid == probe_taken_q)
  else $error("flg_mshr_dc_arb: tag probe answer not in the cycle after the take");

  a_probe_answer_once :
  assert property (@(posedge clk) disable iff (rst) answer_routed)
  else $error("flg_mshr_dc_arb: tag probe answer not routed to exactly one owner");

  // Keep a probe that was not taken on the port unchanged
  a_probe_held :
  assert property (@(posedge clk) disable iff (rst)
      waiting_q |-> probe_valid && {probe_snoop, probe_set, probe_ptag} == fields_q)
  else $error("flg_mshr_dc_arb: tag probe changed or dropped before the L1 took it");

  // Grant one probe at a time, to a requester, and never while an earlier one waits
  a_probe_grant_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0({probe_grant, snoop_probe_grant}))
  else $error("flg_mshr_dc_arb: two tag probes granted in one cycle");

  a_snoop_grant_request :
  assert property (@(posedge clk) disable iff (rst) snoop_probe_grant |-> snoop_probe_request)
  else $error("flg_mshr_dc_arb: snoop probe granted without a request");

  a_probe_grant_sent :
  assert property (@(posedge clk) disable iff (rst)
      |{probe_grant, snoop_probe_grant} |-> probe_valid && !waiting_q)
  else $error("flg_mshr_dc_arb: tag probe granted while an earlier one waits for the L1");

endmodule

bind flg_mshr_dc_arb flg_mshr_dc_arb_checker #(
    .MSHR_COUNT(MSHR_COUNT)
) u_dc_arb_checker (
    .clk                (clk),
    .rst                (rst),
    .probe_valid        (dc.probe_valid),
    .probe_ready        (dc.probe_ready),
    .probe_snoop        (dc.probe_snoop),
    .probe_set          (dc.probe_set),
    .probe_ptag         (dc.probe_ptag),
    .probe_resp_valid   (dc.probe_resp_valid),
    .probe_taken_q      (probe_taken_q),
    .probe_grant        (probe_grant),
    .probe_resp_mine    (probe_resp_mine),
    .snoop_probe_request(snoop_probe_request),
    .snoop_probe_grant  (snoop_probe_grant),
    .snoop_probe_resp   (snoop_probe_resp)
);

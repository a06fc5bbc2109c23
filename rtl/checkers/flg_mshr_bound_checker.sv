// MSHR completion bound checker

module flg_mshr_bound_checker
  import flg_pkg::*;
#(
    parameter int MSHR_COUNT = 16
) (
    input logic clk,
    input logic rst,

    input logic [MSHR_COUNT-1:0] entry_busy,

    input logic                         creq_valid,
    input logic                         creq_ready,
    input logic [ REQ_OPCODE_WIDTH-1:0] creq_opcode,
    input logic [     COH_ID_WIDTH-1:0] creq_id,
    input logic                         cresp_valid,
    input logic                         cresp_ready,
    input logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input logic [     COH_ID_WIDTH-1:0] cresp_id,
    input logic                         cresp_beat,
    input logic                         srsp_valid,
    input logic                         srsp_ready,
    input logic                         snoop_busy,
    input logic                         port_stalled
);

  // Cycles an MSHR may stay busy, apart from cycles in which the L2 owes it an answer, the
  // coherence channels or the L1 ports hold a request back, or a snoop is in progress. The
  // limit is loose because with 16 MSHRs an entry also waits behind the others for the shared
  // ports.
  localparam int BusyBound = 1024;

  logic                  outside_wait;
  logic [MSHR_COUNT-1:0] l2_owes;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst) begin
        l2_owes[m] <= 1'b0;
      end else if (creq_valid && creq_ready && creq_id == COH_ID_WIDTH'(m) &&
                   (creq_opcode == REQ_GET_S || creq_opcode == REQ_GET_M)) begin
        l2_owes[m] <= 1'b1;
      end else if (cresp_valid && cresp_ready && cresp_id == COH_ID_WIDTH'(m) &&
                   (cresp_beat || cresp_opcode == RESP_UPGRADE)) begin
        l2_owes[m] <= 1'b0;
      end
    end
  end

  assign outside_wait = (creq_valid && !creq_ready) || (srsp_valid && !srsp_ready) ||
      snoop_busy || port_stalled;

  logic [MSHR_COUNT-1:0][10:0] busy_cycles;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || !entry_busy[m]) busy_cycles[m] <= '0;
      else if (!outside_wait && !l2_owes[m] && busy_cycles[m] != 11'h7ff)
        busy_cycles[m] <= busy_cycles[m] + 1'b1;
    end
  end

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_entry
    a_mshr_frees :
    assert property (@(posedge clk) disable iff (rst) busy_cycles[m] < 11'(BusyBound))
    else $error("MSHR %0d stayed busy %0d cycles of its own", m, BusyBound);
  end

endmodule

bind flg_mshr flg_mshr_bound_checker #(
    .MSHR_COUNT(MSHR_COUNT)
) u_bound_checker (
    .clk(clk),
    .rst(rst),
    .entry_busy(entry_busy),
    .creq_valid(creq_valid),
    .creq_ready(creq_ready),
    .creq_opcode(creq_opcode),
    .creq_id(creq_id),
    .cresp_valid(cresp_valid),
    .cresp_ready(cresp_ready),
    .cresp_opcode(cresp_opcode),
    .cresp_id(cresp_id),
    .cresp_beat(cresp_beat),
    .srsp_valid(srsp_valid),
    .srsp_ready(srsp_ready),
    .snoop_busy(snp_valid || u_snoop.step != u_snoop.SNOOP_IDLE),
    .port_stalled((dc.probe_valid && !dc.probe_ready) || (dc.victim_valid && !dc.victim_ready) ||
                  (dc.state_valid && !dc.state_ready) || (dc.fill_valid && !dc.fill_ready) ||
                  (dc.read_valid && !dc.read_ready))
);

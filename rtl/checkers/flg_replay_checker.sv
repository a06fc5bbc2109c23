// Replay selector progress checker

module flg_replay_checker
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [  LQ_ENTRIES-1:0]                 ready,
    input logic [LqIndexWidth-1:0]                 head,
    input logic [  LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot
);

  // Cycles in which the oldest ready load may go unpicked, while a pipe sits out the hold
  // after a split or slow replay
  localparam int PickBound = 3;

  function automatic logic [LqIndexWidth-1:0] age_of(input int entry);
    logic [LqIndexWidth:0] distance;
    distance = {1'b0, LqIndexWidth'(entry)} - {1'b0, head};
    if (LqIndexWidth'(entry) < head) distance = distance + (LqIndexWidth + 1)'(LQ_ENTRIES);
    return LqIndexWidth'(distance);
  endfunction

  // Find the oldest ready load
  logic [LQ_ENTRIES-1:0] oldest_ready;

  always_comb begin
    logic                    found;
    logic [LqIndexWidth-1:0] best;
    oldest_ready = '0;
    found = 1'b0;
    best = '0;
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      if (ready[entry] && (!found || age_of(entry) < best)) begin
        found = 1'b1;
        best  = age_of(entry);
      end
    end
    for (int entry = 0; entry < LQ_ENTRIES; entry++)
    oldest_ready[entry] = found && ready[entry] && age_of(entry) == best;
  end

  // Count the cycles each entry has waited as the oldest ready load
  logic [LQ_ENTRIES-1:0][2:0] wait_count;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      if (rst || !oldest_ready[entry] || pick_onehot[0][entry] || pick_onehot[1][entry])
        wait_count[entry] <= '0;
      else if (wait_count[entry] != 3'd7) wait_count[entry] <= wait_count[entry] + 1'b1;
    end
  end

  for (genvar entry = 0; entry < LQ_ENTRIES; entry++) begin : g_entry
    a_oldest_ready_picked :
    assert property (@(posedge clk) disable iff (rst) wait_count[entry] < 3'(PickBound))
    else $error("replay: oldest ready load %0d waited %0d cycles for a pipe", entry, PickBound);
  end

endmodule

bind flg_replay flg_replay_checker #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_replay_checker (
    .clk        (clk),
    .rst        (rst),
    .ready      (ready),
    .head       (head),
    .pick_onehot(pick_onehot)
);

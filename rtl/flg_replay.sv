// Replay selector

module flg_replay
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [  LQ_ENTRIES-1:0] ready,
    input logic [  LQ_ENTRIES-1:0] starved,
    input logic [  LQ_ENTRIES-1:0] in_pipe,
    input logic [  LQ_ENTRIES-1:0] kill,
    input logic [  LQ_ENTRIES-1:0] split,
    input logic [  LQ_ENTRIES-1:0] slow,
    input logic [LqIndexWidth-1:0] head,
    input logic                    head_rob_oldest,

    output logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot,
    output logic [LOAD_PIPES-1:0]                 claim_valid,

    output logic [LOAD_PIPES-1:0]                   replay_valid,
    output logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index
);

  logic                                      first_valid;
  logic [  LQ_ENTRIES-1:0]                   first_onehot;
  logic [LqIndexWidth-1:0]                   first_index;
  logic                                      second_valid;
  logic [  LQ_ENTRIES-1:0]                   second_onehot;
  logic [LqIndexWidth-1:0]                   second_index;
  logic [  LQ_ENTRIES-1:0]                   head_onehot;
  logic [  LQ_ENTRIES-1:0]                   urgent_vector;
  logic                                      urgent;
  logic [  LOAD_PIPES-1:0]                   pick_valid;
  logic [  LOAD_PIPES-1:0][LqIndexWidth-1:0] pick_index;
  logic [  LOAD_PIPES-1:0]                   present_q;
  logic [  LOAD_PIPES-1:0][LqIndexWidth-1:0] claim_index;
  logic [  LOAD_PIPES-1:0]                   hold_q;
  logic [  LOAD_PIPES-1:0]                   hold_more_q;

  // Pick the oldest ready load
  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_first (
      .request(ready),
      .head   (head),
      .valid  (first_valid),
      .onehot (first_onehot),
      .index  (first_index)
  );

  // Pick the next oldest
  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_second (
      .request(ready & ~first_onehot),
      .head   (head),
      .valid  (second_valid),
      .onehot (second_onehot),
      .index  (second_index)
  );

  // Flag a starved or ROB-oldest winner
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      head_onehot[i] = head == LqIndexWidth'(i);
    end
  end

  assign urgent_vector = starved | (head_onehot & {LQ_ENTRIES{head_rob_oldest}});
  assign urgent = |(first_onehot & urgent_vector);

  // Route the picks to the pipes
  // An urgent load goes to pipe 0, which wins data banks over pipe 1 and takes
  // the slot from new issue there. Pipe 1 then takes the next oldest. A pipe
  // that replays a split load next is held for one pick, so that its second
  // part has the cycle after, or for two when the parts run a cycle apart.
  always_comb begin
    if (urgent) begin
      pick_valid[0]  = first_valid;
      pick_onehot[0] = first_onehot;
      pick_index[0]  = first_index;
      pick_valid[1]  = second_valid;
      pick_onehot[1] = second_onehot;
      pick_index[1]  = second_index;
    end else begin
      pick_valid[0]  = 1'b0;
      pick_onehot[0] = '0;
      pick_index[0]  = '0;
      pick_valid[1]  = first_valid;
      pick_onehot[1] = first_onehot;
      pick_index[1]  = first_index;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (hold_q[p]) begin
        pick_valid[p]  = 1'b0;
        pick_onehot[p] = '0;
      end
    end
  end

  // Register the claims
  always_ff @(posedge clk) begin
    if (rst) begin
      claim_valid <= '0;
      hold_q <= '0;
      hold_more_q <= '0;
    end else begin
      claim_valid <= pick_valid;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        hold_q[p] <= (pick_valid[p] && |(pick_onehot[p] & split)) || hold_more_q[p];
        hold_more_q[p] <= pick_valid[p] && |(pick_onehot[p] & slow);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (pick_valid[p]) begin
        claim_index[p] <= pick_index[p];
      end
    end
  end

  // Present the claimed replays
  // A claim whose entry was flushed meanwhile leaves its cycle empty, and the
  // pipe-state check also drops a claim whose index has been reallocated.
  always_ff @(posedge clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (rst) begin
        present_q[p] <= 1'b0;
      end else begin
        present_q[p] <= claim_valid[p] && !kill[claim_index[p]] && in_pipe[claim_index[p]];
      end
      if (claim_valid[p]) begin
        replay_index[p] <= claim_index[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      replay_valid[p] = present_q[p] && !kill[replay_index[p]];
    end
  end

endmodule

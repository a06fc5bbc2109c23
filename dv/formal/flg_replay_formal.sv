// Replay selector progress proof

module flg_replay_formal
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 4,
    parameter  int PICK_BOUND   = 3,
    parameter  int COMMIT_MAX   = 3,
    parameter  int PASS_CYCLES  = 4,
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
    input logic                    head_rob_oldest
);

  // Track one entry, chosen freely by the solver. The register has no reset or initial value.
  logic [LqIndexWidth-1:0] tracked;

  always_ff @(posedge clk) tracked <= tracked;

  logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot;
  logic [LOAD_PIPES-1:0] claim_valid;
  logic [LOAD_PIPES-1:0] replay_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_index;

  flg_replay #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_replay (
      .clk            (clk),
      .rst            (rst),
      .ready          (ready),
      .starved        (starved),
      .in_pipe        (in_pipe),
      .kill           (kill),
      .split          (split),
      .slow           (slow),
      .head           (head),
      .head_rob_oldest(head_rob_oldest),
      .pick_onehot    (pick_onehot),
      .claim_valid    (claim_valid),
      .replay_valid   (replay_valid),
      .replay_index   (replay_index)
  );

  // Start in reset
  logic started;

  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  // Move the head forward only, by at most three commits, and never past a ready load
  logic [LqIndexWidth-1:0] head_q;

  always_ff @(posedge clk) head_q <= head;

  always_comb begin
    if (started && !rst) begin
      assume (LqIndexWidth'(head - head_q) <= LqIndexWidth'(COMMIT_MAX));
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        if (ready[entry])
          assume (LqIndexWidth'(LqIndexWidth'(entry) - head) <=
                  LqIndexWidth'(LqIndexWidth'(entry) - head_q));
      end
    end
  end

  // Keep a load starved until it leaves, and the head ROB-oldest until it commits
  logic [LQ_ENTRIES-1:0] ready_q;
  logic [LQ_ENTRIES-1:0] starved_q;
  logic                  head_rob_oldest_q;

  always_ff @(posedge clk) begin
    ready_q           <= ready;
    starved_q         <= starved;
    head_rob_oldest_q <= head_rob_oldest;
  end

  always_comb begin
    if (started && !rst) begin
      assume ((starved_q & ready_q & ready & ~starved) == '0);
      if (head == head_q && head_rob_oldest_q) assume (head_rob_oldest);
    end
  end

  // Keep a picked load out of the ready set while its pass runs
  logic [PASS_CYCLES-1:0][LQ_ENTRIES-1:0] picked_history;

  always_ff @(posedge clk) begin
    if (rst) picked_history <= '0;
    else picked_history <= {picked_history[PASS_CYCLES-2:0], pick_onehot[0] | pick_onehot[1]};
  end

  always_comb begin
    if (started && !rst) begin
      for (int cycle = 0; cycle < PASS_CYCLES; cycle++)
      assume ((ready & picked_history[cycle]) == '0);
    end
  end

  // Find whether the tracked entry is the oldest ready load
  logic [LqIndexWidth-1:0] tracked_age;
  logic                    older_ready;
  logic                    oldest_ready;
  logic                    picked;

  always_comb begin
    tracked_age = tracked - head;
    older_ready = 1'b0;
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      if (ready[entry] && LqIndexWidth'(LqIndexWidth'(entry) - head) < tracked_age)
        older_ready = 1'b1;
    end
    oldest_ready = ready[tracked] && !older_ready;
    picked = pick_onehot[0][tracked] || pick_onehot[1][tracked];
  end

  // Count the cycles it has waited as the oldest ready load
  logic [3:0] wait_count;

  always_ff @(posedge clk) begin
    if (rst || !oldest_ready || picked) wait_count <= '0;
    else if (wait_count != 4'hf) wait_count <= wait_count + 1'b1;
  end

  always_comb begin
    if (!rst) a_oldest_ready_picked : assert (wait_count < 4'(PICK_BOUND));
  end

endmodule

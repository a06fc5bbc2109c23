// Load queue read-read exposure

module flg_lq_expose
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,
    input logic flush_valid,
    input logic flush_discards,
    input logic [LqIndexWidth:0] flush_lq_tail,

    // Completed loads and their marks
    input logic [        LQ_ENTRIES-1:0]                   completed,
    input logic [        LQ_ENTRIES-1:0]                   marked,
    input logic [        LQ_ENTRIES-1:0]                   wrap,
    input logic [        LQ_ENTRIES-1:0][ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic [        LQ_ENTRIES-1:0]                   kill,
    input logic [        LQ_ENTRIES-1:0]                   retire,
    input logic [COMMIT_COUNT_WIDTH-1:0]                   commit_lq_count,
    input logic [      LqIndexWidth-1:0]                   head,

    // Loads completing in the WB stage of each pipe, and the entries that each part overlaps
    input logic [LOAD_PIPES-1:0]                                   wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0]                 wb_lq_index,
    input logic [LOAD_PIPES-1:0]                                   wb_wrap,
    input logic [LOAD_PIPES-1:0]                                   wb_split,
    input logic [LOAD_PIPES-1:0][             1:0][LQ_ENTRIES-1:0] part_overlap,

    // Oldest marked load that a load completing last cycle exposed
    output logic                    expose_valid,
    output logic [ROB_ID_WIDTH-1:0] expose_rob_id,

    // Oldest marked load, for fences and acquire atomics, which run only when oldest
    output logic                    oldest_valid,
    output logic [ROB_ID_WIDTH-1:0] oldest_rob_id
);

  localparam int LqPosWidth = LqIndexWidth + 1;

  // Find marked younger loads that overlap a completing load
  logic [LQ_ENTRIES-1:0] exposed;
  logic [LQ_ENTRIES-1:0] exposed_q;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      exposed[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (wb_valid[p] && completed[i] && marked[i] && position_older(
                QUEUE_POS_MAX_WIDTH'({wb_wrap[p], wb_lq_index[p]}),
                QUEUE_POS_MAX_WIDTH'({wrap[i], LqIndexWidth'(i)}),
                LqIndexWidth
            ) && (part_overlap[p][0][i] || (wb_split[p] && part_overlap[p][1][i]))) begin
          exposed[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) exposed_q <= '0;
    else exposed_q <= exposed & ~kill & ~retire;
  end

  // Mark the positions that each commit count retires
  // The picks below read these from registered state, so the commit count only selects
  // among their results.
  localparam int CommitChoices = 2 ** COMMIT_COUNT_WIDTH;

  logic [CommitChoices-1:0][LQ_ENTRIES-1:0] near_head;

  always_comb begin
    logic [LqIndexWidth-1:0] position;
    logic [  LQ_ENTRIES-1:0] retired;
    position = head;
    retired  = '0;
    for (int k = 0; k < CommitChoices; k++) begin
      near_head[k] = retired;
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (position == LqIndexWidth'(i)) retired[i] = 1'b1;
      end
      position = position == LqIndexWidth'(LQ_ENTRIES - 1) ? '0 : position + 1'b1;
    end
  end

  // Pick the oldest exposed load in the writeback cycle of the load that exposed it
  logic [   LQ_ENTRIES-1:0] expose_onehot;
  logic [ LqIndexWidth-1:0] expose_index;
  logic                     expose_any;
  logic                     expose_wrap;
  logic                     expose_flushed;
  logic                     expose_retired;
  logic [CommitChoices-1:0] expose_near_head;

  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_expose_pick (
      .request(exposed_q),
      .head   (head),
      .valid  (expose_any),
      .onehot (expose_onehot),
      .index  (expose_index)
  );

  always_comb begin
    expose_rob_id = '0;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      expose_rob_id = expose_rob_id | ({ROB_ID_WIDTH{expose_onehot[i]}} & entry_rob_id[i]);
    end
    expose_wrap = |(expose_onehot & wrap);
    for (int k = 0; k < CommitChoices; k++) begin
      expose_near_head[k] = |(expose_onehot & near_head[k]);
    end
  end

  assign expose_retired = expose_near_head[commit_lq_count];

  // Apply this cycle's flush and commit to the picked load only, to keep the flush and commit
  // inputs out of the pick. A flush discards every load from its tail on, so when the oldest
  // exposed load is discarded every younger one is too. No exposed load can commit in this
  // cycle, because the load that exposed it has not written back yet (the checker asserts it).
  assign expose_flushed = position_flushed(
      flush_discards,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'({
        expose_wrap, expose_index
      }),
      LqIndexWidth
  );
  assign expose_valid = !rst && expose_any && !expose_flushed && !expose_retired;

  // Keep the oldest marked load in a register. Leave out loads committed now, because a fence
  // or atomic behind them can complete in the next cycle.
  logic [CommitChoices-1:0][LQ_ENTRIES-1:0] choice_onehot;
  logic [CommitChoices-1:0][LqIndexWidth-1:0] choice_index;
  logic [CommitChoices-1:0] choice_any;
  logic [CommitChoices-1:0] choice_wrap;
  logic [CommitChoices-1:0][ROB_ID_WIDTH-1:0] choice_rob_id;

  for (genvar k = 0; k < CommitChoices; k++) begin : g_choice
    flg_lq_pick #(
        .ENTRIES(LQ_ENTRIES)
    ) u_oldest_pick (
        .request(completed & marked & ~near_head[k]),
        .head   (head),
        .valid  (choice_any[k]),
        .onehot (choice_onehot[k]),
        .index  (choice_index[k])
    );

    always_comb begin
      choice_rob_id[k] = '0;
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        choice_rob_id[k] = choice_rob_id[k] |
            ({ROB_ID_WIDTH{choice_onehot[k][i]}} & entry_rob_id[i]);
      end
      choice_wrap[k] = |(choice_onehot[k] & wrap);
    end
  end

  logic                  oldest_valid_q;
  logic [LqPosWidth-1:0] oldest_pos_q;
  logic                  choice_flushed;

  // Drop the pick only when this cycle's flush discards it. A flush that keeps the load can
  // come a cycle before the fence or atomic behind it completes, and that completion must
  // still name the load. No younger marked load survives a flush of the oldest one.
  assign choice_flushed = position_flushed(
      flush_discards,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'({
        choice_wrap[commit_lq_count], choice_index[commit_lq_count]
      }),
      LqIndexWidth
  );

  always_ff @(posedge clk) begin
    if (rst) oldest_valid_q <= 1'b0;
    else oldest_valid_q <= choice_any[commit_lq_count] && !choice_flushed;
    oldest_rob_id <= choice_rob_id[commit_lq_count];
    oldest_pos_q  <= {choice_wrap[commit_lq_count], choice_index[commit_lq_count]};
  end

  // Name no load that a flush in this cycle discards
  assign oldest_valid = oldest_valid_q && !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(oldest_pos_q),
      LqIndexWidth
  );

endmodule

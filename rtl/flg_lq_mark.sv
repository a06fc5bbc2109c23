// Load queue invalidation marks and read-read exposure

module flg_lq_mark
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,
    input logic flush_valid,
    input logic [LqIndexWidth:0] flush_lq_tail,

    // Line invalidated or evicted
    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,

    // Registered loss, and whether the filter lets it search the entries
    output logic                       loss_valid,
    output logic                       loss_snoop,
    output logic [LINE_ADDR_WIDTH-1:0] loss_line,
    input  logic                       loss_search,
    input  logic [     LQ_ENTRIES-1:0] entry_line_match,
    input  logic [     LQ_ENTRIES-1:0] entry_line_match2,

    // Completed loads and their marks
    input logic [  LQ_ENTRIES-1:0]                      completed,
    input logic [  LQ_ENTRIES-1:0]                      marked,
    input logic [  LQ_ENTRIES-1:0]                      wrap,
    input logic [  LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    input logic [  LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [  LQ_ENTRIES-1:0][   ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic [  LQ_ENTRIES-1:0]                      entry_split,
    input logic [  LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    input logic [  LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_mask2,
    input logic [  LQ_ENTRIES-1:0]                      kill,
    input logic [  LQ_ENTRIES-1:0]                      retire,
    input logic [LqIndexWidth-1:0]                      head,

    // Loads completing in the WB stage of each pipe
    input logic [LOAD_PIPES-1:0]                      wb_valid,
    input logic [LOAD_PIPES-1:0][   LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0]                      wb_wrap,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word,
    input logic [LOAD_PIPES-1:0][ BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic [LOAD_PIPES-1:0]                      wb_split,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word2,
    input logic [LOAD_PIPES-1:0][ BYTES_PER_WORD-1:0] wb_byte_mask2,

    // First part of a split load in the WB stage or held for its second part
    input logic [LOAD_PIPES-1:0]                      first_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] first_word,
    input logic [LOAD_PIPES-1:0]                      held_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] held_word,

    // Marks to set
    output logic [LQ_ENTRIES-1:0] mark_set,
    output logic [LOAD_PIPES-1:0] wb_mark,

    // Oldest marked load that a load completing last cycle exposed
    output logic                    expose_valid,
    output logic [ROB_ID_WIDTH-1:0] expose_rob_id,

    // Oldest marked load, for fences and acquire atomics, which run only when oldest
    output logic                    oldest_valid,
    output logic [ROB_ID_WIDTH-1:0] oldest_rob_id,

    output logic evt_mark
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int LineShift = WORD_ADDR_WIDTH - LINE_ADDR_WIDTH;

  // Register the loss, then compare it with completed loads and the WB stages
  logic                       loss_q;
  logic [LINE_ADDR_WIDTH-1:0] loss_line_q;
  logic                       loss_snoop_q;

  always_ff @(posedge clk) begin
    if (rst) loss_q <= 1'b0;
    else loss_q <= lost_valid;
  end

  always_ff @(posedge clk) begin
    if (lost_valid) begin
      loss_line_q  <= lost_line;
      loss_snoop_q <= lost_snoop;
    end
  end

  assign loss_valid = loss_q;
  assign loss_snoop = loss_snoop_q;
  assign loss_line  = loss_line_q;

  // Remember a loss of a split load's first line while the first part waits for the second,
  // because neither the WB marks nor the entry marks see the load in those cycles
  logic [LOAD_PIPES-1:0] held_lost;
  logic [LOAD_PIPES-1:0] held_lost_q;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      held_lost[p] = loss_q && ((first_valid[p] &&
          first_word[p][WORD_ADDR_WIDTH-1:LineShift] == loss_line_q) || (held_valid[p] &&
          held_word[p][WORD_ADDR_WIDTH-1:LineShift] == loss_line_q));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) held_lost_q <= '0;
    else held_lost_q <= (held_lost | (held_lost_q & held_valid)) & ~wb_valid;
  end

  // Mark a split load when either of its lines is lost
  // The entries' lines are compared with the loss outside (flg_lq_line_match).
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      mark_set[i] = loss_q && loss_search && completed[i] && !marked[i] &&
          (entry_line_match[i] || (entry_split[i] && entry_line_match2[i]));
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      logic line_match;
      line_match = wb_word[p][WORD_ADDR_WIDTH-1:LineShift] == loss_line_q ||
          (wb_split[p] && wb_word2[p][WORD_ADDR_WIDTH-1:LineShift] == loss_line_q);
      wb_mark[p] = wb_valid[p] && ((loss_q && line_match) || (wb_split[p] && held_lost_q[p]));
    end
  end

  // Find marked younger loads that overlap a completing load, comparing every part of the
  // one with every part of the other
  logic [LQ_ENTRIES-1:0] exposed;
  logic [LQ_ENTRIES-1:0] exposed_q;

  function automatic logic parts_overlap(
      input logic [WORD_ADDR_WIDTH-1:0] word_a, input logic [BYTES_PER_WORD-1:0] mask_a,
      input logic [WORD_ADDR_WIDTH-1:0] word_b, input logic [BYTES_PER_WORD-1:0] mask_b);
    return word_a == word_b && |(mask_a & mask_b);
  endfunction

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      exposed[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        logic first_first;
        logic first_second;
        logic second_first;
        logic second_second;
        first_first = parts_overlap(entry_word[i], entry_byte_mask[i], wb_word[p], wb_byte_mask[p]);
        first_second = wb_split[p] &&
            parts_overlap(entry_word[i], entry_byte_mask[i], wb_word2[p], wb_byte_mask2[p]);
        second_first = entry_split[i] &&
            parts_overlap(entry_word2[i], entry_mask2[i], wb_word[p], wb_byte_mask[p]);
        second_second = entry_split[i] && wb_split[p] &&
            parts_overlap(entry_word2[i], entry_mask2[i], wb_word2[p], wb_byte_mask2[p]);
        if (wb_valid[p] && completed[i] && marked[i] && position_older(
                QUEUE_POS_MAX_WIDTH'({wb_wrap[p], wb_lq_index[p]}),
                QUEUE_POS_MAX_WIDTH'({wrap[i], LqIndexWidth'(i)}),
                LqIndexWidth
            ) && (first_first || first_second || second_first || second_second)) begin
          exposed[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) exposed_q <= '0;
    else exposed_q <= exposed & ~kill;
  end

  // Pick the oldest exposed load in the writeback cycle of the load that exposed it
  logic [  LQ_ENTRIES-1:0] expose_onehot;
  logic [LqIndexWidth-1:0] expose_index;
  logic                    expose_any;

  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_expose_pick (
      .request(exposed_q & ~kill & ~retire),
      .head   (head),
      .valid  (expose_any),
      .onehot (expose_onehot),
      .index  (expose_index)
  );

  assign expose_valid  = !rst && expose_any;
  assign expose_rob_id = entry_rob_id[expose_index];

  // Keep the oldest marked load in a register. Leave out loads committed now, because a fence
  // or atomic behind them can complete in the next cycle.
  logic [  LQ_ENTRIES-1:0] oldest_onehot;
  logic [LqIndexWidth-1:0] oldest_index;
  logic                    oldest_any;

  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_oldest_pick (
      .request(completed & marked & ~kill & ~retire),
      .head   (head),
      .valid  (oldest_any),
      .onehot (oldest_onehot),
      .index  (oldest_index)
  );

  logic                  oldest_valid_q;
  logic [LqPosWidth-1:0] oldest_pos_q;

  always_ff @(posedge clk) begin
    if (rst || flush_valid) oldest_valid_q <= 1'b0;
    else oldest_valid_q <= oldest_any;
    oldest_rob_id <= entry_rob_id[oldest_index];
    oldest_pos_q  <= {wrap[oldest_index], oldest_index};
  end

  // Name no load that a flush in this cycle discards
  assign oldest_valid = oldest_valid_q && !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(oldest_pos_q),
      LqIndexWidth
  );

  always_ff @(posedge clk) begin
    if (rst) evt_mark <= 1'b0;
    else evt_mark <= |mark_set || |wb_mark;
  end

  logic unused_onehots;
  assign unused_onehots = ^{expose_onehot, oldest_onehot};

endmodule

// Load queue invalidation marks

module flg_lq_loss
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72
) (
    input logic clk,
    input logic rst,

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
    input logic [LQ_ENTRIES-1:0] completed,
    input logic [LQ_ENTRIES-1:0] marked,
    input logic [LQ_ENTRIES-1:0] entry_split,

    // Loads completing in the WB stage of each pipe
    input logic [LOAD_PIPES-1:0]                      wb_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word,
    input logic [LOAD_PIPES-1:0]                      wb_split,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word2,

    // First part of a split load in the WB stage or held for its second part
    input logic [LOAD_PIPES-1:0]                      first_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] first_word,
    input logic [LOAD_PIPES-1:0]                      held_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] held_word,

    // Marks to set
    output logic [LQ_ENTRIES-1:0] mark_set,
    output logic [LOAD_PIPES-1:0] wb_mark,

    output logic evt_mark
);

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

  always_ff @(posedge clk) begin
    if (rst) evt_mark <= 1'b0;
    else evt_mark <= |mark_set || |wb_mark;
  end

endmodule

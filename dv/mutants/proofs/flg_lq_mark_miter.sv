// LQ mark mutant miter

module flg_lq_mark_miter
  import flg_pkg::*;
#(
    localparam int LqEntries    = 72,
    localparam int LqIndexWidth = $clog2(LqEntries)
) (
    input logic clk,
    input logic rst,
    input logic flush_valid,
    input logic flush_discards,
    input logic [LqIndexWidth:0] flush_lq_tail,

    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,
    input logic                       loss_search,
    input logic [      LqEntries-1:0] entry_line_match,
    input logic [      LqEntries-1:0] entry_line_match2,

    input logic [         LqEntries-1:0]                      completed,
    input logic [         LqEntries-1:0]                      marked,
    input logic [         LqEntries-1:0]                      wrap,
    input logic [         LqEntries-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    input logic [         LqEntries-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [         LqEntries-1:0][   ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic [         LqEntries-1:0]                      entry_split,
    input logic [         LqEntries-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    input logic [         LqEntries-1:0][ BYTES_PER_WORD-1:0] entry_mask2,
    input logic [         LqEntries-1:0]                      kill,
    input logic [         LqEntries-1:0]                      retire,
    input logic [COMMIT_COUNT_WIDTH-1:0]                      commit_lq_count,
    input logic [      LqIndexWidth-1:0]                      head,

    input logic [LOAD_PIPES-1:0]                      wb_valid,
    input logic [LOAD_PIPES-1:0][   LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0]                      wb_wrap,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word,
    input logic [LOAD_PIPES-1:0][ BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic [LOAD_PIPES-1:0]                      wb_split,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word2,
    input logic [LOAD_PIPES-1:0][ BYTES_PER_WORD-1:0] wb_byte_mask2,

    input logic [LOAD_PIPES-1:0]                      first_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] first_word,
    input logic [LOAD_PIPES-1:0]                      held_valid,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] held_word
);

  typedef struct packed {
    logic                       loss_valid;
    logic                       loss_snoop;
    logic [LINE_ADDR_WIDTH-1:0] loss_line;
    logic [LqEntries-1:0]       mark_set;
    logic [LOAD_PIPES-1:0]      wb_mark;
    logic                       expose_valid;
    logic [ROB_ID_WIDTH-1:0]    expose_rob_id;
    logic                       oldest_valid;
    logic [ROB_ID_WIDTH-1:0]    oldest_rob_id;
    logic                       evt_mark;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  flg_lq_mark #(
      .LQ_ENTRIES(LqEntries)
  ) gold (
      .clk              (clk),
      .rst              (rst),
      .flush_valid      (flush_valid),
      .flush_discards   (flush_discards),
      .flush_lq_tail    (flush_lq_tail),
      .lost_valid       (lost_valid),
      .lost_snoop       (lost_snoop),
      .lost_line        (lost_line),
      .loss_search      (loss_search),
      .entry_line_match (entry_line_match),
      .entry_line_match2(entry_line_match2),
      .completed        (completed),
      .marked           (marked),
      .wrap             (wrap),
      .entry_word       (entry_word),
      .entry_byte_mask  (entry_byte_mask),
      .entry_rob_id     (entry_rob_id),
      .entry_split      (entry_split),
      .entry_word2      (entry_word2),
      .entry_mask2      (entry_mask2),
      .kill             (kill),
      .retire           (retire),
      .commit_lq_count  (commit_lq_count),
      .head             (head),
      .wb_valid         (wb_valid),
      .wb_lq_index      (wb_lq_index),
      .wb_wrap          (wb_wrap),
      .wb_word          (wb_word),
      .wb_byte_mask     (wb_byte_mask),
      .wb_split         (wb_split),
      .wb_word2         (wb_word2),
      .wb_byte_mask2    (wb_byte_mask2),
      .first_valid      (first_valid),
      .first_word       (first_word),
      .held_valid       (held_valid),
      .held_word        (held_word),
      .loss_valid       (gold_out.loss_valid),
      .loss_snoop       (gold_out.loss_snoop),
      .loss_line        (gold_out.loss_line),
      .mark_set         (gold_out.mark_set),
      .wb_mark          (gold_out.wb_mark),
      .expose_valid     (gold_out.expose_valid),
      .expose_rob_id    (gold_out.expose_rob_id),
      .oldest_valid     (gold_out.oldest_valid),
      .oldest_rob_id    (gold_out.oldest_rob_id),
      .evt_mark         (gold_out.evt_mark)
  );

  flg_lq_mark_gate #(
      .LQ_ENTRIES(LqEntries)
  ) gate (
      .clk              (clk),
      .rst              (rst),
      .flush_valid      (flush_valid),
      .flush_discards   (flush_discards),
      .flush_lq_tail    (flush_lq_tail),
      .lost_valid       (lost_valid),
      .lost_snoop       (lost_snoop),
      .lost_line        (lost_line),
      .loss_search      (loss_search),
      .entry_line_match (entry_line_match),
      .entry_line_match2(entry_line_match2),
      .completed        (completed),
      .marked           (marked),
      .wrap             (wrap),
      .entry_word       (entry_word),
      .entry_byte_mask  (entry_byte_mask),
      .entry_rob_id     (entry_rob_id),
      .entry_split      (entry_split),
      .entry_word2      (entry_word2),
      .entry_mask2      (entry_mask2),
      .kill             (kill),
      .retire           (retire),
      .commit_lq_count  (commit_lq_count),
      .head             (head),
      .wb_valid         (wb_valid),
      .wb_lq_index      (wb_lq_index),
      .wb_wrap          (wb_wrap),
      .wb_word          (wb_word),
      .wb_byte_mask     (wb_byte_mask),
      .wb_split         (wb_split),
      .wb_word2         (wb_word2),
      .wb_byte_mask2    (wb_byte_mask2),
      .first_valid      (first_valid),
      .first_word       (first_word),
      .held_valid       (held_valid),
      .held_word        (held_word),
      .loss_valid       (gate_out.loss_valid),
      .loss_snoop       (gate_out.loss_snoop),
      .loss_line        (gate_out.loss_line),
      .mark_set         (gate_out.mark_set),
      .wb_mark          (gate_out.wb_mark),
      .expose_valid     (gate_out.expose_valid),
      .expose_rob_id    (gate_out.expose_rob_id),
      .oldest_valid     (gate_out.oldest_valid),
      .oldest_rob_id    (gate_out.oldest_rob_id),
      .evt_mark         (gate_out.evt_mark)
  );

  // Start both copies from one power-up state, then reset them
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst);
      assume (gold.loss_q == gate.loss_q);
      assume (gold.loss_line_q == gate.loss_line_q);
      assume (gold.loss_snoop_q == gate.loss_snoop_q);
      assume (gold.held_lost_q == gate.held_lost_q);
      assume (gold.exposed_q == gate.exposed_q);
      assume (gold.oldest_valid_q == gate.oldest_valid_q);
      assume (gold.oldest_rob_id == gate.oldest_rob_id);
      assume (gold.oldest_pos_q == gate.oldest_pos_q);
      assume (gold.evt_mark == gate.evt_mark);
    end
  end

  // Compare every register and output
  always_comb begin
    assert (gold.loss_q == gate.loss_q);
    assert (gold.loss_line_q == gate.loss_line_q);
    assert (gold.loss_snoop_q == gate.loss_snoop_q);
    assert (gold.held_lost_q == gate.held_lost_q);
    assert (gold.exposed_q == gate.exposed_q);
    assert (gold.oldest_valid_q == gate.oldest_valid_q);
    assert (gold.oldest_rob_id == gate.oldest_rob_id);
    assert (gold.oldest_pos_q == gate.oldest_pos_q);
    assert (gold.evt_mark == gate.evt_mark);
    assert (gold_out == gate_out);
  end

  // Show a load exposed after reset, through the pick, and a mark set by a loss
  always_comb begin
    cover (!first_cycle && gold_out.expose_valid && gate_out.expose_valid);
    cover (!first_cycle && !rst && |gold_out.mark_set);
  end

endmodule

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
    input logic flush_discards,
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
    input logic [        LQ_ENTRIES-1:0]                      completed,
    input logic [        LQ_ENTRIES-1:0]                      marked,
    input logic [        LQ_ENTRIES-1:0]                      wrap,
    input logic [        LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    input logic [        LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [        LQ_ENTRIES-1:0][   ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic [        LQ_ENTRIES-1:0]                      entry_split,
    input logic [        LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    input logic [        LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_mask2,
    input logic [        LQ_ENTRIES-1:0]                      kill,
    input logic [        LQ_ENTRIES-1:0]                      retire,
    input logic [COMMIT_COUNT_WIDTH-1:0]                      commit_lq_count,
    input logic [      LqIndexWidth-1:0]                      head,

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

  logic [LOAD_PIPES-1:0][1:0][LQ_ENTRIES-1:0] part_overlap;

  // Mark loads whose line leaves the L1
  flg_lq_loss #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_loss (
      .clk              (clk),
      .rst              (rst),
      .lost_valid       (lost_valid),
      .lost_snoop       (lost_snoop),
      .lost_line        (lost_line),
      .loss_valid       (loss_valid),
      .loss_snoop       (loss_snoop),
      .loss_line        (loss_line),
      .loss_search      (loss_search),
      .entry_line_match (entry_line_match),
      .entry_line_match2(entry_line_match2),
      .completed        (completed),
      .marked           (marked),
      .entry_split      (entry_split),
      .wb_valid         (wb_valid),
      .wb_word          (wb_word),
      .wb_split         (wb_split),
      .wb_word2         (wb_word2),
      .first_valid      (first_valid),
      .first_word       (first_word),
      .held_valid       (held_valid),
      .held_word        (held_word),
      .mark_set         (mark_set),
      .wb_mark          (wb_mark),
      .evt_mark         (evt_mark)
  );

  // Compare every part of each completing load with every part of the entries
  // Each part of each WB stage has its own compare module, because ABC maps four small
  // modules in less time than one large one.
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_expose
    flg_lq_expose_match #(
        .LQ_ENTRIES(LQ_ENTRIES)
    ) u_first (
        .entry_word     (entry_word),
        .entry_byte_mask(entry_byte_mask),
        .entry_split    (entry_split),
        .entry_word2    (entry_word2),
        .entry_mask2    (entry_mask2),
        .word           (wb_word[p]),
        .byte_mask      (wb_byte_mask[p]),
        .overlap        (part_overlap[p][0])
    );

    flg_lq_expose_match #(
        .LQ_ENTRIES(LQ_ENTRIES)
    ) u_second (
        .entry_word     (entry_word),
        .entry_byte_mask(entry_byte_mask),
        .entry_split    (entry_split),
        .entry_word2    (entry_word2),
        .entry_mask2    (entry_mask2),
        .word           (wb_word2[p]),
        .byte_mask      (wb_byte_mask2[p]),
        .overlap        (part_overlap[p][1])
    );
  end

  // Pick the exposed and the oldest marked loads
  flg_lq_expose #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_expose (
      .clk            (clk),
      .rst            (rst),
      .flush_valid    (flush_valid),
      .flush_discards (flush_discards),
      .flush_lq_tail  (flush_lq_tail),
      .completed      (completed),
      .marked         (marked),
      .wrap           (wrap),
      .entry_rob_id   (entry_rob_id),
      .kill           (kill),
      .retire         (retire),
      .commit_lq_count(commit_lq_count),
      .head           (head),
      .wb_valid       (wb_valid),
      .wb_lq_index    (wb_lq_index),
      .wb_wrap        (wb_wrap),
      .wb_split       (wb_split),
      .part_overlap   (part_overlap),
      .expose_valid   (expose_valid),
      .expose_rob_id  (expose_rob_id),
      .oldest_valid   (oldest_valid),
      .oldest_rob_id  (oldest_rob_id)
  );

endmodule

// Load queue ordering

module flg_lq_ordering
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_static_t = logic,
    parameter type entry_control_t = logic,
    parameter type entry_result_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_static_t [LQ_ENTRIES-1:0] static_q,
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    input entry_result_t [LQ_ENTRIES-1:0] result_q,
    // Only the index of the head position is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LqIndexWidth:0] head_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LQ_ENTRIES-1:0] kill,
    input logic [LQ_ENTRIES-1:0] commit_hit,
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic flush_valid,
    input logic flush_discards,
    input logic [LqIndexWidth:0] flush_lq_tail,

    // Pipe passes and search stages
    input logic [LOAD_PIPES-1:0] wb_valid,
    input entry_result_t [LOAD_PIPES-1:0] pass_result,
    // Only the WB and held stages are read here, for the marks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0] stage_valid,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][LqIndexWidth-1:0] stage_lq_index,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][WORD_ADDR_WIDTH-1:0] stage_word,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][BYTES_PER_WORD-1:0] stage_byte_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // Marks and violations
    output logic [LQ_ENTRIES-1:0] mark_set,
    output logic [LOAD_PIPES-1:0] wb_mark,
    output logic [LQ_ENTRIES-1:0] violation_flagged,

    // Unit interfaces
    input logic wake_lost_valid,
    input logic wake_lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] wake_lost_line,
    input logic order_search_valid,
    input logic [WORD_ADDR_WIDTH-1:0] order_search_word,
    input logic [BYTES_PER_WORD-1:0] order_search_byte_mask,
    input logic [SqPosWidth-1:0] order_search_sq_pos,
    output logic order_violation_valid,
    output logic [LqIndexWidth-1:0] order_violation_lq_index,
    output logic [ROB_ID_WIDTH-1:0] order_violation_rob_id,
    output logic order_expose_valid,
    output logic [ROB_ID_WIDTH-1:0] order_expose_rob_id,
    output logic order_marked_valid,
    output logic [ROB_ID_WIDTH-1:0] order_marked_rob_id,
    output logic evt_lq_full_search,
    output logic evt_lq_mark
);

  logic [LQ_ENTRIES-1:0] search_completed;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask;
  logic [LQ_ENTRIES-1:0] entry_split2;
  logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask2;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] entry_sq_tail;
  logic [LQ_ENTRIES-1:0] entry_fwd_any;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] entry_fwd_oldest;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_fwd_mask;
  logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_fwd_mask2;
  logic [LQ_ENTRIES-1:0][ROB_ID_WIDTH-1:0] entry_rob_id;
  logic [LQ_ENTRIES-1:0] entry_wrap;

  // Split the word address of each part at the line for the comparators
  localparam int SearchOffsetWidth = WORD_ADDR_WIDTH - LINE_ADDR_WIDTH;

  logic [LQ_ENTRIES-1:0][SearchOffsetWidth-1:0] entry_offset;
  logic [LQ_ENTRIES-1:0][SearchOffsetWidth-1:0] entry_offset2;
  logic [LQ_ENTRIES-1:0] store_line_match;
  logic [LQ_ENTRIES-1:0] store_line_match2;
  logic [LQ_ENTRIES-1:0] loss_line_match;
  logic [LQ_ENTRIES-1:0] loss_line_match2;

  // Filter the searches by the lines of completed loads
  // Each entry has a slot for its line and one for its second part's line, valid only for a
  // split load.
  localparam int FilterLoss = 0;
  localparam int FilterStore = 1;
  localparam int FilterQueries = 2;

  logic [LQ_ENTRIES-1:0][KIND_WIDTH-1:0] entry_kind;
  logic [LQ_ENTRIES-1:0] filter_entry;
  logic [LQ_ENTRIES-1:0] filter_split;
  logic [1:0][LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] filter_slot_line;
  logic [FilterQueries-1:0] filter_query;
  logic [FilterQueries-1:0][LINE_ADDR_WIDTH-1:0] filter_query_line;
  logic [FilterQueries-1:0] filter_search;
  logic [FilterQueries-1:0][LINE_ADDR_WIDTH-1:0] filter_operand;
  logic loss_valid;
  logic loss_snoop;
  logic [LINE_ADDR_WIDTH-1:0] loss_line;
  logic [LQ_ENTRIES-1:0] mark_completed;
  logic [LQ_ENTRIES-1:0] mark_current;
  logic [LOAD_PIPES-1:0] mark_wb_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] mark_wb_index;
  logic [LOAD_PIPES-1:0] mark_wb_wrap;
  logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] mark_wb_word;
  logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] mark_wb_byte_mask;
  logic [LOAD_PIPES-1:0] mark_first_valid;
  logic [LOAD_PIPES-1:0] mark_held_valid;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_kind[i] = static_q[i].kind;
      filter_slot_line[0][i] = result_q[i].word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
      filter_slot_line[1][i] = result_q[i].word2[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
    end
    filter_query[FilterLoss] = loss_valid;
    filter_query_line[FilterLoss] = loss_line;
    filter_query[FilterStore] = order_search_valid;
    filter_query_line[FilterStore] = order_search_word[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-LINE_ADDR_WIDTH];
  end

  // Decide which entries each search covers
  flg_lq_order_status #(
      .LQ_ENTRIES     (LQ_ENTRIES),
      .entry_control_t(entry_control_t)
  ) u_status (
      .clk               (clk),
      .rst               (rst),
      .control_q         (control_q),
      .entry_kind        (entry_kind),
      .entry_split       (entry_split2),
      .filter_entry      (filter_entry),
      .filter_split      (filter_split),
      .search_completed  (search_completed),
      .mark_completed    (mark_completed),
      .wb_valid          (wb_valid),
      .stage_valid       (stage_valid),
      .stage_lq_index    (stage_lq_index),
      .mark_wb_valid     (mark_wb_valid),
      .mark_wb_index     (mark_wb_index),
      .mark_wb_wrap      (mark_wb_wrap),
      .mark_first_valid  (mark_first_valid),
      .mark_held_valid   (mark_held_valid),
      .store_search      (filter_search[FilterStore]),
      .loss_snoop        (loss_snoop),
      .loss_search       (filter_search[FilterLoss]),
      .evt_lq_full_search(evt_lq_full_search)
  );

  flg_line_tag_filter #(
      .ENTRIES(2 * LQ_ENTRIES),
      .QUERIES(FilterQueries),
      .LINE_TAG_WIDTH(12),
      .HASH_BITS(24)
  ) u_filter (
      .clk          (clk),
      .entry_valid  ({filter_split, filter_entry}),
      .entry_line   (filter_slot_line),
      .query_valid  (filter_query),
      .query_line   (filter_query_line),
      .query_search (filter_search),
      .query_operand(filter_operand)
  );

  // Compare the lines of both parts of every entry with each lookup
  // Each lookup has its own comparator module, because ABC maps two small modules in less
  // time than one large one. The comparators see the filter's held operand, which changes only
  // when the filter passes that lookup, so a skipped lookup does not toggle them.
  logic [FilterQueries-1:0][1:0][LQ_ENTRIES-1:0] line_match;

  for (genvar q = 0; q < FilterQueries; q++) begin : g_line_match
    flg_lq_line_match #(
        .SLOTS  (2 * LQ_ENTRIES),
        .QUERIES(1)
    ) u_line_match (
        .slot_line (filter_slot_line),
        .query_line(filter_operand[q]),
        .match     (line_match[q])
    );
  end

  // Search younger loads for a resolving store
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_word[i] = result_q[i].word;
      entry_offset[i] = result_q[i].word[SearchOffsetWidth-1:0];
      entry_byte_mask[i] = result_q[i].byte_mask;
      entry_split2[i] = result_q[i].split;
      entry_word2[i] = result_q[i].word2;
      entry_offset2[i] = result_q[i].word2[SearchOffsetWidth-1:0];
      entry_byte_mask2[i] = result_q[i].byte_mask2;
      entry_sq_tail[i] = static_q[i].sq_tail;
      entry_fwd_any[i] = result_q[i].fwd_any;
      entry_fwd_oldest[i] = result_q[i].fwd_oldest;
      entry_fwd_mask[i] = result_q[i].fwd_mask;
      entry_fwd_mask2[i] = result_q[i].fwd_mask2;
      entry_rob_id[i] = static_q[i].rob_id;
    end
  end

  // Split out each lookup's matches
  // They stay out of the block of entry fields above, which feed the filter, because Verilator
  // would otherwise see a loop through the filter's operand mux.
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      store_line_match[i]  = line_match[FilterStore][0][i];
      store_line_match2[i] = line_match[FilterStore][1][i];
      loss_line_match[i]   = line_match[FilterLoss][0][i];
      loss_line_match2[i]  = line_match[FilterLoss][1][i];
    end
  end

  // Hold the store's word offset, byte mask and SQ position while the filter skips the store
  // The per-entry word, overlap and age compares of the search then stay still with the line
  // comparators.
  logic [SearchOffsetWidth-1:0] store_offset;
  logic [SearchOffsetWidth-1:0] store_offset_q;
  logic [BYTES_PER_WORD-1:0] store_byte_mask;
  logic [BYTES_PER_WORD-1:0] store_byte_mask_q;
  logic [SqPosWidth-1:0] store_sq_pos;
  logic [SqPosWidth-1:0] store_sq_pos_q;

  always_ff @(posedge clk) begin
    if (filter_search[FilterStore]) begin
      store_offset_q <= order_search_word[SearchOffsetWidth-1:0];
      store_byte_mask_q <= order_search_byte_mask;
      store_sq_pos_q <= order_search_sq_pos;
    end
  end

  always_comb begin
    if (filter_search[FilterStore]) begin
      store_offset = order_search_word[SearchOffsetWidth-1:0];
      store_byte_mask = order_search_byte_mask;
      store_sq_pos = order_search_sq_pos;
    end else begin
      store_offset = store_offset_q;
      store_byte_mask = store_byte_mask_q;
      store_sq_pos = store_sq_pos_q;
    end
  end

  flg_lq_search #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_search (
      .clk               (clk),
      .rst               (rst),
      .search_valid      (order_search_valid),
      .search_offset     (store_offset),
      .search_byte_mask  (store_byte_mask),
      .search_sq_pos     (store_sq_pos),
      .completed         (search_completed),
      .entry_line_match  (store_line_match),
      .entry_offset      (entry_offset),
      .entry_byte_mask   (entry_byte_mask),
      .entry_split       (entry_split2),
      .entry_line_match2 (store_line_match2),
      .entry_offset2     (entry_offset2),
      .entry_byte_mask2  (entry_byte_mask2),
      .entry_sq_tail     (entry_sq_tail),
      .entry_fwd_any     (entry_fwd_any),
      .entry_fwd_oldest  (entry_fwd_oldest),
      .entry_fwd_mask    (entry_fwd_mask),
      .entry_fwd_mask2   (entry_fwd_mask2),
      .entry_rob_id      (entry_rob_id),
      .kill              (kill),
      .wrap              (entry_wrap),
      .head              (head_q[LqIndexWidth-1:0]),
      .flush_discards    (flush_discards),
      .flush_lq_tail     (flush_lq_tail),
      .violation_valid   (order_violation_valid),
      .violation_lq_index(order_violation_lq_index),
      .violation_rob_id  (order_violation_rob_id),
      .flagged           (violation_flagged)
  );

  // Mark completed loads whose line leaves the L1, and find the ones that must re-execute

  // Take the WB stage of the store-address search export, ahead of the held split part
  localparam int MarkStage = 2;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      mark_current[i] = control_q[i].marked;
      entry_wrap[i]   = control_q[i].wrap;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      mark_wb_word[p] = pass_result[p].word;
      mark_wb_byte_mask[p] = pass_result[p].byte_mask;
    end
  end

  flg_lq_mark #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_mark (
      .clk              (clk),
      .rst              (rst),
      .flush_valid      (flush_valid),
      .flush_discards   (flush_discards),
      .flush_lq_tail    (flush_lq_tail),
      .lost_valid       (wake_lost_valid),
      .lost_snoop       (wake_lost_snoop),
      .lost_line        (wake_lost_line),
      .loss_valid       (loss_valid),
      .loss_snoop       (loss_snoop),
      .loss_line        (loss_line),
      .loss_search      (filter_search[FilterLoss]),
      .entry_line_match (loss_line_match),
      .entry_line_match2(loss_line_match2),
      .completed        (mark_completed),
      .marked           (mark_current),
      .wrap             (entry_wrap),
      .entry_word       (entry_word),
      .entry_byte_mask  (entry_byte_mask),
      .entry_rob_id     (entry_rob_id),
      .entry_split      (entry_split2),
      .entry_word2      (entry_word2),
      .entry_mask2      (entry_byte_mask2),
      .kill             (kill),
      .retire           (commit_hit),
      .commit_lq_count  (commit_lq_count),
      .head             (head_q[LqIndexWidth-1:0]),
      .wb_valid         (mark_wb_valid),
      .wb_lq_index      (mark_wb_index),
      .wb_wrap          (mark_wb_wrap),
      .wb_word          (mark_wb_word),
      .wb_byte_mask     (mark_wb_byte_mask),
      .wb_split         ({pass_result[1].split, pass_result[0].split}),
      .wb_word2         ({pass_result[1].word2, pass_result[0].word2}),
      .wb_byte_mask2    ({pass_result[1].byte_mask2, pass_result[0].byte_mask2}),
      .first_valid      (mark_first_valid),
      .first_word       ({stage_word[1][MarkStage], stage_word[0][MarkStage]}),
      .held_valid       (mark_held_valid),
      .held_word        ({stage_word[1][MarkStage+1], stage_word[0][MarkStage+1]}),
      .mark_set         (mark_set),
      .wb_mark          (wb_mark),
      .expose_valid     (order_expose_valid),
      .expose_rob_id    (order_expose_rob_id),
      .oldest_valid     (order_marked_valid),
      .oldest_rob_id    (order_marked_rob_id),
      .evt_mark         (evt_lq_mark)
  );

endmodule

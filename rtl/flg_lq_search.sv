// Store-address ordering search

module flg_lq_search
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqPosWidth   = $clog2(SQ_ENTRIES) + 1,
    localparam int OffsetWidth  = WORD_ADDR_WIDTH - LINE_ADDR_WIDTH
) (
    input logic clk,
    input logic rst,

    input logic                      search_valid,
    input logic [   OffsetWidth-1:0] search_offset,
    input logic [BYTES_PER_WORD-1:0] search_byte_mask,
    input logic [    SqPosWidth-1:0] search_sq_pos,

    input logic [LQ_ENTRIES-1:0]                     completed,
    input logic [LQ_ENTRIES-1:0]                     entry_line_match,
    input logic [LQ_ENTRIES-1:0][   OffsetWidth-1:0] entry_offset,
    input logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [LQ_ENTRIES-1:0]                     entry_split,
    input logic [LQ_ENTRIES-1:0]                     entry_line_match2,
    input logic [LQ_ENTRIES-1:0][   OffsetWidth-1:0] entry_offset2,
    input logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_byte_mask2,
    input logic [LQ_ENTRIES-1:0][    SqPosWidth-1:0] entry_sq_tail,
    input logic [LQ_ENTRIES-1:0]                     entry_fwd_any,
    input logic [LQ_ENTRIES-1:0][    SqPosWidth-1:0] entry_fwd_oldest,
    input logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_fwd_mask,
    input logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_fwd_mask2,
    input logic [LQ_ENTRIES-1:0][  ROB_ID_WIDTH-1:0] entry_rob_id,

    input logic [  LQ_ENTRIES-1:0] kill,
    input logic [  LQ_ENTRIES-1:0] wrap,
    input logic [LqIndexWidth-1:0] head,
    input logic                    flush_discards,
    input logic [  LqIndexWidth:0] flush_lq_tail,

    output logic                    violation_valid,
    output logic [LqIndexWidth-1:0] violation_lq_index,
    output logic [ROB_ID_WIDTH-1:0] violation_rob_id,
    output logic [  LQ_ENTRIES-1:0] flagged
);

  logic [LQ_ENTRIES-1:0] younger;
  logic [LQ_ENTRIES-1:0] completed_match;
  logic [LQ_ENTRIES-1:0] flag_next;
  logic [LQ_ENTRIES-1:0] oldest_onehot;
  logic                  oldest_any;
  logic                  oldest_wrap;

  // Compare completed loads, each word of a split load on its own
  // The lines are compared outside (flg_lq_line_match), so only the word within the line is
  // compared here. A load whose overlapping bytes all came from this store or younger ones read
  // the right data and is left alone. Loads still in a pipe replay there instead (see the load
  // pipe).
  always_comb begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      logic [BYTES_PER_WORD-1:0] overlap;
      logic [BYTES_PER_WORD-1:0] overlap2;
      logic                      after_store;
      overlap = entry_byte_mask[e] & search_byte_mask;
      overlap2 = entry_byte_mask2[e] & search_byte_mask;
      after_store = entry_fwd_any[e] && !position_older(
        QUEUE_POS_MAX_WIDTH'(entry_fwd_oldest[e]),
        QUEUE_POS_MAX_WIDTH'(search_sq_pos),
        SqPosWidth - 1
      );
      younger[e] = position_older(QUEUE_POS_MAX_WIDTH'(search_sq_pos),
                                  QUEUE_POS_MAX_WIDTH'(entry_sq_tail[e]), SqPosWidth - 1);
      completed_match[e] = completed[e] && entry_line_match[e] &&
          (entry_offset[e] == search_offset) && (|overlap) &&
          !(after_store && (overlap & ~entry_fwd_mask[e]) == '0);
      completed_match[e] = completed_match[e] || (completed[e] && entry_split[e] &&
          entry_line_match2[e] && (entry_offset2[e] == search_offset) && (|overlap2) &&
          !(after_store && (overlap2 & ~entry_fwd_mask2[e]) == '0));
    end
  end

  // Register the matches of this search
  // The oldest pick and ROB id read are left to the next cycle because they do
  // not fit behind the address compare in one cycle.
  assign flag_next = {LQ_ENTRIES{search_valid}} & younger & ~kill & completed_match;

  always_ff @(posedge clk) begin
    if (rst) begin
      flagged <= '0;
    end else begin
      flagged <= flag_next;
    end
  end

  // Pick the oldest violator
  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_oldest (
      .request(flagged),
      .head   (head),
      .valid  (oldest_any),
      .onehot (oldest_onehot),
      .index  (violation_lq_index)
  );

  // Read the ROB id through the one-hot
  always_comb begin
    violation_rob_id = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      violation_rob_id = violation_rob_id | ({ROB_ID_WIDTH{oldest_onehot[e]}} & entry_rob_id[e]);
    end
    oldest_wrap = |(oldest_onehot & wrap);
  end

  // Drop the violator if this cycle's flush discards it
  // The flush is applied after the pick, to keep the flush inputs out of it. A flush discards
  // every load from its tail on, so no younger violator survives when the oldest does not.
  assign violation_valid = oldest_any && !position_flushed(
      flush_discards,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'({oldest_wrap, violation_lq_index}),
      LqIndexWidth
  );

endmodule

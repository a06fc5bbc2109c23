// Load queue result write

module flg_lq_update_result
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES = 72,
    parameter  int SQ_ENTRIES = 48,
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1
) (
    // Pipe passes
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic [LOAD_PIPES-1:0] wb_fwd_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_fwd_oldest,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask,
    input logic [LOAD_PIPES-1:0] wb_split,
    input logic [LOAD_PIPES-1:0][WORD_ADDR_WIDTH-1:0] wb_word2,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask2,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask2,

    // Entry select
    input logic [LQ_ENTRIES-1:0] pipe1_hit,
    input logic [LQ_ENTRIES-1:0] result_from_atomic,
    input logic [WORD_ADDR_WIDTH-1:0] atomic_resolved_word,

    // Next record of every entry
    output logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] word_next,
    output logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] byte_mask_next,
    output logic [LQ_ENTRIES-1:0] fwd_any_next,
    output logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] fwd_oldest_next,
    output logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] fwd_mask_next,
    output logic [LQ_ENTRIES-1:0] split_next,
    output logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] word2_next,
    output logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] byte_mask2_next,
    output logic [LQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] fwd_mask2_next
);

  // Take the record of the pipe that names the entry, or the atomic's word
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      word_next[i] = pipe1_hit[i] ? wb_word[1] : wb_word[0];
      byte_mask_next[i] = pipe1_hit[i] ? wb_byte_mask[1] : wb_byte_mask[0];
      fwd_any_next[i] = pipe1_hit[i] ? wb_fwd_any[1] : wb_fwd_any[0];
      fwd_oldest_next[i] = pipe1_hit[i] ? wb_fwd_oldest[1] : wb_fwd_oldest[0];
      fwd_mask_next[i] = pipe1_hit[i] ? wb_fwd_mask[1] : wb_fwd_mask[0];
      split_next[i] = pipe1_hit[i] ? wb_split[1] : wb_split[0];
      word2_next[i] = pipe1_hit[i] ? wb_word2[1] : wb_word2[0];
      byte_mask2_next[i] = pipe1_hit[i] ? wb_byte_mask2[1] : wb_byte_mask2[0];
      fwd_mask2_next[i] = pipe1_hit[i] ? wb_fwd_mask2[1] : wb_fwd_mask2[0];
      if (result_from_atomic[i]) begin
        word_next[i] = atomic_resolved_word;
      end
    end
  end

endmodule

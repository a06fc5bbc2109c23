// Load queue exposure compare

module flg_lq_expose_match
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72
) (
    input logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    input logic [LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [LQ_ENTRIES-1:0]                      entry_split,
    input logic [LQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    input logic [LQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_mask2,

    // One part of a load in the WB stage
    input logic [WORD_ADDR_WIDTH-1:0] word,
    input logic [ BYTES_PER_WORD-1:0] byte_mask,

    output logic [LQ_ENTRIES-1:0] overlap
);

  // Compare both parts of every entry with the part
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      overlap[i] = (entry_word[i] == word && |(entry_byte_mask[i] & byte_mask)) ||
          (entry_split[i] && entry_word2[i] == word && |(entry_mask2[i] & byte_mask));
    end
  end

endmodule

// Load data merge and align

module flg_load_pipe_align
  import flg_pkg::*;
(
    input logic [        BYTES_PER_WORD-1:0] fwd_mask,
    input logic [            WORD_WIDTH-1:0] fwd_data,
    input logic [            WORD_WIDTH-1:0] l1_word,
    input logic [$clog2(BYTES_PER_WORD)-1:0] byte_offset,
    input logic [            SIZE_WIDTH-1:0] size,
    input logic                              is_unsigned,

    output logic [XLEN-1:0] value
);

  logic [WORD_WIDTH-1:0] merged_word;
  logic [WORD_WIDTH-1:0] shifted_word;

  // Merge forwarded bytes over the L1 word
  always_comb begin
    for (int i = 0; i < BYTES_PER_WORD; i++) begin
      merged_word[8*i+:8] = fwd_mask[i] ? fwd_data[8*i+:8] : l1_word[8*i+:8];
    end
  end

  // Shift the addressed bytes down
  assign shifted_word = merged_word >> {byte_offset, 3'b000};

  // Extend to the register width
  always_comb begin
    unique case (size)
      SIZE_BYTE: value = {{(XLEN - 8) {!is_unsigned && shifted_word[7]}}, shifted_word[7:0]};
      SIZE_HALF: value = {{(XLEN - 16) {!is_unsigned && shifted_word[15]}}, shifted_word[15:0]};
      SIZE_WORD: value = {{(XLEN - 32) {!is_unsigned && shifted_word[31]}}, shifted_word[31:0]};
      default:   value = shifted_word;
    endcase
  end

endmodule

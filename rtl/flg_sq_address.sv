// Store queue addresses

module flg_sq_address
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES)
) (
    input logic clk,

    // Resolving address
    input logic                       resolve_valid,
    input logic [   SqIndexWidth-1:0] resolve_index,
    input logic                       resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [                2:0] resolve_offset,
    input logic                       resolve_va_bit,

    // Read ports
    input  logic [   SqIndexWidth-1:0] head_index,
    output logic [WORD_ADDR_WIDTH-1:0] head_word,
    output logic [ BYTES_PER_WORD-1:0] head_byte_mask,
    output logic                       head_va_bit,
    output logic [WORD_ADDR_WIDTH-1:0] head_word2,
    output logic [ BYTES_PER_WORD-1:0] head_byte_mask2,
    output logic                       head_va_bit2,

    input  logic [   SqIndexWidth-1:0] sta_done_index,
    output logic [WORD_ADDR_WIDTH-1:0] done_word,

    input  logic [SqIndexWidth-1:0] std_index,
    output logic [             2:0] std_offset,

    // Forwarding view
    output logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    output logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    output logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    output logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask2
);

  logic [SQ_ENTRIES-1:0][2:0] entry_offset;
  logic [SQ_ENTRIES-1:0]      entry_va_bit;
  logic [SQ_ENTRIES-1:0]      entry_va_bit2;

  // Read the fields each port needs
  assign head_word = entry_word[head_index];
  assign head_byte_mask = entry_byte_mask[head_index];
  assign head_va_bit = entry_va_bit[head_index];
  assign head_word2 = entry_word2[head_index];
  assign head_byte_mask2 = entry_byte_mask2[head_index];
  assign head_va_bit2 = entry_va_bit2[head_index];
  assign done_word = entry_word[sta_done_index];
  assign std_offset = entry_offset[std_index];

  // Decode the per-entry write enables, so an idle entry's fields never load
  logic [SQ_ENTRIES-1:0] resolve_enable;
  logic [SQ_ENTRIES-1:0] second_enable;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      resolve_enable[entry] = resolve_valid && !resolve_second &&
          resolve_index == SqIndexWidth'(entry);
      second_enable[entry] = resolve_valid && resolve_second &&
          resolve_index == SqIndexWidth'(entry);
    end
  end

  // Resolve the address in the third cycle
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (resolve_enable[entry]) begin
        entry_word[entry]      <= resolve_word;
        entry_byte_mask[entry] <= resolve_byte_mask;
        entry_offset[entry]    <= resolve_offset;
        entry_va_bit[entry]    <= resolve_va_bit;
      end
      if (second_enable[entry]) begin
        entry_word2[entry]      <= resolve_word;
        entry_byte_mask2[entry] <= resolve_byte_mask;
        entry_va_bit2[entry]    <= resolve_va_bit;
      end
    end
  end

endmodule

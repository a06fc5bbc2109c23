// Store buffer line data

module flg_sb_data
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES = 16,
    localparam int LineBits   = LINE_BYTES * 8
) (
    input logic clk,

    // Pushed word and the entries it writes
    input logic [    BANK_WIDTH-1:0] push_bank,
    input logic [BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [    WORD_WIDTH-1:0] push_data,
    input logic [    SB_ENTRIES-1:0] line_enable,
    input logic [    SB_ENTRIES-1:0] data_enable,

    // Bytes and data of every entry
    output logic [SB_ENTRIES-1:0][LINE_BYTES-1:0] entry_byte_mask,
    output logic [SB_ENTRIES-1:0][  LineBits-1:0] entry_data,
    output logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] entry_stored_banks
);

  // Spread the pushed word over the line once for every entry
  // A per-entry write at a variable bank offset made a shifter for every byte of every entry.
  logic [LINE_BYTES-1:0] push_line_mask;
  logic [  LineBits-1:0] push_line_data;

  assign push_line_mask = LINE_BYTES'(push_byte_mask) << (BYTES_PER_WORD * push_bank);
  assign push_line_data = LineBits'(push_data) << (WORD_WIDTH * push_bank);

  // Write the bytes of a new entry, or add a coalesced store's
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (line_enable[entry]) entry_byte_mask[entry] <= push_line_mask;
    else if (data_enable[entry]) entry_byte_mask[entry] <= entry_byte_mask[entry] | push_line_mask;
  end

  // Write the line data a byte at a time
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    for (int b = 0; b < LINE_BYTES; b++)
    if (line_enable[entry] || (data_enable[entry] && push_line_mask[b]))
      entry_data[entry][8*b+:8] <= push_line_data[8*b+:8];
  end

  // Mark the banks that hold bytes
  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    for (int bank = 0; bank < DATA_BANKS; bank++)
    entry_stored_banks[entry][bank] = |entry_byte_mask[entry][BYTES_PER_WORD*bank+:BYTES_PER_WORD];
  end

endmodule

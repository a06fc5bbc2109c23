// Store buffer word reads

module flg_sb_read
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES = 16,
    localparam int LineBits   = LINE_BYTES * 8
) (
    // Bytes and data of every entry, and the banks each has still to write
    input logic [SB_ENTRIES-1:0][LINE_BYTES-1:0] entry_byte_mask,
    input logic [SB_ENTRIES-1:0][  LineBits-1:0] entry_data,
    input logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] pending_banks,

    // Word of the drain pick
    input  logic [    SB_ENTRIES-1:0] drain_pick,
    output logic [    BANK_WIDTH-1:0] drain_bank,
    output logic [BYTES_PER_WORD-1:0] drain_byte_mask,
    output logic [    WORD_WIDTH-1:0] drain_data,

    // Word of the uncached pick
    input  logic [    SB_ENTRIES-1:0] uncached_pick,
    output logic [    BANK_WIDTH-1:0] uncached_bank,
    output logic [BYTES_PER_WORD-1:0] uncached_byte_mask,
    output logic [    WORD_WIDTH-1:0] uncached_data
);

  // Find each entry's lowest pending bank and its word
  // Every entry works out its next lane write from its own flops, so the drain pick only
  // selects among finished words and never indexes the line data.
  logic [SB_ENTRIES-1:0][    BANK_WIDTH-1:0] entry_next_bank;
  logic [SB_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_next_mask;
  logic [SB_ENTRIES-1:0][    WORD_WIDTH-1:0] entry_next_data;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      logic [DATA_BANKS-1:0] lowest;
      lowest = pending_banks[entry] & ~(pending_banks[entry] - 1'b1);
      entry_next_bank[entry] = '0;
      entry_next_mask[entry] = '0;
      entry_next_data[entry] = '0;
      for (int bank = 0; bank < DATA_BANKS; bank++) begin
        entry_next_bank[entry] = entry_next_bank[entry] |
            (BANK_WIDTH'(bank) & {BANK_WIDTH{lowest[bank]}});
        entry_next_mask[entry] = entry_next_mask[entry] |
            (entry_byte_mask[entry][BYTES_PER_WORD*bank+:BYTES_PER_WORD] &
             {BYTES_PER_WORD{lowest[bank]}});
        entry_next_data[entry] = entry_next_data[entry] |
            (entry_data[entry][WORD_WIDTH*bank+:WORD_WIDTH] & {WORD_WIDTH{lowest[bank]}});
      end
    end
  end

  // Select the drain word
  always_comb begin
    drain_bank = '0;
    drain_byte_mask = '0;
    drain_data = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      drain_bank = drain_bank | (entry_next_bank[entry] & {BANK_WIDTH{drain_pick[entry]}});
      drain_byte_mask = drain_byte_mask |
          (entry_next_mask[entry] & {BYTES_PER_WORD{drain_pick[entry]}});
      drain_data = drain_data | (entry_next_data[entry] & {WORD_WIDTH{drain_pick[entry]}});
    end
  end

  // Select the uncached word
  // An uncached entry never coalesces and never drains through the L1, so its one written
  // bank is its lowest pending bank, and its word is the one that entry already selects.
  always_comb begin
    uncached_bank = '0;
    uncached_byte_mask = '0;
    uncached_data = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      uncached_bank = uncached_bank | (entry_next_bank[entry] & {BANK_WIDTH{uncached_pick[entry]}});
      uncached_byte_mask = uncached_byte_mask |
          (entry_next_mask[entry] & {BYTES_PER_WORD{uncached_pick[entry]}});
      uncached_data = uncached_data | (entry_next_data[entry] & {WORD_WIDTH{uncached_pick[entry]}});
    end
  end

endmodule

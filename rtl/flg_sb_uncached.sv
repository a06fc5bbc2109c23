// Store buffer uncached offer

module flg_sb_uncached
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Entries
    input logic      [SB_ENTRIES-1:0]                      entry_valid,
    input sb_state_e [SB_ENTRIES-1:0]                      entry_state,
    input logic      [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic      [SB_ENTRIES-1:0]                      entry_uncached,
    input logic      [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] older,
    input logic      [SB_ENTRIES-1:0]                      eligible,
    input logic                                            empty,
    input logic                                            push_fire,
    input logic                                            sq_drained,

    // Uncached pick and its word
    output logic [    SB_ENTRIES-1:0] uncached_pick,
    input  logic [    BANK_WIDTH-1:0] uncached_bank,
    input  logic [BYTES_PER_WORD-1:0] uncached_byte_mask,
    input  logic [    WORD_WIDTH-1:0] uncached_data,

    // Offer to the uncached path
    output logic                      offer_valid,
    output logic [  SbIndexWidth-1:0] offer_index,
    output logic [      PA_WIDTH-1:0] offer_pa,
    output logic [BYTES_PER_WORD-1:0] offer_byte_mask,
    output logic [    WORD_WIDTH-1:0] offer_data,
    input  logic                      accept,
    output logic                      quiet
);

  function automatic logic [SbIndexWidth-1:0] encode(input logic [SB_ENTRIES-1:0] onehot);
    logic [SbIndexWidth-1:0] index;
    index = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (onehot[entry]) index = index | SbIndexWidth'(entry);
    return index;
  endfunction

  // Pick the oldest of a set of entries
  function automatic logic [SB_ENTRIES-1:0] oldest_of(input logic [SB_ENTRIES-1:0] value);
    logic [SB_ENTRIES-1:0] pick;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      pick[entry] = value[entry];
      for (int other = 0; other < SB_ENTRIES; other++)
      if (value[other] && older[other][entry]) pick[entry] = 1'b0;
    end
    return pick;
  endfunction

  // Offer the oldest uncached entry once it may drain
  // An entry accepted this cycle turns SENT at the edge, so it is kept out of
  // the next offer here rather than by its state.
  logic [SB_ENTRIES-1:0] uncached_oldest;
  logic [SbIndexWidth-1:0] uncached_index;
  logic [$clog2(BYTES_PER_WORD)-1:0] uncached_offset;

  always_comb begin
    uncached_oldest = oldest_of(entry_valid & entry_uncached);
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    uncached_pick[entry] = uncached_oldest[entry] && eligible[entry] &&
        entry_state[entry] == SB_UNCACHED;
    uncached_index  = encode(uncached_pick);
    uncached_offset = '0;
    for (int b = BYTES_PER_WORD - 1; b >= 0; b--)
    if (uncached_byte_mask[b]) uncached_offset = $clog2(BYTES_PER_WORD)'(b);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_valid <= 1'b0;
      quiet <= 1'b0;
    end else begin
      offer_valid <= |uncached_pick && !accept;
      quiet <= sq_drained && empty && !push_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (|uncached_pick) begin
      offer_index <= uncached_index;
      offer_pa <= {entry_line[uncached_index], uncached_bank, uncached_offset};
      offer_byte_mask <= uncached_byte_mask;
      offer_data <= uncached_data;
    end
  end

endmodule

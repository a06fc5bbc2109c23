// Partial line tag filter

module flg_line_tag_filter
  import flg_pkg::*;
#(
    parameter int ENTRIES = 144,
    parameter int QUERIES = 2,
    parameter int LINE_TAG_WIDTH = 12,
    parameter int HASH_BITS = 24,
    parameter int LINE_WIDTH = LINE_ADDR_WIDTH
) (
    input logic clk,

    // Entries that hold their line
    input logic [ENTRIES-1:0] entry_valid,
    // Only the hashed low bits of a line are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ENTRIES-1:0][LINE_WIDTH-1:0] entry_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lines to look up, whether the full search must run, and the comparators' operands
    input  logic [QUERIES-1:0]                 query_valid,
    input  logic [QUERIES-1:0][LINE_WIDTH-1:0] query_line,
    output logic [QUERIES-1:0]                 query_search,
    output logic [QUERIES-1:0][LINE_WIDTH-1:0] query_operand
);

  localparam int HashWidth = HASH_BITS < LINE_WIDTH ? HASH_BITS : LINE_WIDTH;
  localparam int TagWidth = LINE_TAG_WIDTH < HashWidth ? LINE_TAG_WIDTH : HashWidth;

  // Fold the low line bits into a tag
  // The low TagWidth bits pass unchanged and the bits above fold onto them, so lines that
  // differ only in their low TagWidth bits (one page, or neighbouring pages) never share a tag.
  function automatic logic [TagWidth-1:0] tag_of(input logic [HashWidth-1:0] line);
    logic [TagWidth-1:0] folded;
    folded = '0;
    for (int bit_index = 0; bit_index < HashWidth; bit_index++) begin
      folded[bit_index%TagWidth] ^= line[bit_index];
    end
    return folded;
  endfunction

  // Tag every entry and every lookup
  logic [ENTRIES-1:0][TagWidth-1:0] entry_tag;
  logic [QUERIES-1:0][TagWidth-1:0] query_tag;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) entry_tag[e] = tag_of(entry_line[e][HashWidth-1:0]);
    for (int q = 0; q < QUERIES; q++) query_tag[q] = tag_of(query_line[q][HashWidth-1:0]);
  end

  // Search when a valid entry has the tag of the line
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic tag_hit;
      tag_hit = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e] && entry_tag[e] == query_tag[q]) tag_hit = 1'b1;
      end
      query_search[q] = query_valid[q] && tag_hit;
    end
  end

  // Hold each lookup's comparator operand unless the filter passes the lookup
  // The operand is muxed after the decision so that a skipped lookup leaves the full compare
  // still. The held line needs no reset, because no search reads it before a pass loads it.
  logic [QUERIES-1:0][LINE_WIDTH-1:0] held_line_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (query_search[q]) held_line_q[q] <= query_line[q];
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      query_operand[q] = query_search[q] ? query_line[q] : held_line_q[q];
    end
  end

endmodule

// Line tag filter mutant miter at the LQ's size

module flg_line_tag_filter_miter
  import flg_pkg::*;
#(
    localparam int Entries = 144,
    localparam int Queries = 2
) (
    input logic [Entries-1:0]                      entry_valid,
    input logic [Entries-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [Queries-1:0]                      query_valid,
    input logic [Queries-1:0][LINE_ADDR_WIDTH-1:0] query_line
);

  logic [Queries-1:0] gold_search;
  logic [Queries-1:0] gate_search;

  flg_line_tag_filter #(
      .ENTRIES(Entries),
      .QUERIES(Queries)
  ) gold (
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .query_valid (query_valid),
      .query_line  (query_line),
      .query_search(gold_search)
  );

  flg_line_tag_filter_gate #(
      .ENTRIES(Entries),
      .QUERIES(Queries)
  ) gate (
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .query_valid (query_valid),
      .query_line  (query_line),
      .query_search(gate_search)
  );

  // Compare the search decisions
  always_comb begin
    assert (gold_search == gate_search);
  end

  // Show a search and a skipped lookup
  always_comb begin
    cover (query_valid[0] && gold_search[0]);
    cover (query_valid[0] && !gold_search[0]);
  end

endmodule

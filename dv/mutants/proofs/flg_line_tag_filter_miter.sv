// Line tag filter mutant miter at the LQ's size

module flg_line_tag_filter_miter
  import flg_pkg::*;
#(
    localparam int Entries = 144,
    localparam int Queries = 2
) (
    input logic                                    clk,
    input logic [Entries-1:0]                      entry_valid,
    input logic [Entries-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [Queries-1:0]                      query_valid,
    input logic [Queries-1:0][LINE_ADDR_WIDTH-1:0] query_line
);

  logic [Queries-1:0] gold_search;
  logic [Queries-1:0] gate_search;
  logic [Queries-1:0][LINE_ADDR_WIDTH-1:0] gold_operand;
  logic [Queries-1:0][LINE_ADDR_WIDTH-1:0] gate_operand;

  flg_line_tag_filter #(
      .ENTRIES(Entries),
      .QUERIES(Queries)
  ) gold (
      .clk          (clk),
      .entry_valid  (entry_valid),
      .entry_line   (entry_line),
      .query_valid  (query_valid),
      .query_line   (query_line),
      .query_search (gold_search),
      .query_operand(gold_operand)
  );

  flg_line_tag_filter_gate #(
      .ENTRIES(Entries),
      .QUERIES(Queries)
  ) gate (
      .clk          (clk),
      .entry_valid  (entry_valid),
      .entry_line   (entry_line),
      .query_valid  (query_valid),
      .query_line   (query_line),
      .query_search (gate_search),
      .query_operand(gate_operand)
  );

  // Compare the search decisions, and the comparators' operands of a search
  // The held lines of the two copies power up apart, so operands are compared only where they
  // show the lookup.
  always_comb begin
    assert (gold_search == gate_search);
    for (int q = 0; q < Queries; q++) begin
      if (gold_search[q]) assert (gold_operand[q] == gate_operand[q]);
    end
  end

  // Show a search and a skipped lookup
  always_comb begin
    cover (query_valid[0] && gold_search[0]);
    cover (query_valid[0] && !gold_search[0]);
  end

endmodule

// Line filter checker

module flg_line_filter_checker
  import flg_pkg::*;
#(
    parameter int ENTRIES = 72,
    parameter int QUERIES = 2
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0]                      entry_valid,
    input logic [ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,

    input logic [QUERIES-1:0]                      query_valid,
    input logic [QUERIES-1:0][LINE_ADDR_WIDTH-1:0] query_line,
    input logic [QUERIES-1:0]                      query_search
);

  // Run the full search that the filter may skip
  logic [QUERIES-1:0] full_match;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      full_match[q] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e] && entry_line[e] == query_line[q]) full_match[q] = 1'b1;
      end
    end
  end

  // Count queries, searches and true matches for the end-of-run report
  longint queries[QUERIES];
  longint searches[QUERIES];
  longint match_count[QUERIES];

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (rst) begin
        queries[q] <= 0;
        searches[q] <= 0;
        match_count[q] <= 0;
      end else if (query_valid[q]) begin
        queries[q] <= queries[q] + 1;
        searches[q] <= searches[q] + longint'(query_search[q]);
        match_count[q] <= match_count[q] + longint'(full_match[q]);
      end
    end
  end

  final begin
    for (int q = 0; q < QUERIES; q++) begin
      $display(
          "line filter %m query %0d: %0d lookups, %0d full searches, %0d with a matching entry", q,
          queries[q], searches[q], match_count[q]);
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    a_never_skips_match :
    assert property (@(posedge clk) disable iff (rst)
        query_valid[q] && full_match[q] |-> query_search[q])
    else
      $error("%m: query %0d skipped the search of line %h, which an entry holds", q, query_line[q]);

    a_search_only_on_query :
    assert property (@(posedge clk) disable iff (rst) query_search[q] |-> query_valid[q])
    else $error("%m: query %0d searched without a query", q);
  end

endmodule

bind flg_line_filter flg_line_filter_checker #(
    .ENTRIES(ENTRIES),
    .QUERIES(QUERIES)
) u_flg_line_filter_checker (
    .clk         (clk),
    .rst         (rst),
    .entry_valid (entry_valid),
    .entry_line  (entry_line),
    .query_valid (query_valid),
    .query_line  (query_line),
    .query_search(query_search)
);

bind flg_lq_ordering flg_line_filter_checker #(
    .ENTRIES(2 * LQ_ENTRIES),
    .QUERIES(FilterQueries)
) u_flg_line_filter_checker (
    .clk         (clk),
    .rst         (rst),
    .entry_valid ({filter_split, filter_entry}),
    .entry_line  (filter_slot_line),
    .query_valid (filter_query),
    .query_line  (filter_query_line),
    .query_search(filter_search)
);

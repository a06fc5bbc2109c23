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
    input logic [QUERIES-1:0]                      query_search,
    input logic [QUERIES-1:0][LINE_ADDR_WIDTH-1:0] query_operand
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

  // Keep last cycle's comparator operands
  logic [QUERIES-1:0][LINE_ADDR_WIDTH-1:0] operand_q;
  logic                                    operand_known;

  always_ff @(posedge clk) begin
    operand_q <= query_operand;
    if (rst) operand_known <= 1'b0;
    else operand_known <= 1'b1;
  end

  // Count queries, searches, true matches and operand changes for the end-of-run report
  longint queries[QUERIES];
  longint searches[QUERIES];
  longint match_count[QUERIES];
  longint operand_changes[QUERIES];

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (rst) begin
        queries[q] <= 0;
        searches[q] <= 0;
        match_count[q] <= 0;
        operand_changes[q] <= 0;
      end else begin
        if (query_valid[q]) begin
          queries[q] <= queries[q] + 1;
          searches[q] <= searches[q] + longint'(query_search[q]);
          match_count[q] <= match_count[q] + longint'(full_match[q]);
        end
        if (operand_known && query_operand[q] != operand_q[q])
          operand_changes[q] <= operand_changes[q] + 1;
      end
    end
  end

  final begin
    for (int q = 0; q < QUERIES; q++) begin
      $display(
          "line filter %m query %0d: %0d lookups, %0d full searches, %0d with a matching entry, %0d comparator operand changes",
          q, queries[q], searches[q], match_count[q], operand_changes[q]);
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

    a_operand_held :
    assert property (@(posedge clk) disable iff (rst)
        operand_known && !query_search[q] |-> query_operand[q] == operand_q[q])
    else
      $error(
          "%m: query %0d changed the comparators' operand to %h in a cycle whose lookup the filter skipped",
          q,
          query_operand[q]
      );
  end

endmodule

bind flg_lq_ordering flg_line_filter_checker #(
    .ENTRIES(2 * LQ_ENTRIES),
    .QUERIES(FilterQueries)
) u_flg_line_filter_checker (
    .clk          (clk),
    .rst          (rst),
    .entry_valid  ({filter_split, filter_entry}),
    .entry_line   (filter_slot_line),
    .query_valid  (filter_query),
    .query_line   (filter_query_line),
    .query_search (filter_search),
    .query_operand(filter_operand)
);

bind flg_sb flg_line_filter_checker #(
    .ENTRIES(SB_ENTRIES),
    .QUERIES(1)
) u_flg_line_filter_checker (
    .clk          (clk),
    .rst          (rst),
    .entry_valid  (filter_entry),
    .entry_line   (entry_line),
    .query_valid  (coh.lost_valid),
    .query_line   (coh.lost_line),
    .query_search (lost_search),
    .query_operand(lost_lookup)
);

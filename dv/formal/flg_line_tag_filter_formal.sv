// Line filter search proof

module flg_line_tag_filter_formal #(
    parameter int ENTRIES        = 4,
    parameter int LINE_TAG_WIDTH = 3,
    parameter int HASH_BITS      = 7,
    parameter int LINE_WIDTH     = 9
) (
    input logic clk,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0][LINE_WIDTH-1:0] entry_line,
    input logic query_valid,
    input logic [LINE_WIDTH-1:0] query_line
);

  logic query_search;
  logic [LINE_WIDTH-1:0] query_operand;

  flg_line_tag_filter #(
      .ENTRIES       (ENTRIES),
      .QUERIES       (1),
      .LINE_TAG_WIDTH(LINE_TAG_WIDTH),
      .HASH_BITS     (HASH_BITS),
      .LINE_WIDTH    (LINE_WIDTH)
  ) u_filter (
      .clk          (clk),
      .entry_valid  (entry_valid),
      .entry_line   (entry_line),
      .query_valid  (query_valid),
      .query_line   (query_line),
      .query_search (query_search),
      .query_operand(query_operand)
  );

  // Find whether an entry holds the line looked up
  logic held;

  always_comb begin
    held = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && entry_line[e] == query_line) held = 1'b1;
    end
  end

  always_comb begin
    a_never_skips_held : assert (!(query_valid && held) || query_search);
    a_search_only_on_query : assert (!query_search || query_valid);
  end

  // Keep last cycle's operand
  logic past_valid = 1'b0;
  logic [LINE_WIDTH-1:0] operand_q;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    operand_q  <= query_operand;
  end

  // Show the comparators the line of a search, and hold it otherwise
  always_comb begin
    a_operand_on_search : assert (!query_search || query_operand == query_line);
    if (past_valid) begin
      a_operand_held : assert (query_search || query_operand == operand_q);
    end
  end

endmodule

// Line filter search proof

module flg_line_count_filter_formal #(
    parameter  int ENTRIES    = 4,
    parameter  int TAKES      = 2,
    parameter  int DRAINS     = 2,
    parameter  int HASHES     = 2,
    parameter  int BUCKETS    = 4,
    parameter  int LINE_WIDTH = 3,
    localparam int IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] other_write,
    input logic [ENTRIES-1:0][LINE_WIDTH-1:0] other_line,
    input logic [TAKES-1:0] take_valid,
    input logic [TAKES-1:0][IndexWidth-1:0] take_index,
    input logic [TAKES-1:0][LINE_WIDTH-1:0] take_line,
    input logic query_valid,
    input logic [LINE_WIDTH-1:0] query_line
);

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Decode the takes, which never name one entry twice in a cycle
  logic [ENTRIES-1:0] taken;
  logic [ENTRIES-1:0] written;

  always_comb begin
    taken = '0;
    for (int t = 0; t < TAKES; t++) begin
      if (take_valid[t]) taken[take_index[t]] = 1'b1;
      for (int u = 0; u < t; u++) begin
        assume (!(take_valid[t] && take_valid[u] && take_index[t] == take_index[u]));
      end
    end
    written = taken | other_write;
  end

  // Hold each entry's line register, written by a take or by another write
  logic [ENTRIES-1:0][LINE_WIDTH-1:0] entry_line;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (other_write[e]) entry_line[e] <= other_line[e];
      for (int t = 0; t < TAKES; t++) begin
        if (take_valid[t] && take_index[t] == IndexWidth'(e)) entry_line[e] <= take_line[t];
      end
    end
  end

  // Let an entry hold its line only from the cycle after a take, until it drops it or is
  // written again
  logic [ENTRIES-1:0] may_hold;

  always_ff @(posedge clk) begin
    if (rst) may_hold <= '0;
    else may_hold <= taken | (entry_valid & ~written);
  end

  always_comb begin
    if (started && !rst) assume ((entry_valid & ~may_hold) == '0);
    if (rst) assume (take_valid == '0);
  end

  logic query_search;

  flg_line_count_filter #(
      .ENTRIES   (ENTRIES),
      .TAKES     (TAKES),
      .DRAINS    (DRAINS),
      .QUERIES   (1),
      .HASHES    (HASHES),
      .BUCKETS   (BUCKETS),
      .LINE_WIDTH(LINE_WIDTH)
  ) u_filter (
      .clk         (clk),
      .rst         (rst),
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .entry_write (written),
      .take_valid  (take_valid),
      .take_index  (take_index),
      .take_line   (take_line),
      .query_valid (query_valid),
      .query_line  (query_line),
      .query_search(query_search)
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
    if (started && !rst) begin
      a_never_skips_held : assert (!(query_valid && held) || query_search);
      a_search_only_on_query : assert (!query_search || query_valid);
    end
  end

endmodule

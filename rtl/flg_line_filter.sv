// Line address filter

module flg_line_filter
  import flg_pkg::*;
#(
    parameter int ENTRIES = 72,
    parameter int FILLS   = 2,
    parameter int QUERIES = 2,
    parameter int HASHES  = 3,
    parameter int BUCKETS = 128
) (
    input logic clk,
    input logic rst,

    // Entries the queue would search, and entries written this cycle
    input logic [ENTRIES-1:0]                      entry_valid,
    input logic [ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [  FILLS-1:0]                      fill_valid,
    input logic [  FILLS-1:0][LINE_ADDR_WIDTH-1:0] fill_line,

    // Lines to look up, and whether the full search must run
    input  logic [QUERIES-1:0]                      query_valid,
    input  logic [QUERIES-1:0][LINE_ADDR_WIDTH-1:0] query_line,
    output logic [QUERIES-1:0]                      query_search
);

  localparam int BucketWidth = $clog2(BUCKETS);

  // Fold the line address into a bucket of each map, skewing the fold per map so that
  // lines that share one bucket seldom share the others
  function automatic logic [BucketWidth-1:0] bucket_of(input logic [LINE_ADDR_WIDTH-1:0] line,
                                                       input int map);
    logic [BucketWidth-1:0] folded;
    folded = '0;
    for (int bit_index = 0; bit_index < LINE_ADDR_WIDTH; bit_index++) begin
      folded[(bit_index+map*(bit_index/BucketWidth))%BucketWidth] ^= line[bit_index];
    end
    return folded;
  endfunction

  // Hash every entry and every query once per map
  logic [HASHES-1:0][ENTRIES-1:0][BucketWidth-1:0] entry_bucket;
  logic [HASHES-1:0][QUERIES-1:0][BucketWidth-1:0] query_bucket;

  for (genvar map = 0; map < HASHES; map++) begin : g_map
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      assign entry_bucket[map][e] = bucket_of(entry_line[e], map);
    end
    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      assign query_bucket[map][q] = bucket_of(query_line[q], map);
    end
  end

  // Recompute the occupied buckets of every map from the entries each cycle
  logic [HASHES-1:0][BUCKETS-1:0] occupied;
  logic [HASHES-1:0][BUCKETS-1:0] occupied_q;

  always_comb begin
    occupied = '0;
    for (int map = 0; map < HASHES; map++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e]) occupied[map][entry_bucket[map][e]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) occupied_q <= '0;
    else occupied_q <= occupied;
  end

  // Keep the entries written last cycle, which the buckets do not show yet
  logic [FILLS-1:0] fill_valid_q;
  logic [FILLS-1:0][LINE_ADDR_WIDTH-1:0] fill_line_q;

  always_ff @(posedge clk) begin
    if (rst) fill_valid_q <= '0;
    else fill_valid_q <= fill_valid;
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FILLS; f++) begin
      if (fill_valid[f]) fill_line_q[f] <= fill_line[f];
    end
  end

  // Search when the line's bucket is occupied in every map, or a fresh entry has the line
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic fresh;
      logic all_occupied;
      fresh = 1'b0;
      for (int f = 0; f < FILLS; f++) begin
        if (fill_valid_q[f] && fill_line_q[f] == query_line[q]) fresh = 1'b1;
      end
      all_occupied = 1'b1;
      for (int map = 0; map < HASHES; map++) begin
        if (!occupied_q[map][query_bucket[map][q]]) all_occupied = 1'b0;
      end
      query_search[q] = query_valid[q] && (all_occupied || fresh);
    end
  end

endmodule

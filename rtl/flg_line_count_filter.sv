// Counting line address filter

module flg_line_count_filter
  import flg_pkg::*;
#(
    parameter int ENTRIES = 72,
    parameter int TAKES = 2,
    parameter int DRAINS = 2,
    parameter int QUERIES = 2,
    parameter int HASHES = 3,
    parameter int BUCKETS = 128,
    parameter int LINE_WIDTH = LINE_ADDR_WIDTH,
    localparam int IndexWidth = ENTRIES > 1 ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst,

    // Entries that hold their line, and entries whose line register is written
    input logic [ENTRIES-1:0]                 entry_valid,
    input logic [ENTRIES-1:0][LINE_WIDTH-1:0] entry_line,
    input logic [ENTRIES-1:0]                 entry_write,

    // Lines taken this cycle
    input logic [TAKES-1:0]                 take_valid,
    input logic [TAKES-1:0][IndexWidth-1:0] take_index,
    input logic [TAKES-1:0][LINE_WIDTH-1:0] take_line,

    // Lines to look up, and whether the full search must run
    input  logic [QUERIES-1:0]                 query_valid,
    input  logic [QUERIES-1:0][LINE_WIDTH-1:0] query_line,
    output logic [QUERIES-1:0]                 query_search
);

  localparam int BucketWidth = $clog2(BUCKETS);
  localparam int CountWidth = $clog2(ENTRIES + 1);
  localparam int BankSize = (ENTRIES + DRAINS - 1) / DRAINS;
  localparam logic [CountWidth-1:0] CountMax = '1;

  // Fold the line address into a bucket of each map, skewing the fold per map so that
  // lines that share one bucket seldom share the others
  function automatic logic [BucketWidth-1:0] bucket_of(input logic [LINE_WIDTH-1:0] line,
                                                       input int map);
    logic [BucketWidth-1:0] folded;
    folded = '0;
    for (int bit_index = 0; bit_index < LINE_WIDTH; bit_index++) begin
      folded[(bit_index+map*(bit_index/BucketWidth))%BucketWidth] ^= line[bit_index];
    end
    return folded;
  endfunction

  // Track the entries whose line is in the counts
  logic [ENTRIES-1:0] counted_q;
  logic [ENTRIES-1:0] due;
  logic [ENTRIES-1:0] taken;
  logic [ENTRIES-1:0] written;
  logic [ENTRIES-1:0] drained;

  assign due = counted_q & ~entry_valid;

  always_comb begin
    taken = '0;
    for (int t = 0; t < TAKES; t++) begin
      if (take_valid[t]) taken[take_index[t]] = 1'b1;
    end
    written = entry_write | taken;
  end

  // Drain one due entry per bank a cycle, an entry being rewritten first
  // A rewritten entry still shows its old line this cycle, so its give must leave now.
  logic [DRAINS-1:0] drain_valid;
  logic [DRAINS-1:0][LINE_WIDTH-1:0] drain_line;

  always_comb begin
    drained = '0;
    for (int d = 0; d < DRAINS; d++) begin
      logic [BankSize-1:0] bank_due;
      logic [BankSize-1:0] bank_urgent;
      logic [BankSize-1:0] pick;
      bank_due = '0;
      bank_urgent = '0;
      for (int k = 0; k < BankSize; k++) begin
        if (k * DRAINS + d < ENTRIES) begin
          bank_due[k] = due[k*DRAINS+d];
          bank_urgent[k] = due[k*DRAINS+d] && written[k*DRAINS+d];
        end
      end
      pick = |bank_urgent ? bank_urgent & ~(bank_urgent - 1'b1) : bank_due & ~(bank_due - 1'b1);
      drain_valid[d] = |bank_due;
      drain_line[d] = '0;
      for (int k = 0; k < BankSize; k++) begin
        if (k * DRAINS + d < ENTRIES && pick[k]) begin
          drained[k*DRAINS+d] = 1'b1;
          drain_line[d] = drain_line[d] | entry_line[k*DRAINS+d];
        end
      end
    end
  end

  // Count an entry from its take until its give drains
  // A write that is not drained in its cycle drops the old line without a decrement, which
  // leaves its buckets high.
  always_ff @(posedge clk) begin
    if (rst) counted_q <= '0;
    else counted_q <= (counted_q & ~drained & ~written) | taken;
  end

  // Hash the takes, drains and queries once per map
  logic [HASHES-1:0][  TAKES-1:0][BucketWidth-1:0] take_bucket;
  logic [HASHES-1:0][ DRAINS-1:0][BucketWidth-1:0] drain_bucket;
  logic [HASHES-1:0][QUERIES-1:0][BucketWidth-1:0] query_bucket;

  for (genvar map = 0; map < HASHES; map++) begin : g_map
    for (genvar t = 0; t < TAKES; t++) begin : g_take
      assign take_bucket[map][t] = bucket_of(take_line[t], map);
    end
    for (genvar d = 0; d < DRAINS; d++) begin : g_drain
      assign drain_bucket[map][d] = bucket_of(drain_line[d], map);
    end
    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      assign query_bucket[map][q] = bucket_of(query_line[q], map);
    end
  end

  // Decode the buckets of the takes and drains
  logic [HASHES-1:0][ TAKES-1:0][BUCKETS-1:0] take_hit;
  logic [HASHES-1:0][DRAINS-1:0][BUCKETS-1:0] drain_hit;

  for (genvar map = 0; map < HASHES; map++) begin : g_decode
    for (genvar t = 0; t < TAKES; t++) begin : g_take
      assign take_hit[map][t] = take_valid[t] ? BUCKETS'(1) << take_bucket[map][t] : '0;
    end
    for (genvar d = 0; d < DRAINS; d++) begin : g_drain
      assign drain_hit[map][d] = drain_valid[d] ? BUCKETS'(1) << drain_bucket[map][d] : '0;
    end
  end

  // Step every bucket count by its takes and drains
  // A count that reaches its maximum stays there, so dropped gives can never wrap it. All
  // counts restart from zero once no entry is counted, which clears what was dropped.
  localparam int UpWidth = $clog2(TAKES + 1);
  localparam int DownWidth = $clog2(DRAINS + 1);
  localparam int DeltaWidth = (UpWidth > DownWidth ? UpWidth : DownWidth) + 1;
  localparam int StepWidth = CountWidth + 2;

  logic [HASHES-1:0][BUCKETS-1:0][CountWidth-1:0] count_q;
  logic restart;

  assign restart = counted_q == '0 && take_valid == '0;

  for (genvar map = 0; map < HASHES; map++) begin : g_count_map
    for (genvar b = 0; b < BUCKETS; b++) begin : g_count
      logic [UpWidth-1:0] up;
      logic [DownWidth-1:0] down;
      logic signed [DeltaWidth-1:0] delta;
      logic [StepWidth-1:0] step;
      logic [CountWidth-1:0] count_next;

      always_comb begin
        up = '0;
        for (int t = 0; t < TAKES; t++) up = up + UpWidth'(take_hit[map][t][b]);
        down = '0;
        for (int d = 0; d < DRAINS; d++) down = down + DownWidth'(drain_hit[map][d][b]);
        delta = signed'(DeltaWidth'(up)) - signed'(DeltaWidth'(down));
        step  = StepWidth'(count_q[map][b]) + StepWidth'(delta);
        if (count_q[map][b] == CountMax || step[StepWidth-1:CountWidth] != '0) begin
          count_next = CountMax;
        end else begin
          count_next = step[CountWidth-1:0];
        end
      end

      always_ff @(posedge clk) begin
        if (rst || restart) count_q[map][b] <= '0;
        else count_q[map][b] <= count_next;
      end
    end
  end

  // Search when the line's bucket is counted in every map
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic all_counted;
      all_counted = 1'b1;
      for (int map = 0; map < HASHES; map++) begin
        if (count_q[map][query_bucket[map][q]] == '0) all_counted = 1'b0;
      end
      query_search[q] = query_valid[q] && all_counted;
    end
  end

endmodule

// Line filter mutant miter at the store buffer's sizes

module flg_line_filter_miter
  import flg_pkg::*;
#(
    localparam int Entries = 16,
    localparam int Fills   = 1,
    localparam int Queries = 1,
    localparam int Buckets = 64
) (
    input logic clk,
    input logic rst,

    input logic [Entries-1:0]                      entry_valid,
    input logic [Entries-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [  Fills-1:0]                      fill_valid,
    input logic [  Fills-1:0][LINE_ADDR_WIDTH-1:0] fill_line,
    input logic [Queries-1:0]                      query_valid,
    input logic [Queries-1:0][LINE_ADDR_WIDTH-1:0] query_line
);

  logic [Queries-1:0] gold_search;
  logic [Queries-1:0] gate_search;

  flg_line_filter #(
      .ENTRIES(Entries),
      .FILLS  (Fills),
      .QUERIES(Queries),
      .BUCKETS(Buckets)
  ) gold (
      .clk         (clk),
      .rst         (rst),
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .fill_valid  (fill_valid),
      .fill_line   (fill_line),
      .query_valid (query_valid),
      .query_line  (query_line),
      .query_search(gold_search)
  );

  flg_line_filter_gate #(
      .ENTRIES(Entries),
      .FILLS  (Fills),
      .QUERIES(Queries),
      .BUCKETS(Buckets)
  ) gate (
      .clk         (clk),
      .rst         (rst),
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .fill_valid  (fill_valid),
      .fill_line   (fill_line),
      .query_valid (query_valid),
      .query_line  (query_line),
      .query_search(gate_search)
  );

  // Start both copies from one power-up state
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (gold.occupied_q == gate.occupied_q);
      assume (gold.fill_valid_q == gate.fill_valid_q);
      assume (gold.fill_line_q == gate.fill_line_q);
    end
  end

  // Every register and the search decision stay equal
  always_comb begin
    assert (gold.occupied_q == gate.occupied_q);
    assert (gold.fill_valid_q == gate.fill_valid_q);
    assert (gold.fill_line_q == gate.fill_line_q);
    assert (gold_search == gate_search);
  end

  // Show a search that a fresh entry forces and one that the buckets allow
  always_comb begin
    cover (!rst && gold.fill_valid_q[0] && gold_search[0]);
    cover (!rst && !gold.fill_valid_q[0] && gold_search[0]);
  end

endmodule

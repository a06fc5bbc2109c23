// LQ exposure mutant miter

module flg_lq_mark_miter
  import flg_pkg::*;
#(
    localparam int LqEntries    = 72,
    localparam int LqIndexWidth = $clog2(LqEntries)
) (
    input logic clk,
    input logic rst,
    input logic flush_valid,
    input logic flush_discards,
    input logic [LqIndexWidth:0] flush_lq_tail,

    input logic [         LqEntries-1:0]                   completed,
    input logic [         LqEntries-1:0]                   marked,
    input logic [         LqEntries-1:0]                   wrap,
    input logic [         LqEntries-1:0][ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic [         LqEntries-1:0]                   kill,
    input logic [         LqEntries-1:0]                   retire,
    input logic [COMMIT_COUNT_WIDTH-1:0]                   commit_lq_count,
    input logic [      LqIndexWidth-1:0]                   head,

    input logic [LOAD_PIPES-1:0]                                  wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0]                wb_lq_index,
    input logic [LOAD_PIPES-1:0]                                  wb_wrap,
    input logic [LOAD_PIPES-1:0]                                  wb_split,
    input logic [LOAD_PIPES-1:0][             1:0][LqEntries-1:0] part_overlap
);

  typedef struct packed {
    logic                    expose_valid;
    logic [ROB_ID_WIDTH-1:0] expose_rob_id;
    logic                    oldest_valid;
    logic [ROB_ID_WIDTH-1:0] oldest_rob_id;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  flg_lq_expose #(
      .LQ_ENTRIES(LqEntries)
  ) gold (
      .clk            (clk),
      .rst            (rst),
      .flush_valid    (flush_valid),
      .flush_discards (flush_discards),
      .flush_lq_tail  (flush_lq_tail),
      .completed      (completed),
      .marked         (marked),
      .wrap           (wrap),
      .entry_rob_id   (entry_rob_id),
      .kill           (kill),
      .retire         (retire),
      .commit_lq_count(commit_lq_count),
      .head           (head),
      .wb_valid       (wb_valid),
      .wb_lq_index    (wb_lq_index),
      .wb_wrap        (wb_wrap),
      .wb_split       (wb_split),
      .part_overlap   (part_overlap),
      .expose_valid   (gold_out.expose_valid),
      .expose_rob_id  (gold_out.expose_rob_id),
      .oldest_valid   (gold_out.oldest_valid),
      .oldest_rob_id  (gold_out.oldest_rob_id)
  );

  flg_lq_expose_gate #(
      .LQ_ENTRIES(LqEntries)
  ) gate (
      .clk            (clk),
      .rst            (rst),
      .flush_valid    (flush_valid),
      .flush_discards (flush_discards),
      .flush_lq_tail  (flush_lq_tail),
      .completed      (completed),
      .marked         (marked),
      .wrap           (wrap),
      .entry_rob_id   (entry_rob_id),
      .kill           (kill),
      .retire         (retire),
      .commit_lq_count(commit_lq_count),
      .head           (head),
      .wb_valid       (wb_valid),
      .wb_lq_index    (wb_lq_index),
      .wb_wrap        (wb_wrap),
      .wb_split       (wb_split),
      .part_overlap   (part_overlap),
      .expose_valid   (gate_out.expose_valid),
      .expose_rob_id  (gate_out.expose_rob_id),
      .oldest_valid   (gate_out.oldest_valid),
      .oldest_rob_id  (gate_out.oldest_rob_id)
  );

  // Start both copies from one power-up state, then reset them
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst);
      assume (gold.exposed_q == gate.exposed_q);
      assume (gold.oldest_valid_q == gate.oldest_valid_q);
      assume (gold.oldest_rob_id == gate.oldest_rob_id);
      assume (gold.oldest_pos_q == gate.oldest_pos_q);
    end
  end

  // Compare every register and output
  always_comb begin
    assert (gold.exposed_q == gate.exposed_q);
    assert (gold.oldest_valid_q == gate.oldest_valid_q);
    assert (gold.oldest_rob_id == gate.oldest_rob_id);
    assert (gold.oldest_pos_q == gate.oldest_pos_q);
    assert (gold_out == gate_out);
  end

  // Show a load exposed after reset, through the pick, and an oldest marked load
  always_comb begin
    cover (!first_cycle && gold_out.expose_valid && gate_out.expose_valid);
    cover (!first_cycle && !rst && gold_out.oldest_valid);
  end

endmodule

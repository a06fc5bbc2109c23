// Way predictor mutant miter

module flg_way_pred_miter
  import flg_pkg::*;
#(
    localparam int L1Ways = 8,
    localparam int InsertPorts = 2
) (
    input logic clk,
    input logic rst,
    input logic enable,

    input logic                 read_valid,
    input logic [SET_WIDTH-1:0] read_set,

    input logic [        SET_WIDTH-1:0] lookup_set,
    input logic [PARTIAL_TAG_WIDTH-1:0] lookup_hash,
    input logic [           L1Ways-1:0] lookup_ways,

    input logic [InsertPorts-1:0]                                               insert_valid,
    input logic [InsertPorts-1:0][        SET_WIDTH-1:0]                        insert_set,
    input logic [InsertPorts-1:0][        WAY_WIDTH-1:0]                        insert_way,
    input logic [InsertPorts-1:0][PARTIAL_TAG_WIDTH-1:0]                        insert_hash,
    input logic [InsertPorts-1:0]                                               insert_full,
    input logic [InsertPorts-1:0][           L1Ways-1:0][PARTIAL_TAG_WIDTH-1:0] insert_row
);

  localparam int HalfRows = L1_SETS;

  typedef struct packed {
    logic                                     predict_valid;
    logic [WAY_WIDTH-1:0]                     predict_way;
    logic [L1Ways-1:0][PARTIAL_TAG_WIDTH-1:0] lookup_row;
    logic                                     lookup_row_known;
    logic                                     insert_dropped;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  flg_way_pred #(
      .L1_WAYS(L1Ways)
  ) gold (
      .clk             (clk),
      .rst             (rst),
      .enable          (enable),
      .read_valid      (read_valid),
      .read_set        (read_set),
      .lookup_set      (lookup_set),
      .lookup_hash     (lookup_hash),
      .lookup_ways     (lookup_ways),
      .predict_valid   (gold_out.predict_valid),
      .predict_way     (gold_out.predict_way),
      .lookup_row      (gold_out.lookup_row),
      .lookup_row_known(gold_out.lookup_row_known),
      .insert_valid    (insert_valid),
      .insert_set      (insert_set),
      .insert_way      (insert_way),
      .insert_hash     (insert_hash),
      .insert_full     (insert_full),
      .insert_row      (insert_row),
      .insert_dropped  (gold_out.insert_dropped)
  );

  flg_way_pred_gate #(
      .L1_WAYS(L1Ways)
  ) gate (
      .clk             (clk),
      .rst             (rst),
      .enable          (enable),
      .read_valid      (read_valid),
      .read_set        (read_set),
      .lookup_set      (lookup_set),
      .lookup_hash     (lookup_hash),
      .lookup_ways     (lookup_ways),
      .predict_valid   (gate_out.predict_valid),
      .predict_way     (gate_out.predict_way),
      .lookup_row      (gate_out.lookup_row),
      .lookup_row_known(gate_out.lookup_row_known),
      .insert_valid    (insert_valid),
      .insert_set      (insert_set),
      .insert_way      (insert_way),
      .insert_hash     (insert_hash),
      .insert_full     (insert_full),
      .insert_row      (insert_row),
      .insert_dropped  (gate_out.insert_dropped)
  );

  // The macro is never reset, so its power-up rows are arbitrary. The gate copy
  // starts with the two halves of the gold copy swapped, and every register equal.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (gold.entry_valid_q == gate.entry_valid_q);
      assume (gold.entry_q == gate.entry_q);
      assume (gold.fetched_valid_q == gate.fetched_valid_q);
      assume (gold.fetched_set_q == gate.fetched_set_q);
      assume (gold.u_ram.g_256x128.u_macro.rd_out == gate.u_ram.g_256x128.u_macro.rd_out);
    end
  end

  for (genvar row = 0; row < HalfRows; row++) begin : g_row
    always_comb begin
      if (first_cycle) begin
        assume (gold.u_ram.g_256x128.u_macro.mem[row] ==
                gate.u_ram.g_256x128.u_macro.mem[row+HalfRows]);
      end
      assert (gold.u_ram.g_256x128.u_macro.mem[row] ==
              gate.u_ram.g_256x128.u_macro.mem[row+HalfRows]);
    end
  end

  // Register state, the macro port and the outputs stay equal
  always_comb begin
    assert (gold.entry_valid_q == gate.entry_valid_q);
    assert (gold.entry_q == gate.entry_q);
    assert (gold.fetched_valid_q == gate.fetched_valid_q);
    assert (gold.fetched_set_q == gate.fetched_set_q);
    assert (gold.u_ram.g_256x128.u_macro.rd_out == gate.u_ram.g_256x128.u_macro.rd_out);
    assert (gold.ram_ce == gate.ram_ce);
    assert (gold.ram_we == gate.ram_we);
    assert (gold.ram_wdata == gate.ram_wdata);
    assert (gold.ram_addr == {1'b0, gate.ram_addr[SET_WIDTH-1:0]});
    assert (gate.ram_addr[SET_WIDTH]);
    assert (gold_out == gate_out);
  end

endmodule

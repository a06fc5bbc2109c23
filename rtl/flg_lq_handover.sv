// Load queue MSHR hand-over offer

module flg_lq_handover
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [  LQ_ENTRIES-1:0]                      waiting,
    input logic [  LQ_ENTRIES-1:0]                      wrap,
    input logic [LqIndexWidth-1:0]                      head,
    input logic                                         flush_discards,
    input logic [  LqIndexWidth:0]                      flush_lq_tail,
    input logic [  LQ_ENTRIES-1:0][       VA_WIDTH-1:0] entry_va,
    input logic [  LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [  LQ_ENTRIES-1:0]                      entry_alias_flip,
    input logic [  LQ_ENTRIES-1:0]                      entry_second,

    input  logic                  accept,
    output logic [LQ_ENTRIES-1:0] accept_hit,

    output logic                         offer_valid,
    output logic [     LqIndexWidth-1:0] offer_index,
    output logic [  LINE_ADDR_WIDTH-1:0] offer_line,
    output logic [        SET_WIDTH-1:0] offer_set,
    output logic [PARTIAL_TAG_WIDTH-1:0] offer_va_hash
);

  logic                    offer_q;
  logic [  LQ_ENTRIES-1:0] request;
  logic                    pick_valid;
  logic [LqIndexWidth-1:0] pick_index;
  logic [    VA_WIDTH-1:0] offer_va;

  // Leave out the load taken this cycle
  assign request = waiting & ~accept_hit;

  // Only the index of the offer is registered
  // verilator lint_off PINCONNECTEMPTY
  flg_lq_pick #(
      .ENTRIES(LQ_ENTRIES)
  ) u_pick (
      .request(request),
      .head   (head),
      .valid  (pick_valid),
      .onehot (),
      .index  (pick_index)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      offer_index <= pick_index;
    end
  end

  // Drop an offer whose load was flushed, redirected or taken last cycle
  // The flush is compared with the offered position alone, which is shorter than reading the
  // kill of every entry through the index.
  logic offer_flushed;

  assign offer_flushed = position_flushed(
      flush_discards,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'({
        wrap[offer_index], offer_index
      }),
      LqIndexWidth
  );
  assign offer_valid = offer_q && !offer_flushed && waiting[offer_index];

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      accept_hit[i] = offer_valid && accept && offer_index == LqIndexWidth'(i);
    end
  end

  // Read the offered load
  // A split load that waits for its second part offers the next word
  assign offer_va = entry_second[offer_index] ?
      {entry_va[offer_index][VA_WIDTH-1:3] + 1'b1, 3'b000} : entry_va[offer_index];
  assign offer_line = entry_line[offer_index];
  assign offer_set = l1_set(offer_va, entry_alias_flip[offer_index]);
  assign offer_va_hash = waypred_hash(offer_va);

endmodule

// Coherence arbiter grant acknowledgement offset miter

module flg_coh_arb_miter
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                        get_valid,
    input logic [REQ_OPCODE_WIDTH-1:0] get_opcode,
    input logic [    COH_ID_WIDTH-1:0] get_id,
    input logic [        PA_WIDTH-1:0] get_addr,

    input logic                    put_valid,
    input logic [COH_ID_WIDTH-1:0] put_id,
    input logic [    PA_WIDTH-1:0] put_addr,
    input logic                    put_beat,
    input logic [  BEAT_WIDTH-1:0] put_data,

    input logic                  uncached_valid,
    input logic                  uncached_write,
    input logic [  PA_WIDTH-1:0] uncached_addr,
    input logic [BEAT_WIDTH-1:0] uncached_data,
    input logic [BEAT_BYTES-1:0] uncached_mask,

    input logic creq_ready,

    input logic                          snoop_valid,
    input logic [SRESP_OPCODE_WIDTH-1:0] snoop_opcode,
    input logic [          PA_WIDTH-1:0] snoop_addr,
    input logic                          snoop_beat,
    input logic [        BEAT_WIDTH-1:0] snoop_data,

    input logic                                ack_valid,
    input logic [            COH_ID_WIDTH-1:0] ack_id,
    input logic [PA_WIDTH-1:LINE_OFFSET_WIDTH] ack_line,
    input logic [       LINE_OFFSET_WIDTH-1:0] gold_ack_offset,
    input logic [       LINE_OFFSET_WIDTH-1:0] gate_ack_offset,

    input logic srsp_ready
);

  typedef struct packed {
    logic                          get_ready;
    logic                          put_ready;
    logic                          uncached_ready;
    logic                          creq_valid;
    logic [REQ_OPCODE_WIDTH-1:0]   creq_opcode;
    logic [COH_ID_WIDTH-1:0]       creq_id;
    logic [PA_WIDTH-1:0]           creq_addr;
    logic                          creq_beat;
    logic [BEAT_WIDTH-1:0]         creq_data;
    logic [BEAT_BYTES-1:0]         creq_mask;
    logic                          snoop_ready;
    logic                          ack_ready;
    logic                          srsp_valid;
    logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode;
    logic [COH_ID_WIDTH-1:0]       srsp_id;
    logic [PA_WIDTH-1:0]           srsp_addr;
    logic                          srsp_beat;
    logic [BEAT_WIDTH-1:0]         srsp_data;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;
  outputs_t gold_seen;
  outputs_t gate_seen;

  flg_coh_arb gold (
      .clk           (clk),
      .rst           (rst),
      .get_valid     (get_valid),
      .get_ready     (gold_out.get_ready),
      .get_opcode    (get_opcode),
      .get_id        (get_id),
      .get_addr      (get_addr),
      .put_valid     (put_valid),
      .put_ready     (gold_out.put_ready),
      .put_id        (put_id),
      .put_addr      (put_addr),
      .put_beat      (put_beat),
      .put_data      (put_data),
      .uncached_valid(uncached_valid),
      .uncached_ready(gold_out.uncached_ready),
      .uncached_write(uncached_write),
      .uncached_addr (uncached_addr),
      .uncached_data (uncached_data),
      .uncached_mask (uncached_mask),
      .creq_valid    (gold_out.creq_valid),
      .creq_ready    (creq_ready),
      .creq_opcode   (gold_out.creq_opcode),
      .creq_id       (gold_out.creq_id),
      .creq_addr     (gold_out.creq_addr),
      .creq_beat     (gold_out.creq_beat),
      .creq_data     (gold_out.creq_data),
      .creq_mask     (gold_out.creq_mask),
      .snoop_valid   (snoop_valid),
      .snoop_ready   (gold_out.snoop_ready),
      .snoop_opcode  (snoop_opcode),
      .snoop_addr    (snoop_addr),
      .snoop_beat    (snoop_beat),
      .snoop_data    (snoop_data),
      .ack_valid     (ack_valid),
      .ack_ready     (gold_out.ack_ready),
      .ack_id        (ack_id),
      .ack_addr      ({ack_line, gold_ack_offset}),
      .srsp_valid    (gold_out.srsp_valid),
      .srsp_ready    (srsp_ready),
      .srsp_opcode   (gold_out.srsp_opcode),
      .srsp_id       (gold_out.srsp_id),
      .srsp_addr     (gold_out.srsp_addr),
      .srsp_beat     (gold_out.srsp_beat),
      .srsp_data     (gold_out.srsp_data)
  );

  flg_coh_arb gate (
      .clk           (clk),
      .rst           (rst),
      .get_valid     (get_valid),
      .get_ready     (gate_out.get_ready),
      .get_opcode    (get_opcode),
      .get_id        (get_id),
      .get_addr      (get_addr),
      .put_valid     (put_valid),
      .put_ready     (gate_out.put_ready),
      .put_id        (put_id),
      .put_addr      (put_addr),
      .put_beat      (put_beat),
      .put_data      (put_data),
      .uncached_valid(uncached_valid),
      .uncached_ready(gate_out.uncached_ready),
      .uncached_write(uncached_write),
      .uncached_addr (uncached_addr),
      .uncached_data (uncached_data),
      .uncached_mask (uncached_mask),
      .creq_valid    (gate_out.creq_valid),
      .creq_ready    (creq_ready),
      .creq_opcode   (gate_out.creq_opcode),
      .creq_id       (gate_out.creq_id),
      .creq_addr     (gate_out.creq_addr),
      .creq_beat     (gate_out.creq_beat),
      .creq_data     (gate_out.creq_data),
      .creq_mask     (gate_out.creq_mask),
      .snoop_valid   (snoop_valid),
      .snoop_ready   (gate_out.snoop_ready),
      .snoop_opcode  (snoop_opcode),
      .snoop_addr    (snoop_addr),
      .snoop_beat    (snoop_beat),
      .snoop_data    (snoop_data),
      .ack_valid     (ack_valid),
      .ack_ready     (gate_out.ack_ready),
      .ack_id        (ack_id),
      .ack_addr      ({ack_line, gate_ack_offset}),
      .srsp_valid    (gate_out.srsp_valid),
      .srsp_ready    (srsp_ready),
      .srsp_opcode   (gate_out.srsp_opcode),
      .srsp_id       (gate_out.srsp_id),
      .srsp_addr     (gate_out.srsp_addr),
      .srsp_beat     (gate_out.srsp_beat),
      .srsp_data     (gate_out.srsp_data)
  );

  // Leave out only the offset bits of a grant acknowledgement's address
  always_comb begin
    gold_seen = gold_out;
    gate_seen = gate_out;
    if (gold_out.srsp_opcode == SRESP_GRANT_ACK) begin
      gold_seen.srsp_addr[LINE_OFFSET_WIDTH-1:0] = '0;
      gate_seen.srsp_addr[LINE_OFFSET_WIDTH-1:0] = '0;
    end
  end

  // Start both copies from one power-up state, then reset them
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst);
      assume (gold.request_full == gate.request_full);
      assume (gold.put_open == gate.put_open);
      assume (gold.prefer_put == gate.prefer_put);
      assume (gold.response_full == gate.response_full);
      assume (gold.snoop_open == gate.snoop_open);
      assume (gold_out.creq_opcode == gate_out.creq_opcode);
      assume (gold_out.creq_id == gate_out.creq_id);
      assume (gold_out.creq_addr == gate_out.creq_addr);
      assume (gold_out.creq_beat == gate_out.creq_beat);
      assume (gold_out.creq_data == gate_out.creq_data);
      assume (gold_out.creq_mask == gate_out.creq_mask);
      assume (gold_out.srsp_opcode == gate_out.srsp_opcode);
      assume (gold_out.srsp_id == gate_out.srsp_id);
      assume (gold_out.srsp_addr == gate_out.srsp_addr);
      assume (gold_out.srsp_beat == gate_out.srsp_beat);
      assume (gold_out.srsp_data == gate_out.srsp_data);
    end
  end

  // Every register stays equal but those offset bits, and so does every output once reset
  always_comb begin
    assert (gold.request_full == gate.request_full);
    assert (gold.put_open == gate.put_open);
    assert (gold.prefer_put == gate.prefer_put);
    assert (gold.response_full == gate.response_full);
    assert (gold.snoop_open == gate.snoop_open);
    assert (gold_out.srsp_opcode == gate_out.srsp_opcode);
    assert (gold_seen.srsp_addr == gate_seen.srsp_addr);
    if (!first_cycle) assert (gold_seen == gate_seen);
  end

  // Show a grant acknowledgement whose offset bits differ
  always_comb begin
    cover (!first_cycle && gold_out.srsp_valid && gold_out.srsp_opcode == SRESP_GRANT_ACK &&
           gold_out.srsp_addr != gate_out.srsp_addr);
  end

endmodule

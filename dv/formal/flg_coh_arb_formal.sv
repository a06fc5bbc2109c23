// Coherence arbiter wait bound proof

module flg_coh_arb_formal
  import flg_pkg::*;
#(
    parameter int ACCEPT_WAIT = 2,
    parameter int GET_BOUND   = 8,
    parameter int PUT_BOUND   = 6,
    parameter int ACK_BOUND   = 8
) (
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

    input logic                    ack_valid,
    input logic [COH_ID_WIDTH-1:0] ack_id,
    input logic [    PA_WIDTH-1:0] ack_addr,

    input logic srsp_ready
);

  logic                          get_ready;
  logic                          put_ready;
  logic                          uncached_ready;
  logic                          creq_valid;
  logic [  REQ_OPCODE_WIDTH-1:0] creq_opcode;
  logic [      COH_ID_WIDTH-1:0] creq_id;
  logic [          PA_WIDTH-1:0] creq_addr;
  logic                          creq_beat;
  logic [        BEAT_WIDTH-1:0] creq_data;
  logic [        BEAT_BYTES-1:0] creq_mask;
  logic                          snoop_ready;
  logic                          ack_ready;
  logic                          srsp_valid;
  logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode;
  logic [      COH_ID_WIDTH-1:0] srsp_id;
  logic [          PA_WIDTH-1:0] srsp_addr;
  logic                          srsp_beat;
  logic [        BEAT_WIDTH-1:0] srsp_data;

  flg_coh_arb u_coh_arb (
      .clk           (clk),
      .rst           (rst),
      .get_valid     (get_valid),
      .get_ready     (get_ready),
      .get_opcode    (get_opcode),
      .get_id        (get_id),
      .get_addr      (get_addr),
      .put_valid     (put_valid),
      .put_ready     (put_ready),
      .put_id        (put_id),
      .put_addr      (put_addr),
      .put_beat      (put_beat),
      .put_data      (put_data),
      .uncached_valid(uncached_valid),
      .uncached_ready(uncached_ready),
      .uncached_write(uncached_write),
      .uncached_addr (uncached_addr),
      .uncached_data (uncached_data),
      .uncached_mask (uncached_mask),
      .creq_valid    (creq_valid),
      .creq_ready    (creq_ready),
      .creq_opcode   (creq_opcode),
      .creq_id       (creq_id),
      .creq_addr     (creq_addr),
      .creq_beat     (creq_beat),
      .creq_data     (creq_data),
      .creq_mask     (creq_mask),
      .snoop_valid   (snoop_valid),
      .snoop_ready   (snoop_ready),
      .snoop_opcode  (snoop_opcode),
      .snoop_addr    (snoop_addr),
      .snoop_beat    (snoop_beat),
      .snoop_data    (snoop_data),
      .ack_valid     (ack_valid),
      .ack_ready     (ack_ready),
      .ack_id        (ack_id),
      .ack_addr      (ack_addr),
      .srsp_valid    (srsp_valid),
      .srsp_ready    (srsp_ready),
      .srsp_opcode   (srsp_opcode),
      .srsp_id       (srsp_id),
      .srsp_addr     (srsp_addr),
      .srsp_beat     (srsp_beat),
      .srsp_data     (srsp_data)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Let the L2 take a request and a snoop response within ACCEPT_WAIT cycles
  logic [3:0] creq_wait;
  logic [3:0] srsp_wait;

  always_ff @(posedge clk) begin
    if (rst || !creq_valid || creq_ready) creq_wait <= '0;
    else if (creq_wait != 4'hf) creq_wait <= creq_wait + 1'b1;
    if (rst || !srsp_valid || srsp_ready) srsp_wait <= '0;
    else if (srsp_wait != 4'hf) srsp_wait <= srsp_wait + 1'b1;
  end

  always_comb begin
    if (!rst) begin
      assume (creq_wait < 4'(ACCEPT_WAIT));
      assume (srsp_wait < 4'(ACCEPT_WAIT));
    end
  end

  // Offer a PutM as two beats, the second from the cycle after the first is taken until it is
  // taken, as the writeback entries do
  logic put_second;

  always_ff @(posedge clk) begin
    if (rst) put_second <= 1'b0;
    else if (put_valid && put_ready) put_second <= !put_beat;
  end

  always_comb begin
    if (!rst) begin
      if (put_second)
        assume (put_valid && put_beat);
        else if (put_valid) assume (!put_beat);
    end
  end

  // Offer a data snoop response as two beats back to back, and at most one snoop response
  // message while an acknowledgement waits
  logic       snoop_second;
  logic [3:0] ack_wait;
  logic [1:0] ack_snoops;

  always_ff @(posedge clk) begin
    if (rst) snoop_second <= 1'b0;
    else if (snoop_valid && snoop_ready)
      snoop_second <= snoop_opcode == SRESP_ACK_DATA && !snoop_beat;
    if (rst || !ack_valid || ack_ready) ack_snoops <= '0;
    else if (snoop_valid && snoop_ready && !snoop_second && ack_snoops != 2'd3)
      ack_snoops <= ack_snoops + 1'b1;
  end

  always_comb begin
    if (!rst) begin
      if (snoop_second)
        assume (snoop_valid && snoop_beat && snoop_opcode == SRESP_ACK_DATA);
        else if (snoop_valid) assume (!snoop_beat);
      if (snoop_valid && !snoop_second && ack_valid) assume (ack_snoops == 2'd0);
    end
  end

  // Let an uncached access in at most once while a Get or a PutM beat waits, as its one access
  // in flight allows
  logic [3:0] get_wait;
  logic [3:0] put_wait;
  logic [1:0] get_uncached;
  logic [1:0] put_uncached;

  always_ff @(posedge clk) begin
    if (rst || !get_valid || get_ready) get_uncached <= '0;
    else if (uncached_valid && uncached_ready && get_uncached != 2'd3)
      get_uncached <= get_uncached + 1'b1;
    if (rst || !put_valid || put_ready) put_uncached <= '0;
    else if (uncached_valid && uncached_ready && put_uncached != 2'd3)
      put_uncached <= put_uncached + 1'b1;
  end

  always_comb begin
    if (!rst && get_valid && uncached_valid) assume (get_uncached == 2'd0);
    if (!rst && put_valid && uncached_valid) assume (put_uncached == 2'd0);
  end

  // Count the waits of a Get, a PutM beat and an acknowledgement
  always_ff @(posedge clk) begin
    if (rst || !get_valid || get_ready) get_wait <= '0;
    else if (get_wait != 4'hf) get_wait <= get_wait + 1'b1;
    if (rst || !put_valid || put_ready) put_wait <= '0;
    else if (put_wait != 4'hf) put_wait <= put_wait + 1'b1;
    if (rst || !ack_valid || ack_ready) ack_wait <= '0;
    else if (ack_wait != 4'hf) ack_wait <= ack_wait + 1'b1;
  end

  always_comb begin
    if (!rst) begin
      a_get_wait : assert (get_wait < 4'(GET_BOUND));
      a_put_wait : assert (put_wait < 4'(PUT_BOUND));
      a_ack_wait : assert (ack_wait < 4'(ACK_BOUND));
    end
  end

endmodule

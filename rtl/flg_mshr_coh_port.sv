// MSHR coherence channels

module flg_mshr_coh_port
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT   = 16,
    localparam int EntryIdWidth = $clog2(MSHR_COUNT)
) (
    input logic clk,
    input logic rst,

    // Entry fields
    input logic [MSHR_COUNT-1:0][LINE_ADDR_WIDTH-1:0] entry_line,

    // Entry Gets and grant acknowledgements
    input  logic [MSHR_COUNT-1:0]                       get_request,
    input  logic [MSHR_COUNT-1:0][REQ_OPCODE_WIDTH-1:0] get_opcode,
    output logic [MSHR_COUNT-1:0]                       get_grant,
    input  logic [MSHR_COUNT-1:0]                       ack_request,
    output logic [MSHR_COUNT-1:0]                       ack_grant,
    output logic [MSHR_COUNT-1:0]                       ack_sent,

    // Responses for the entries and the writeback entries
    output logic [MSHR_COUNT-1:0] resp_mine,
    output logic                  put_ack_valid,
    output logic                  put_error,

    // PutM beats from the writeback entries
    input  logic                    put_valid,
    output logic                    put_ready,
    input  logic [COH_ID_WIDTH-1:0] put_id,
    input  logic [    PA_WIDTH-1:0] put_addr,
    input  logic                    put_beat,
    input  logic [  BEAT_WIDTH-1:0] put_data,

    // Uncached requests
    flg_uncached_req_if.arb uncached,

    // Snoop responses in snoop order
    input  logic                          snoop_resp_valid,
    output logic                          snoop_resp_ready,
    input  logic [SRESP_OPCODE_WIDTH-1:0] snoop_resp_opcode,
    input  logic [          PA_WIDTH-1:0] snoop_resp_addr,
    input  logic                          snoop_resp_beat,
    input  logic [        BEAT_WIDTH-1:0] snoop_resp_data,

    // Coherence request channel
    output logic                        creq_valid,
    input  logic                        creq_ready,
    output logic [REQ_OPCODE_WIDTH-1:0] creq_opcode,
    output logic [    COH_ID_WIDTH-1:0] creq_id,
    output logic [        PA_WIDTH-1:0] creq_addr,
    output logic                        creq_beat,
    output logic [      BEAT_WIDTH-1:0] creq_data,
    output logic [      BEAT_BYTES-1:0] creq_mask,

    // Coherence response channel, taken by the fill buffer
    input logic                         cresp_valid,
    input logic                         cresp_ready,
    input logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input logic [     COH_ID_WIDTH-1:0] cresp_id,
    input logic                         cresp_error,

    // Coherence snoop response channel
    output logic                          srsp_valid,
    input  logic                          srsp_ready,
    output logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    output logic [      COH_ID_WIDTH-1:0] srsp_id,
    output logic [          PA_WIDTH-1:0] srsp_addr,
    output logic                          srsp_beat,
    output logic [        BEAT_WIDTH-1:0] srsp_data
);

  logic                    get_pick_valid;
  logic [EntryIdWidth-1:0] get_pick;
  logic                    get_ready;
  logic                    ack_pick_valid;
  logic [EntryIdWidth-1:0] ack_pick;
  logic                    ack_ready;

  // Route responses
  always_comb begin
    logic accepted;
    logic data_or_grant;
    accepted = cresp_valid && cresp_ready;
    data_or_grant = (cresp_opcode == RESP_DATA_S) || (cresp_opcode == RESP_DATA_E) ||
        (cresp_opcode == RESP_DATA_M) || (cresp_opcode == RESP_UPGRADE);
    for (int m = 0; m < MSHR_COUNT; m++) begin
      resp_mine[m] = accepted && data_or_grant && (cresp_id == COH_ID_WIDTH'(m));
    end
    put_ack_valid = accepted && (cresp_opcode == RESP_PUT_ACK) &&
        (cresp_id >= COH_ID_WRITEBACK_BASE) && (cresp_id < COH_ID_UNCACHED);
  end

  assign put_error = put_ack_valid && cresp_error;

  // Pick one Get and one grant acknowledgement

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_get_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (get_request),
      .advance    (get_ready),
      .grant_valid(get_pick_valid),
      .grant_index(get_pick)
  );

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_ack_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (ack_request),
      .advance    (ack_ready),
      .grant_valid(ack_pick_valid),
      .grant_index(ack_pick)
  );

  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      get_grant[m] = get_ready && (get_pick == EntryIdWidth'(m));
      ack_grant[m] = ack_ready && (ack_pick == EntryIdWidth'(m));
      ack_sent[m] = srsp_valid && srsp_ready && (srsp_opcode == SRESP_GRANT_ACK) &&
          (srsp_id == COH_ID_WIDTH'(m));
    end
  end

  // Send Gets, PutMs, uncached requests, snoop responses and acknowledgements

  flg_coh_arb u_coh_arb (
      .clk           (clk),
      .rst           (rst),
      .get_valid     (get_pick_valid),
      .get_ready     (get_ready),
      .get_opcode    (get_opcode[get_pick]),
      .get_id        (COH_ID_WIDTH'(get_pick)),
      .get_addr      ({entry_line[get_pick], {LINE_OFFSET_WIDTH{1'b0}}}),
      .put_valid     (put_valid),
      .put_ready     (put_ready),
      .put_id        (put_id),
      .put_addr      (put_addr),
      .put_beat      (put_beat),
      .put_data      (put_data),
      .uncached_valid(uncached.valid),
      .uncached_ready(uncached.ready),
      .uncached_write(uncached.write),
      .uncached_addr (uncached.addr),
      .uncached_data (uncached.data),
      .uncached_mask (uncached.mask),
      .creq_valid    (creq_valid),
      .creq_ready    (creq_ready),
      .creq_opcode   (creq_opcode),
      .creq_id       (creq_id),
      .creq_addr     (creq_addr),
      .creq_beat     (creq_beat),
      .creq_data     (creq_data),
      .creq_mask     (creq_mask),
      .snoop_valid   (snoop_resp_valid),
      .snoop_ready   (snoop_resp_ready),
      .snoop_opcode  (snoop_resp_opcode),
      .snoop_addr    (snoop_resp_addr),
      .snoop_beat    (snoop_resp_beat),
      .snoop_data    (snoop_resp_data),
      .ack_valid     (ack_pick_valid),
      .ack_ready     (ack_ready),
      .ack_id        (COH_ID_WIDTH'(ack_pick)),
      .ack_addr      ({entry_line[ack_pick], {LINE_OFFSET_WIDTH{1'b0}}}),
      .srsp_valid    (srsp_valid),
      .srsp_ready    (srsp_ready),
      .srsp_opcode   (srsp_opcode),
      .srsp_id       (srsp_id),
      .srsp_addr     (srsp_addr),
      .srsp_beat     (srsp_beat),
      .srsp_data     (srsp_data)
  );

endmodule

// Coherence request and snoop response arbiter

module flg_coh_arb
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    // Gets from the MSHRs
    input  logic                        get_valid,
    output logic                        get_ready,
    input  logic [REQ_OPCODE_WIDTH-1:0] get_opcode,
    input  logic [    COH_ID_WIDTH-1:0] get_id,
    input  logic [        PA_WIDTH-1:0] get_addr,

    // PutM beats from the writeback entries
    input  logic                    put_valid,
    output logic                    put_ready,
    input  logic [COH_ID_WIDTH-1:0] put_id,
    input  logic [    PA_WIDTH-1:0] put_addr,
    input  logic                    put_beat,
    input  logic [  BEAT_WIDTH-1:0] put_data,

    // Uncached reads and writes
    input  logic                  uncached_valid,
    output logic                  uncached_ready,
    input  logic                  uncached_write,
    input  logic [  PA_WIDTH-1:0] uncached_addr,
    input  logic [BEAT_WIDTH-1:0] uncached_data,
    input  logic [BEAT_BYTES-1:0] uncached_mask,

    // Request channel
    output logic                        creq_valid,
    input  logic                        creq_ready,
    output logic [REQ_OPCODE_WIDTH-1:0] creq_opcode,
    output logic [    COH_ID_WIDTH-1:0] creq_id,
    output logic [        PA_WIDTH-1:0] creq_addr,
    output logic                        creq_beat,
    output logic [      BEAT_WIDTH-1:0] creq_data,
    output logic [      BEAT_BYTES-1:0] creq_mask,

    // Snoop responses in snoop order
    input  logic                          snoop_valid,
    output logic                          snoop_ready,
    input  logic [SRESP_OPCODE_WIDTH-1:0] snoop_opcode,
    input  logic [          PA_WIDTH-1:0] snoop_addr,
    input  logic                          snoop_beat,
    input  logic [        BEAT_WIDTH-1:0] snoop_data,

    // Grant acknowledgements
    input  logic                    ack_valid,
    output logic                    ack_ready,
    input  logic [COH_ID_WIDTH-1:0] ack_id,
    input  logic [    PA_WIDTH-1:0] ack_addr,

    // Snoop response channel
    output logic                          srsp_valid,
    input  logic                          srsp_ready,
    output logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    output logic [      COH_ID_WIDTH-1:0] srsp_id,
    output logic [          PA_WIDTH-1:0] srsp_addr,
    output logic                          srsp_beat,
    output logic [        BEAT_WIDTH-1:0] srsp_data
);

  logic request_full;
  logic request_load;
  logic put_open;
  logic prefer_put;
  logic choose_put;
  logic choose_get;
  logic choose_uncached;

  logic response_full;
  logic response_load;
  logic snoop_open;

  // Pick the next request
  // An uncached access goes first between messages. It has one request in
  // flight at most, so it cannot hold Gets and PutMs off.
  always_comb begin
    request_load = !request_full || creq_ready;
    choose_uncached = uncached_valid && !put_open;
    choose_put = put_valid && (put_open || (!choose_uncached && (prefer_put || !get_valid)));
    choose_get = get_valid && !put_open && !choose_put && !choose_uncached;
    put_ready = request_load && choose_put;
    get_ready = request_load && choose_get;
    uncached_ready = request_load && choose_uncached;
  end

  // Hold the request until the L2 takes it
  always_ff @(posedge clk) begin
    if (rst) begin
      request_full <= 1'b0;
      put_open <= 1'b0;
      prefer_put <= 1'b0;
    end else if (request_load) begin
      request_full <= put_ready || get_ready || uncached_ready;
      if (put_ready) begin
        put_open   <= !put_beat;
        prefer_put <= put_beat ? 1'b0 : prefer_put;
      end else if (get_ready) begin
        prefer_put <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_load && put_ready) begin
      creq_opcode <= REQ_PUT_M;
      creq_id <= put_id;
      creq_addr <= put_addr;
      creq_beat <= put_beat;
      creq_data <= put_data;
    end else if (request_load && get_ready) begin
      creq_opcode <= get_opcode;
      creq_id <= get_id;
      creq_addr <= get_addr;
      creq_beat <= 1'b0;
      creq_data <= '0;
    end else if (request_load && uncached_ready) begin
      creq_opcode <= uncached_write ? REQ_UNCACHED_WRITE : REQ_UNCACHED_READ;
      creq_id <= COH_ID_UNCACHED;
      creq_addr <= uncached_addr;
      creq_beat <= 1'b0;
      creq_data <= uncached_data;
    end
  end

  // Carry a byte mask only on uncached accesses
  always_ff @(posedge clk) begin
    if (request_load && (put_ready || get_ready)) creq_mask <= '0;
    else if (request_load && uncached_ready) creq_mask <= uncached_mask;
  end

  assign creq_valid = request_full && !rst;

  // Pick the next snoop response, ahead of acknowledgements
  always_comb begin
    response_load = !response_full || srsp_ready;
    snoop_ready = response_load && snoop_valid;
    ack_ready = response_load && ack_valid && !snoop_valid && !snoop_open;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      response_full <= 1'b0;
      snoop_open <= 1'b0;
    end else if (response_load) begin
      response_full <= snoop_ready || ack_ready;
      if (snoop_ready) begin
        snoop_open <= (snoop_opcode == SRESP_ACK_DATA) && !snoop_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (response_load && snoop_ready) begin
      srsp_opcode <= snoop_opcode;
      srsp_id <= '0;
      srsp_addr <= snoop_addr;
      srsp_beat <= snoop_beat;
      srsp_data <= snoop_data;
    end else if (response_load && ack_ready) begin
      srsp_opcode <= SRESP_GRANT_ACK;
      srsp_id <= ack_id;
      srsp_addr <= ack_addr;
      srsp_beat <= 1'b0;
      srsp_data <= '0;
    end
  end

  assign srsp_valid = response_full && !rst;

endmodule

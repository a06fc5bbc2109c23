// Uncached and I/O access unit

module flg_uncached
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SB_ENTRIES   = 16,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Units
    flg_uncached_load_if.unit  load,
    flg_uncached_store_if.unit store,
    flg_uncached_req_if.unit   req,

    // Response channel, watched for the uncached id
    input logic                         cresp_valid,
    input logic                         cresp_ready,
    input logic [     COH_ID_WIDTH-1:0] cresp_id,
    input logic [       BEAT_WIDTH-1:0] cresp_data,
    input logic                         cresp_error,
    // Only the id tells an uncached answer apart, so the opcode is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    /* verilator lint_on UNUSEDSIGNAL */

    // Load writebacks and flushes
    input logic [LOAD_PIPES-1:0]                   wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    input logic                                    flush_valid,
    input logic [LqIndexWidth:0]                   flush_lq_tail,

    output logic nonspec_busy,
    output logic evt_uncached,
    output logic evt_store_error
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int WordSelectWidth = $clog2(BEAT_BYTES / BYTES_PER_WORD);
  localparam int WordSelectLsb = $clog2(BYTES_PER_WORD);
  localparam int SbIndexWidth = $clog2(SB_ENTRIES);

  typedef enum logic [1:0] {
    UNC_IDLE,
    UNC_REQUEST,
    UNC_WAIT,
    UNC_HELD
  } unc_state_e;

  // A full LQ keeps its head a whole ring behind a flush to its tail
  function automatic logic discarded(input logic [LqPosWidth-1:0] pos);
    return position_flushed(flush_valid, QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
                            QUEUE_POS_MAX_WIDTH'(pos), LqIndexWidth);
  endfunction

  unc_state_e                       state_q;
  logic                             write_q;
  logic       [     LqPosWidth-1:0] lq_pos_q;
  logic       [   SbIndexWidth-1:0] sb_index_q;
  logic       [WordSelectWidth-1:0] word_select_q;
  logic       [       PA_WIDTH-1:0] addr_q;
  logic       [     BEAT_WIDTH-1:0] data_q;
  logic       [     BEAT_BYTES-1:0] mask_q;
  logic       [     WORD_WIDTH-1:0] word_q;
  logic                             word_valid_q;
  logic                             busy_q;
  logic                             load_done_q;
  logic                             load_error_q;
  logic                             store_done_q;
  logic                             store_error_q;
  logic                             sent_q;
  logic                             lost_q;
  logic                             accept_q;

  logic                             idle;
  logic                             take_store;
  logic                             take_load;
  logic                             load_live;
  logic                             response;
  logic                             load_written;
  logic                             load_lost;

  assign idle = state_q == UNC_IDLE;

  // Take the oldest uncached store first, then a load once no store is left
  assign take_store = !rst && idle && store.offer_valid;
  assign load_live = load.offer_valid && !discarded(load.offer_pos);
  assign take_load = !rst && idle && !store.offer_valid && load_live && store.quiet;

  // Watch for the answer and the load's writeback
  assign response = cresp_valid && cresp_ready && cresp_id == COH_ID_UNCACHED;

  always_comb begin
    load_written = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wb_valid[p] && wb_lq_index[p] == lq_pos_q[LqIndexWidth-1:0]) load_written = 1'b1;
    end
  end

  // A flush of a load that has sent its read breaks the core's contract, but
  // the unit still frees itself so that it cannot hang.
  always_ff @(posedge clk) begin
    if (rst || take_load) lost_q <= 1'b0;
    else if (busy_q && discarded(lq_pos_q)) lost_q <= 1'b1;
  end

  assign load_lost = lost_q || discarded(lq_pos_q);

  // Step the access
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= UNC_IDLE;
      busy_q  <= 1'b0;
    end else begin
      unique case (state_q)
        UNC_IDLE: begin
          if (take_store || take_load) state_q <= UNC_REQUEST;
          busy_q <= take_load;
        end
        UNC_REQUEST: if (req.ready) state_q <= UNC_WAIT;
        UNC_WAIT: begin
          if (response) begin
            state_q <= write_q ? UNC_IDLE : UNC_HELD;
            busy_q  <= !write_q;
          end
        end
        UNC_HELD: begin
          if (load_written || load_lost) begin
            state_q <= UNC_IDLE;
            busy_q  <= 1'b0;
          end
        end
        default: state_q <= UNC_IDLE;
      endcase
    end
  end

  // Build the request in its 32-byte block
  logic [       PA_WIDTH-1:0] offer_pa;
  logic [ BYTES_PER_WORD-1:0] offer_mask;
  logic [WordSelectWidth-1:0] offer_select;

  assign offer_pa = take_store ? store.offer_pa : load.offer_pa;
  assign offer_mask = take_store ? store.offer_byte_mask : load.offer_byte_mask;
  assign offer_select = offer_pa[WordSelectLsb+:WordSelectWidth];

  always_ff @(posedge clk) begin
    if (take_store || take_load) begin
      write_q <= take_store;
      addr_q <= offer_pa;
      word_select_q <= offer_select;
      mask_q <= BEAT_BYTES'(offer_mask) << (BYTES_PER_WORD * offer_select);
      data_q <= take_store ? BEAT_WIDTH'(store.offer_data) << (WORD_WIDTH * offer_select) : '0;
    end
    if (take_store) sb_index_q <= store.offer_index;
    if (take_load) lq_pos_q <= load.offer_pos;
  end

  assign req.valid = !rst && state_q == UNC_REQUEST;
  assign req.write = write_q;
  assign req.addr  = addr_q;
  assign req.data  = data_q;
  assign req.mask  = mask_q;

  // Keep the loaded word until the writeback
  always_ff @(posedge clk) begin
    if (rst) begin
      word_valid_q <= 1'b0;
    end else if (state_q == UNC_WAIT && response && !write_q) begin
      word_valid_q <= !cresp_error;
    end else if (state_q == UNC_HELD && (load_written || load_lost)) begin
      word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == UNC_WAIT && response && !write_q) begin
      word_q <= cresp_data[WORD_WIDTH*word_select_q+:WORD_WIDTH];
    end
  end

  // Acknowledge a taken store a cycle later. The store buffer keeps offering the same entry
  // until then, and the unit is no longer idle, so the offer is not taken twice.
  always_ff @(posedge clk) begin
    if (rst) accept_q <= 1'b0;
    else accept_q <= take_store;
  end

  assign store.accept = accept_q;

  // Report answers and events one cycle later
  always_ff @(posedge clk) begin
    if (rst) begin
      load_done_q   <= 1'b0;
      load_error_q  <= 1'b0;
      store_done_q  <= 1'b0;
      store_error_q <= 1'b0;
      sent_q        <= 1'b0;
    end else begin
      load_done_q   <= state_q == UNC_WAIT && response && !write_q;
      load_error_q  <= cresp_error;
      store_done_q  <= state_q == UNC_WAIT && response && write_q;
      store_error_q <= state_q == UNC_WAIT && response && write_q && cresp_error;
      sent_q        <= req.valid && req.ready;
    end
  end

  assign load.done_valid = load_done_q && !rst;
  assign load.done_lq_index = lq_pos_q[LqIndexWidth-1:0];
  assign load.done_error = load_error_q;
  assign load.data_valid = word_valid_q && !rst;
  assign load.data_lq_index = lq_pos_q[LqIndexWidth-1:0];
  assign load.data_word = word_q;

  assign store.done_valid = store_done_q && !rst;
  assign store.done_index = sb_index_q;

  assign nonspec_busy = busy_q && !rst;
  assign evt_uncached = sent_q;
  assign evt_store_error = store_error_q;

endmodule

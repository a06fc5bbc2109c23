// MSHR entry

module flg_mshr_entry
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    // Allocation
    input logic                         alloc_valid,
    input logic [  LINE_ADDR_WIDTH-1:0] alloc_line,
    input logic [        SET_WIDTH-1:0] alloc_set,
    input logic [PARTIAL_TAG_WIDTH-1:0] alloc_va_hash,
    input logic                         alloc_store,
    input logic                         alloc_oldest,
    input logic                         alloc_handover,

    // Status
    output logic                         busy,
    output logic [  LINE_ADDR_WIDTH-1:0] line,
    output logic [        SET_WIDTH-1:0] target_set,
    output logic [        WAY_WIDTH-1:0] target_way,
    output logic [PARTIAL_TAG_WIDTH-1:0] va_hash,
    output logic                         woken,
    output logic                         store,

    // Restart when the line changes state under the entry
    input logic                       touch_valid,
    input logic [LINE_ADDR_WIDTH-1:0] touch_line,

    // Tag probe
    output logic                 probe_request,
    input  logic                 probe_grant,
    input  logic                 probe_resp_valid,
    input  logic                 probe_resp_hit,
    input  logic [SET_WIDTH-1:0] probe_resp_set,
    input  logic [WAY_WIDTH-1:0] probe_resp_way,
    input  logic [          2:0] probe_resp_state,

    // Victim
    output logic                                 victim_request,
    output logic                                 victim_choose,
    output logic [                SET_WIDTH-1:0] victim_set,
    input  logic                                 victim_taken,
    input  logic [                WAY_WIDTH-1:0] victim_way,
    input  logic                                 victim_dirty,
    input  logic [$clog2(WRITEBACK_ENTRIES)-1:0] victim_writeback_id,

    // Writeback entries
    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_valid,
    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_read_done,
    input logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] writeback_line,

    // Line state write
    output logic       state_request,
    output logic [2:0] state_value,
    output logic       state_write_tag,
    output logic       state_write_state,
    output logic       state_lock_set,
    output logic       state_lock_clear,
    input  logic       state_grant,

    // Fill data write
    output logic fill_request,
    output logic fill_beat,
    output logic fill_second_ready,
    input  logic fill_grant,

    // Get request
    output logic                        get_request,
    output logic [REQ_OPCODE_WIDTH-1:0] get_opcode,
    input  logic                        get_grant,

    // Response beats for this entry
    input logic                         resp_valid,
    input logic [RESP_OPCODE_WIDTH-1:0] resp_opcode,
    input logic                         resp_beat,
    input logic                         resp_error,

    // Wake and store-buffer grant
    output logic wake_request,
    output logic wake_error,
    output logic wake_alias,
    input  logic wake_grant,

    // Allocation announcement
    output logic announce_request,
    input  logic announce_grant,

    // Hand-over answer
    output logic done_request,
    output logic done_present,
    input  logic done_grant,

    // Grant acknowledgement
    input  logic                       oldest_waits,
    input  logic                       used_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] used_line,
    output logic                       ack_pending,
    output logic                       ack_request,
    input  logic                       ack_grant,
    input  logic                       ack_sent
);

  localparam int HoldWidth = 7;
  localparam logic [HoldWidth-1:0] AckHoldLimit = 7'd63;
  localparam int WritebackIdWidth = $clog2(WRITEBACK_ENTRIES);

  // The oldest load stops waiting at the wake but still has to replay into the line, so its
  // hold lasts this many cycles past the wake
  localparam int UseWidth = 3;
  localparam logic [UseWidth-1:0] UseWindow = 3'd4;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_PROBE,
    STEP_PROBE_WAIT,
    STEP_VICTIM,
    STEP_MARK,
    STEP_REQUEST,
    STEP_RESPONSE,
    STEP_FILL,
    STEP_INSTALL,
    STEP_COMPLETE,
    STEP_UNLOCK,
    STEP_NOTIFY,
    STEP_COOL
  } step_e;

  step_e                              step;
  logic        [       SET_WIDTH-1:0] request_set;
  logic                               oldest;
  logic                               handover;
  logic                               probe_stale;
  logic                               victim_read_ahead;
  logic                               upgrade;
  logic                               writeback_wait;
  logic        [WritebackIdWidth-1:0] writeback_id;
  logic        [                 2:0] grant_state;
  logic                               error;
  logic                               alias_found;
  logic                               present_found;
  logic                               woken_sent;
  logic                               ack_granted;
  logic                               ack_done;
  logic                               second_arrived;
  logic                               second_beat;
  logic                               used_seen;
  logic                               oldest_seen;
  logic        [        UseWidth-1:0] since_wake;
  logic        [       HoldWidth-1:0] hold_count;
  logic                               announce_pending;

  logic                               touched;
  logic                               put_pending;
  logic                               probe_present;
  logic                               ack_hold;
  logic                               wake_finished;
  logic                               ack_finished;
  line_state_e                        response_state;

  // Decode conditions
  always_comb begin
    // A snoop or eviction of the line after the probe makes the probe answer stale
    touched = touch_valid && (touch_line == line);

    put_pending = 1'b0;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (writeback_valid[i] && (writeback_line[i] == line)) begin
        put_pending = 1'b1;
      end
    end

    probe_present = probe_resp_hit &&
        ((probe_resp_state == LINE_SHARED) || (probe_resp_state == LINE_EXCLUSIVE) ||
         (probe_resp_state == LINE_MODIFIED));

    case (resp_opcode)
      RESP_DATA_E: response_state = LINE_EXCLUSIVE;
      RESP_DATA_M, RESP_UPGRADE: response_state = LINE_MODIFIED;
      default: response_state = LINE_SHARED;
    endcase

    ack_hold = !error && (hold_count < AckHoldLimit) &&
        (oldest_waits || (oldest_seen && (since_wake != UseWindow)) ||
         (store && oldest && !used_seen));
    wake_finished = woken_sent || wake_grant;
    ack_finished = ack_done || ack_sent;
  end

  // Drive requests to the shared ports
  always_comb begin
    busy = (step != STEP_IDLE);
    woken = woken_sent;

    probe_request = (step == STEP_PROBE);
    // Read the victim set's tags and choose a way while the probe is out, and take it a step
    // after the answer
    victim_read_ahead = (step == STEP_PROBE) || (step == STEP_PROBE_WAIT);
    victim_request = (step == STEP_VICTIM) || victim_read_ahead;
    victim_choose = (step == STEP_VICTIM);
    victim_set = request_set;
    get_request = (step == STEP_REQUEST) && !put_pending && !writeback_wait;
    get_opcode = store ? REQ_GET_M : REQ_GET_S;
    fill_request = (step == STEP_FILL) && (!second_beat || second_arrived);

    state_request = 1'b0;
    state_value = LINE_INVALID;
    state_write_tag = 1'b0;
    state_write_state = 1'b0;
    state_lock_set = 1'b0;
    state_lock_clear = 1'b0;
    case (step)
      // Mark an S line fill-pending before its upgrade, so that it is neither victimized
      // nor read while the GetM is out
      STEP_MARK: begin
        state_request = 1'b1;
        state_value = LINE_FILLING;
        state_write_state = 1'b1;
      end
      STEP_INSTALL: begin
        state_request = 1'b1;
        state_write_state = 1'b1;
        if (error) begin
          state_value = LINE_INVALID;
        end else begin
          state_value = grant_state;
          state_write_tag = !upgrade;
          state_lock_set = 1'b1;
        end
      end
      STEP_UNLOCK: begin
        state_request = 1'b1;
        state_value = grant_state;
        state_lock_clear = 1'b1;
      end
      default: ;
    endcase

    wake_request = (((step == STEP_COMPLETE) && !woken_sent) ||
                    ((step == STEP_NOTIFY) && !touched)) && !announce_pending && !handover;
    wake_error = error;
    wake_alias = (step == STEP_NOTIFY) && alias_found;

    announce_request = announce_pending;
    done_request = handover && busy && (step != STEP_PROBE) && (step != STEP_PROBE_WAIT);
    done_present = present_found;
    ack_pending = (step == STEP_COMPLETE) && !ack_granted;
    ack_request = ack_pending && !ack_hold;
  end

  // Advance through the steps
  always_ff @(posedge clk) begin
    if (rst) begin
      step <= STEP_IDLE;
      handover <= 1'b0;
      announce_pending <= 1'b0;
      woken_sent <= 1'b0;
      ack_granted <= 1'b0;
      ack_done <= 1'b0;
      probe_stale <= 1'b0;
      writeback_wait <= 1'b0;
    end else begin
      case (step)
        STEP_IDLE: begin
          if (alloc_valid) begin
            step <= STEP_PROBE;
            handover <= alloc_handover;
            announce_pending <= 1'b1;
            woken_sent <= 1'b0;
            ack_granted <= 1'b0;
            ack_done <= 1'b0;
            probe_stale <= 1'b0;
            writeback_wait <= 1'b0;
          end
        end

        STEP_PROBE: begin
          if (probe_grant) begin
            step <= STEP_PROBE_WAIT;
          end
        end

        // Choose the victim a step after the answer
        STEP_PROBE_WAIT: begin
          if (probe_resp_valid) begin
            if (probe_stale || touched) begin
              step <= STEP_PROBE;
            end else if (probe_present && !store) begin
              step <= STEP_NOTIFY;
            end else if (probe_present && (probe_resp_state == LINE_SHARED)) begin
              step <= STEP_MARK;
            end else if (probe_present) begin
              step <= STEP_NOTIFY;
            end else begin
              step <= STEP_VICTIM;
            end
            probe_stale <= 1'b0;
          end else if (touched) begin
            probe_stale <= 1'b1;
          end
        end

        STEP_VICTIM: begin
          if (victim_taken) begin
            step <= STEP_REQUEST;
            writeback_wait <= victim_dirty;
          end else if (touched) begin
            step <= STEP_PROBE;
          end
        end

        STEP_MARK: begin
          // A victim take of the same way in this cycle wins, so start over
          if (touched) begin
            step <= STEP_PROBE;
          end else if (state_grant) begin
            step <= STEP_REQUEST;
          end
        end

        STEP_REQUEST: begin
          if (get_request && get_grant) begin
            step <= STEP_RESPONSE;
          end
        end

        // Write beat 0 while beat 1 is still on its way
        STEP_RESPONSE: begin
          if (resp_valid) begin
            if (resp_error || error) begin
              step <= (resp_opcode == RESP_UPGRADE) || resp_beat ? STEP_INSTALL : STEP_RESPONSE;
            end else if (resp_opcode == RESP_UPGRADE) begin
              step <= STEP_INSTALL;
            end else begin
              step <= STEP_FILL;
            end
          end
        end

        STEP_FILL: begin
          if (fill_grant && second_beat) begin
            step <= STEP_INSTALL;
          end
        end

        STEP_INSTALL: begin
          if (state_grant) begin
            step <= STEP_COMPLETE;
          end
        end

        // Wake the waiters and acknowledge the grant, in either order
        STEP_COMPLETE: begin
          if (wake_finished && ack_finished) begin
            step <= error ? STEP_COOL : STEP_UNLOCK;
          end
          if (wake_grant) begin
            woken_sent <= 1'b1;
          end
          if (ack_grant) begin
            ack_granted <= 1'b1;
          end
          if (ack_sent) begin
            ack_done <= 1'b1;
          end
        end

        STEP_UNLOCK: begin
          if (state_grant) begin
            step <= STEP_IDLE;
          end
        end

        STEP_NOTIFY: begin
          if (touched && store) begin
            step <= STEP_PROBE;
          end else if (wake_grant) begin
            step <= STEP_COOL;
            woken_sent <= 1'b1;
          end
        end

        // Stay busy one more cycle so that a reuse of this id falls outside the wake window
        STEP_COOL: step <= STEP_IDLE;

        default: step <= STEP_IDLE;
      endcase

      // Release the victim wait once its writeback entry holds the line
      if (writeback_wait &&
          (writeback_read_done[writeback_id] || !writeback_valid[writeback_id])) begin
        writeback_wait <= 1'b0;
      end

      if (announce_grant) begin
        announce_pending <= 1'b0;
      end
      if (done_grant) begin
        handover <= 1'b0;
      end
    end
  end

  // Capture entry fields
  always_ff @(posedge clk) begin
    if (alloc_valid && (step == STEP_IDLE)) begin
      line <= alloc_line;
      request_set <= alloc_set;
      target_set <= alloc_set;
      target_way <= '0;
      va_hash <= alloc_va_hash;
      store <= alloc_store;
      oldest <= alloc_oldest;
      upgrade <= 1'b0;
      error <= 1'b0;
      alias_found <= 1'b0;
      present_found <= 1'b0;
      second_beat <= 1'b0;
      second_arrived <= 1'b0;
      grant_state <= LINE_SHARED;
      writeback_id <= '0;
    end else begin
      if ((step == STEP_PROBE_WAIT) && probe_resp_valid && !probe_stale && !touched) begin
        target_set <= probe_present ? probe_resp_set : request_set;
        target_way <= probe_resp_way;
        alias_found <= probe_present && (probe_resp_set != request_set);
        present_found <= probe_present && (probe_resp_set == request_set);
        upgrade <= probe_present && (probe_resp_state == LINE_SHARED);
        grant_state <= probe_resp_state;
      end
      if ((step == STEP_VICTIM) && victim_taken) begin
        target_set <= request_set;
        target_way <= victim_way;
        upgrade <= 1'b0;
        writeback_id <= victim_writeback_id;
      end
      if (((step == STEP_RESPONSE) || (step == STEP_FILL)) && resp_valid) begin
        grant_state <= response_state;
        if (resp_beat) begin
          second_arrived <= 1'b1;
        end
        if (resp_error || ((resp_opcode == RESP_UPGRADE) && !upgrade)) begin
          error <= 1'b1;
        end
      end
      if ((step == STEP_FILL) && fill_grant) begin
        second_beat <= 1'b1;
      end
    end
  end

  assign fill_beat = second_beat;
  assign fill_second_ready = second_arrived;

  // Count the hold from the fill's write and note store-buffer use
  always_ff @(posedge clk) begin
    if (rst || (step == STEP_RESPONSE) || (step == STEP_FILL)) begin
      hold_count <= '0;
    end else if (((step == STEP_INSTALL) || (step == STEP_COMPLETE)) &&
                 (hold_count != AckHoldLimit)) begin
      hold_count <= hold_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || (step == STEP_INSTALL)) begin
      oldest_seen <= 1'b0;
      since_wake  <= '0;
    end else if (step == STEP_COMPLETE) begin
      if (oldest_waits && !woken_sent) begin
        oldest_seen <= 1'b1;
      end
      if (woken_sent && (since_wake != UseWindow)) begin
        since_wake <= since_wake + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || (alloc_valid && (step == STEP_IDLE))) begin
      used_seen <= 1'b0;
    end else if (busy && used_valid && (used_line == line)) begin
      used_seen <= 1'b1;
    end
  end

endmodule

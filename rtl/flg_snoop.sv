// Snoop processing

module flg_snoop
  import flg_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int          WbIdWidth   = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Snoop channel
    input  logic                          snp_valid,
    output logic                          snp_ready,
    input  logic [SNOOP_OPCODE_WIDTH-1:0] snp_opcode,
    input  logic [   LINE_ADDR_WIDTH-1:0] snp_line,
    output logic                          accepted,

    // Tag probe
    output logic                 probe_request,
    output logic [SET_WIDTH-1:0] probe_set,
    output logic [TAG_WIDTH-1:0] probe_ptag,
    input  logic                 probe_grant,
    input  logic                 probe_resp_valid,
    input  logic                 probe_resp_hit,
    input  logic [SET_WIDTH-1:0] probe_resp_set,
    input  logic [WAY_WIDTH-1:0] probe_resp_way,
    input  logic [          2:0] probe_resp_state,
    input  logic                 probe_resp_locked,

    // Line state write
    output logic                 state_request,
    output logic [SET_WIDTH-1:0] state_set,
    output logic [WAY_WIDTH-1:0] state_way,
    output logic [          2:0] state_value,
    input  logic                 state_grant,

    // Line read
    output logic                  read_request,
    output logic [ SET_WIDTH-1:0] read_set,
    output logic [ WAY_WIDTH-1:0] read_way,
    output logic                  read_beat,
    input  logic                  read_grant,
    input  logic                  read_resp_valid,
    input  logic                  read_resp_beat,
    input  logic [BEAT_WIDTH-1:0] read_resp_data,

    // Writeback entries
    input  logic [WRITEBACK_ENTRIES-1:0]                      writeback_valid,
    input  logic [WRITEBACK_ENTRIES-1:0]                      writeback_read_done,
    input  logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] writeback_line,
    output logic [        WbIdWidth-1:0]                      writeback_id,
    input  logic [   BEATS_PER_LINE-1:0][     BEAT_WIDTH-1:0] writeback_data,

    // Snoop response
    output logic                          resp_valid,
    input  logic                          resp_ready,
    output logic [SRESP_OPCODE_WIDTH-1:0] resp_opcode,
    output logic [          PA_WIDTH-1:0] resp_addr,
    output logic                          resp_beat,
    output logic [        BEAT_WIDTH-1:0] resp_data,

    // Line state changed, and whether the store buffer lost ownership
    output logic                       touch_valid,
    output logic [LINE_ADDR_WIDTH-1:0] touch_line,
    output logic                       lost_valid,

    // Victim takes and upgrade marks must wait
    output logic hold,

    // The head snoop found its line locked and retries
    output logic                       waiting,
    output logic [LINE_ADDR_WIDTH-1:0] waiting_line
);

  localparam int QueueIndexWidth = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int QueueCountWidth = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    SNOOP_IDLE,
    SNOOP_PROBE,
    SNOOP_PROBE_WAIT,
    SNOOP_STATE,
    SNOOP_READ,
    SNOOP_READ_WAIT,
    SNOOP_WRITEBACK_WAIT,
    SNOOP_RESPOND
  } snoop_step_e;

  logic        [       QUEUE_DEPTH-1:0][SNOOP_OPCODE_WIDTH-1:0] queue_opcode;
  logic        [       QUEUE_DEPTH-1:0][   LINE_ADDR_WIDTH-1:0] queue_line;
  logic        [   QueueIndexWidth-1:0]                         queue_head;
  logic        [   QueueIndexWidth-1:0]                         queue_tail;
  logic        [   QueueCountWidth-1:0]                         queue_count;
  logic                                                         push;
  logic                                                         pop;

  snoop_step_e                                                  step;
  logic        [SNOOP_OPCODE_WIDTH-1:0]                         opcode;
  logic        [   LINE_ADDR_WIDTH-1:0]                         line;
  logic        [         SET_WIDTH-1:0]                         hit_set;
  logic        [         WAY_WIDTH-1:0]                         hit_way;
  logic        [                   2:0]                         new_state;
  logic                                                         with_data;
  logic                                                         lose_ownership;
  logic                                                         read_second;
  logic        [    BEATS_PER_LINE-1:0]                         beat_present;
  logic        [    BEATS_PER_LINE-1:0][        BEAT_WIDTH-1:0] line_data;
  logic                                                         second_beat;

  logic                                                         present;
  logic                                                         writeback_match;
  logic        [         WbIdWidth-1:0]                         writeback_match_id;
  logic        [                   2:0]                         target_state;

  // Queue snoops in arrival order
  always_comb begin
    snp_ready = !rst && (queue_count != QueueCountWidth'(QUEUE_DEPTH));
    push = snp_valid && snp_ready;
    accepted = push;
    pop = (step == SNOOP_RESPOND) && resp_ready && (!with_data || second_beat);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        queue_tail <= (int'(queue_tail) == QUEUE_DEPTH - 1) ? '0 : queue_tail + 1'b1;
      end
      if (pop) begin
        queue_head <= (int'(queue_head) == QUEUE_DEPTH - 1) ? '0 : queue_head + 1'b1;
      end
      queue_count <= queue_count + QueueCountWidth'(push) - QueueCountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (push && (queue_tail == QueueIndexWidth'(i))) begin
        queue_opcode[i] <= snp_opcode;
        queue_line[i]   <= snp_line;
      end
    end
  end

  // Classify the probe answer
  always_comb begin
    present = probe_resp_hit &&
        ((probe_resp_state == LINE_SHARED) || (probe_resp_state == LINE_EXCLUSIVE) ||
         (probe_resp_state == LINE_MODIFIED));
    target_state = (opcode == SNOOP_INVALIDATE) ? LINE_INVALID : LINE_SHARED;

    writeback_match = 1'b0;
    writeback_match_id = '0;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (writeback_valid[i] && (writeback_line[i] == line) && !writeback_match) begin
        writeback_match = 1'b1;
        writeback_match_id = WbIdWidth'(i);
      end
    end
  end

  // Step through the head snoop
  always_ff @(posedge clk) begin
    if (rst) begin
      step <= SNOOP_IDLE;
      second_beat <= 1'b0;
      read_second <= 1'b0;
      beat_present <= '0;
      with_data <= 1'b0;
      lose_ownership <= 1'b0;
      waiting <= 1'b0;
    end else begin
      if (step == SNOOP_PROBE_WAIT && probe_resp_valid) begin
        waiting <= present && probe_resp_locked;
      end
      case (step)
        SNOOP_IDLE: begin
          if (queue_count != '0) begin
            step <= SNOOP_PROBE;
            opcode <= queue_opcode[queue_head];
            line <= queue_line[queue_head];
            second_beat <= 1'b0;
            read_second <= 1'b0;
            beat_present <= '0;
            with_data <= 1'b0;
          end
        end

        SNOOP_PROBE: begin
          if (probe_grant) begin
            step <= SNOOP_PROBE_WAIT;
          end
        end

        SNOOP_PROBE_WAIT: begin
          if (probe_resp_valid) begin
            hit_set <= probe_resp_set;
            hit_way <= probe_resp_way;
            new_state <= target_state;
            lose_ownership <= (opcode == SNOOP_INVALIDATE) ||
                (probe_resp_state == LINE_EXCLUSIVE) || (probe_resp_state == LINE_MODIFIED);
            with_data <= present && (probe_resp_state == LINE_MODIFIED);
            writeback_id <= writeback_match_id;
            if (present && probe_resp_locked) begin
              // Retry a locked line until its lock clears
              step <= SNOOP_PROBE;
            end else if (present && (probe_resp_state != target_state)) begin
              step <= SNOOP_STATE;
            end else if (present) begin
              step <= SNOOP_RESPOND;
            end else if (writeback_match) begin
              with_data <= 1'b1;
              step <= SNOOP_WRITEBACK_WAIT;
            end else begin
              step <= SNOOP_RESPOND;
            end
          end
        end

        SNOOP_STATE: begin
          if (state_grant) begin
            step <= with_data ? SNOOP_READ : SNOOP_RESPOND;
          end
        end

        SNOOP_READ: begin
          if (read_grant) begin
            read_second <= 1'b1;
            if (read_second) begin
              step <= SNOOP_READ_WAIT;
            end
          end
        end

        SNOOP_READ_WAIT: begin
          if (&beat_present) begin
            step <= SNOOP_RESPOND;
          end
        end

        SNOOP_WRITEBACK_WAIT: begin
          if (writeback_read_done[writeback_id]) begin
            step <= SNOOP_RESPOND;
          end
        end

        SNOOP_RESPOND: begin
          if (resp_ready) begin
            if (pop) begin
              step <= SNOOP_IDLE;
            end else begin
              second_beat <= 1'b1;
            end
          end
        end

        default: step <= SNOOP_IDLE;
      endcase

      if (read_resp_valid) begin
        beat_present[read_resp_beat] <= 1'b1;
      end
    end
  end

  // Capture line data
  always_ff @(posedge clk) begin
    // Copy a writeback entry's line, because the entry can be freed and reused after its Put
    // acknowledgement while this response still waits for the channel
    if ((step == SNOOP_WRITEBACK_WAIT) && writeback_read_done[writeback_id]) begin
      line_data <= writeback_data;
    end else begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        if (read_resp_valid && (read_resp_beat == b[0])) begin
          line_data[b] <= read_resp_data;
        end
      end
    end
  end

  // Drive the shared ports
  always_comb begin
    probe_request = (step == SNOOP_PROBE);
    probe_set = {1'b0, line[SET_WIDTH-2:0]};
    probe_ptag = line[LINE_ADDR_WIDTH-1:SET_WIDTH-1];

    state_request = (step == SNOOP_STATE);
    state_set = hit_set;
    state_way = hit_way;
    state_value = new_state;

    read_request = (step == SNOOP_READ);
    read_set = hit_set;
    read_way = hit_way;
    read_beat = read_second;

    resp_valid = (step == SNOOP_RESPOND);
    resp_opcode = with_data ? SRESP_ACK_DATA : SRESP_ACK;
    resp_addr = {line, {LINE_OFFSET_WIDTH{1'b0}}};
    resp_beat = second_beat;
    resp_data = with_data ? line_data[second_beat] : '0;

    touch_valid = (step == SNOOP_STATE) && state_grant;
    touch_line = line;
    lost_valid = touch_valid && lose_ownership;

    waiting_line = line;
    hold = (step == SNOOP_PROBE) || (step == SNOOP_PROBE_WAIT) || (step == SNOOP_STATE) ||
        (step == SNOOP_READ);
  end

endmodule

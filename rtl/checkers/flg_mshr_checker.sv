// Miss handling checker

module flg_mshr_checker
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT   = 16,
    localparam int EntryIdWidth = $clog2(MSHR_COUNT)
) (
    input logic clk,
    input logic rst,

    input logic                        creq_valid,
    input logic                        creq_ready,
    input logic [REQ_OPCODE_WIDTH-1:0] creq_opcode,
    input logic [    COH_ID_WIDTH-1:0] creq_id,
    input logic [        PA_WIDTH-1:0] creq_addr,
    input logic                        creq_beat,
    input logic [      BEAT_WIDTH-1:0] creq_data,

    input logic                         cresp_valid,
    input logic                         cresp_ready,
    input logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input logic [     COH_ID_WIDTH-1:0] cresp_id,
    input logic                         cresp_beat,

    input logic                       snp_valid,
    input logic                       snp_ready,
    input logic [LINE_ADDR_WIDTH-1:0] snp_line,

    input logic                          srsp_valid,
    input logic                          srsp_ready,
    input logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    input logic [      COH_ID_WIDTH-1:0] srsp_id,
    input logic [          PA_WIDTH-1:0] srsp_addr,
    input logic                          srsp_beat,
    input logic [        BEAT_WIDTH-1:0] srsp_data,

    input logic [MSHR_COUNT-1:0]                      entry_busy,
    input logic [MSHR_COUNT-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [MSHR_COUNT-1:0]                      ack_pending,
    input logic [MSHR_COUNT-1:0]                      ack_request,

    input logic                    fill_valid,
    input logic                    fill_ready,
    input logic                    fill_urgent,
    input logic                    fill_release,
    input logic [EntryIdWidth-1:0] fill_pick,
    input logic                    snoop_read_taken,

    input logic                          snoop_probe_resp,
    input logic                          probe_resp_hit,
    input logic [                   2:0] probe_resp_state,
    input logic                          probe_resp_locked,
    input logic                          snoop_resp_valid,
    input logic [SRESP_OPCODE_WIDTH-1:0] snoop_resp_opcode,

    input logic                       alloc_valid,
    input logic [  MSHR_ID_WIDTH-1:0] alloc_mshr_id,
    input logic [LINE_ADDR_WIDTH-1:0] alloc_line
);

  localparam int Ids = 32;
  localparam int SnoopTrack = 8;
  localparam int TrackIndexWidth = $clog2(SnoopTrack);
  localparam int HoldWidth = 8;
  localparam logic [HoldWidth-1:0] AckHoldBound = 8'd64;
  localparam logic [HoldWidth-1:0] GrantAckBound = 8'd128;
  localparam logic [HoldWidth-1:0] FillAckBound = 8'd64;
  localparam logic [HoldWidth-1:0] FillBeatBound = 8'd12;
  localparam logic [HoldWidth-1:0] UrgentLossBound = 8'd4;

  logic [            Ids-1:0]                      outstanding;
  logic [            Ids-1:0]                      grant_open;
  logic [     MSHR_COUNT-1:0][      HoldWidth-1:0] held_cycles;
  logic [     MSHR_COUNT-1:0][      HoldWidth-1:0] grant_cycles;
  logic [     MSHR_COUNT-1:0]                      fill_open;
  logic [     MSHR_COUNT-1:0][      HoldWidth-1:0] fill_cycles;
  logic [      HoldWidth-1:0]                      beat_wait;
  logic [      HoldWidth-1:0]                      urgent_lost;
  logic [     SnoopTrack-1:0][LINE_ADDR_WIDTH-1:0] snoop_line;
  logic [TrackIndexWidth-1:0]                      snoop_head;
  logic [TrackIndexWidth-1:0]                      snoop_tail;
  logic [  TrackIndexWidth:0]                      snoop_count;

  logic                                            request_done;
  logic                                            response_done;
  logic                                            grant_done;
  logic                                            srsp_stalled;
  logic                                            snoop_answered;
  logic                                            duplicate_line;

  // Decode completed messages
  always_comb begin
    request_done = creq_valid && creq_ready && ((creq_opcode != REQ_PUT_M) || creq_beat);
    response_done = cresp_valid && cresp_ready &&
        ((cresp_opcode == RESP_UPGRADE) || (cresp_opcode == RESP_PUT_ACK) ||
         (cresp_opcode == RESP_UNCACHED_DATA) || (cresp_opcode == RESP_UNCACHED_ACK) ||
         cresp_beat);
    grant_done = response_done && (cresp_opcode != RESP_PUT_ACK) &&
        (cresp_opcode != RESP_UNCACHED_DATA) && (cresp_opcode != RESP_UNCACHED_ACK);
    snoop_answered = srsp_valid && srsp_ready && (srsp_opcode != SRESP_GRANT_ACK) &&
        ((srsp_opcode == SRESP_ACK) || srsp_beat);
    srsp_stalled = srsp_valid && !srsp_ready;

    duplicate_line = 1'b0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      for (int j = i + 1; j < MSHR_COUNT; j++) begin
        if (entry_busy[i] && entry_busy[j] && (entry_line[i] == entry_line[j])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  // Track ids in use and grants awaiting acknowledgement
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
      grant_open  <= '0;
    end else begin
      if (request_done) begin
        outstanding[creq_id] <= 1'b1;
      end
      if (response_done) begin
        outstanding[cresp_id] <= 1'b0;
      end
      if (grant_done) begin
        grant_open[cresp_id] <= 1'b1;
      end
      if (srsp_valid && srsp_ready && (srsp_opcode == SRESP_GRANT_ACK)) begin
        grant_open[srsp_id] <= 1'b0;
      end
    end
  end

  // Count cycles an acknowledgement is held back
  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || !ack_pending[m] || ack_request[m]) begin
        held_cycles[m] <= '0;
      end else if (held_cycles[m] != '1) begin
        held_cycles[m] <= held_cycles[m] + 1'b1;
      end
    end
  end

  // Count cycles from a grant's last beat to its acknowledgement
  // A cycle in which the L2 holds srsp_ready low against an offered snoop response is not
  // counted, because the limit covers only the cycles that the block controls.
  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst) begin
        grant_cycles[m] <= '0;
      end else if (grant_done && (cresp_id == COH_ID_WIDTH'(m))) begin
        grant_cycles[m] <= HoldWidth'(1);
      end else if (!grant_open[m]) begin
        grant_cycles[m] <= '0;
      end else if (!srsp_stalled && (grant_cycles[m] != '1)) begin
        grant_cycles[m] <= grant_cycles[m] + 1'b1;
      end
    end
  end

  // Count cycles from a fill's write to the release of its acknowledgement
  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || ack_request[m]) begin
        fill_open[m]   <= 1'b0;
        fill_cycles[m] <= '0;
      end else if (fill_release && (fill_pick == EntryIdWidth'(m))) begin
        fill_open[m]   <= 1'b1;
        fill_cycles[m] <= HoldWidth'(1);
      end else if (fill_open[m] && (fill_cycles[m] != '1)) begin
        fill_cycles[m] <= fill_cycles[m] + 1'b1;
      end
    end
  end

  // Count a fill beat's wait for its banks, and the port's losses while urgent, leaving out
  // cycles in which a snoop read takes the banks of the beat's half
  always_ff @(posedge clk) begin
    if (rst || !fill_valid || fill_ready) begin
      beat_wait <= '0;
    end else if (!snoop_read_taken && (beat_wait != '1)) begin
      beat_wait <= beat_wait + 1'b1;
    end
    if (rst || !fill_valid) begin
      urgent_lost <= '0;
    end else if (fill_urgent && !fill_ready && !snoop_read_taken && (urgent_lost != '1)) begin
      urgent_lost <= urgent_lost + 1'b1;
    end
  end

  // Remember snoops in arrival order
  always_ff @(posedge clk) begin
    if (rst) begin
      snoop_head  <= '0;
      snoop_tail  <= '0;
      snoop_count <= '0;
    end else begin
      if (snp_valid && snp_ready) begin
        snoop_line[snoop_tail] <= snp_line;
        snoop_tail <= snoop_tail + 1'b1;
      end
      if (snoop_answered) begin
        snoop_head <= snoop_head + 1'b1;
      end
      snoop_count <= snoop_count + (TrackIndexWidth + 1)'(snp_valid && snp_ready) -
          (TrackIndexWidth + 1)'(snoop_answered);
    end
  end

  // Check reset behaviour
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !creq_valid && !srsp_valid && !cresp_ready && !snp_ready)
  else $error("flg_mshr: valid or ready output high in reset");

  // Check line ownership
  a_one_mshr_per_line :
  assert property (@(posedge clk) disable iff (rst) !duplicate_line)
  else $error("flg_mshr: two busy MSHRs hold one line");

  // Check request ids
  a_request_id_free :
  assert property (@(posedge clk) disable iff (rst)
      (creq_valid && creq_ready && ((creq_opcode != REQ_PUT_M) || !creq_beat)) |->
      !outstanding[creq_id] && !grant_open[creq_id])
  else $error("flg_mshr: request reuses id %0d while it is in use", creq_id);

  a_request_id_range :
  assert property (@(posedge clk) disable iff (rst)
      creq_valid |-> (((creq_opcode == REQ_GET_S) || (creq_opcode == REQ_GET_M)) ?
      (int'(creq_id) < MSHR_COUNT) : (creq_opcode == REQ_PUT_M) ?
      ((creq_id >= COH_ID_WRITEBACK_BASE) && (creq_id < COH_ID_UNCACHED)) :
      (creq_id == COH_ID_UNCACHED)))
  else $error("flg_mshr: request id %0d does not fit opcode %0d", creq_id, creq_opcode);

  a_get_from_busy_mshr :
  assert property (@(posedge clk) disable iff (rst)
      (creq_valid && ((creq_opcode == REQ_GET_S) || (creq_opcode == REQ_GET_M))) |->
      entry_busy[creq_id[EntryIdWidth-1:0]] &&
      (entry_line[creq_id[EntryIdWidth-1:0]] == creq_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]))
  else $error("flg_mshr: Get for a line that its MSHR does not hold");

  // Check allocation announcements
  a_announce_busy_mshr :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> (int'(alloc_mshr_id) < MSHR_COUNT) &&
      entry_busy[alloc_mshr_id[EntryIdWidth-1:0]] &&
      (entry_line[alloc_mshr_id[EntryIdWidth-1:0]] == alloc_line))
  else
    $error(
        "flg_mshr: allocation announced for MSHR %0d, which does not hold the line", alloc_mshr_id
    );

  // Check responses
  a_response_matches :
  assert property (@(posedge clk) disable iff (rst)
      (cresp_valid && cresp_ready) |-> outstanding[cresp_id])
  else $error("flg_mshr: response for id %0d with no request outstanding", cresp_id);

  a_grant_to_busy_mshr :
  assert property (@(posedge clk) disable iff (rst)
      grant_done |-> ((int'(cresp_id) < MSHR_COUNT) && entry_busy[cresp_id[EntryIdWidth-1:0]]))
  else $error("flg_mshr: grant for id %0d that is not a busy MSHR", cresp_id);

  // Check grant acknowledgements
  a_ack_has_grant :
  assert property (@(posedge clk) disable iff (rst)
      (srsp_valid && (srsp_opcode == SRESP_GRANT_ACK)) |-> grant_open[srsp_id])
  else $error("flg_mshr: grant acknowledgement for id %0d without a grant", srsp_id);

  a_mshr_frees_after_ack :
  assert property (@(posedge clk) disable iff (rst)
      (grant_open[MSHR_COUNT-1:0] & ~entry_busy) == '0)
  else $error("flg_mshr: MSHR freed before its grant was acknowledged");

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_hold
    a_ack_hold_bound :
    assert property (@(posedge clk) disable iff (rst) held_cycles[m] <= AckHoldBound)
    else $error("flg_mshr: MSHR %0d holds its acknowledgement past the bound", m);
  end

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_grant_ack
    a_grant_ack_bound :
    assert property (@(posedge clk) disable iff (rst)
        (grant_cycles[m] < GrantAckBound) || srsp_stalled || (srsp_valid && srsp_ready &&
        (srsp_opcode == SRESP_GRANT_ACK) && (srsp_id == COH_ID_WIDTH'(m))))
    else
      $error("flg_mshr: grant for MSHR %0d not acknowledged within 128 cycles of its last beat", m);
  end

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_fill_ack
    a_fill_ack_bound :
    assert property (@(posedge clk) disable iff (rst)
        !fill_open[m] || ack_request[m] || (fill_cycles[m] < FillAckBound))
    else $error("flg_mshr: MSHR %0d releases its acknowledgement past 64 cycles after its fill", m);
  end

  // Check the fill port's bound
  a_fill_beat_wait :
  assert property (@(posedge clk) disable iff (rst) beat_wait <= FillBeatBound)
  else $error("flg_mshr: fill beat waits more than 12 cycles for its banks");

  a_fill_urgent_losses :
  assert property (@(posedge clk) disable iff (rst) urgent_lost <= UrgentLossBound)
  else $error("flg_mshr: urgent fill port loses more than 4 cycles before it empties");

  // Check snoop responses
  // Remember what the head snoop's last probe found. The L1 keeps a line it found in E clean
  // until the snoop's state write, so the answer carries data exactly for a line found in M.
  logic snoop_found_clean;
  logic snoop_found_dirty;

  always_ff @(posedge clk) begin
    if (rst) begin
      snoop_found_clean <= 1'b0;
      snoop_found_dirty <= 1'b0;
    end else if (snoop_probe_resp) begin
      snoop_found_clean <= probe_resp_hit && !probe_resp_locked &&
          probe_resp_state inside {LINE_SHARED, LINE_EXCLUSIVE};
      snoop_found_dirty <= probe_resp_hit && !probe_resp_locked &&
          probe_resp_state == LINE_MODIFIED;
    end
  end

  a_snoop_clean_no_data :
  assert property (@(posedge clk) disable iff (rst)
      snoop_resp_valid && snoop_found_clean |-> snoop_resp_opcode == SRESP_ACK)
  else $error("flg_mshr: snoop of a line held in S or E answered with data");

  a_snoop_dirty_data :
  assert property (@(posedge clk) disable iff (rst)
      snoop_resp_valid && snoop_found_dirty |-> snoop_resp_opcode == SRESP_ACK_DATA)
  else $error("flg_mshr: snoop of a line held in M answered without data");

  a_snoop_response_expected :
  assert property (@(posedge clk) disable iff (rst)
      (srsp_valid && (srsp_opcode != SRESP_GRANT_ACK)) |-> (snoop_count != '0))
  else $error("flg_mshr: snoop response with no snoop pending");

  a_snoop_response_in_order :
  assert property (@(posedge clk) disable iff (rst)
      (srsp_valid && (srsp_opcode != SRESP_GRANT_ACK)) |->
      (srsp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] == snoop_line[snoop_head]))
  else $error("flg_mshr: snoop response out of order");

  a_snoop_data_beats_adjacent :
  assert property (@(posedge clk) disable iff (rst)
      (srsp_valid && srsp_ready && (srsp_opcode == SRESP_ACK_DATA) && !srsp_beat) |=>
      (!srsp_valid || ((srsp_opcode == SRESP_ACK_DATA) && srsp_beat)))
  else $error("flg_mshr: message between the beats of a snoop response");

  a_put_beats_adjacent :
  assert property (@(posedge clk) disable iff (rst)
      (creq_valid && creq_ready && (creq_opcode == REQ_PUT_M) && !creq_beat) |=>
      (!creq_valid || ((creq_opcode == REQ_PUT_M) && creq_beat && $stable(
      creq_id
  ))))
  else $error("flg_mshr: message between the beats of a PutM");

  // Check handshake stability
  a_request_stable :
  assert property (@(posedge clk) disable iff (rst)
      (creq_valid && !creq_ready) |=> (creq_valid && $stable(
      creq_opcode
  ) && $stable(
      creq_id
  ) && $stable(
      creq_addr
  ) && $stable(
      creq_beat
  ) && $stable(
      creq_data
  )))
  else $error("flg_mshr: request changed while stalled");

  a_snoop_response_stable :
  assert property (@(posedge clk) disable iff (rst)
      (srsp_valid && !srsp_ready) |=> (srsp_valid && $stable(
      srsp_opcode
  ) && $stable(
      srsp_id
  ) && $stable(
      srsp_addr
  ) && $stable(
      srsp_beat
  ) && $stable(
      srsp_data
  )))
  else $error("flg_mshr: snoop response changed while stalled");

endmodule

bind flg_mshr flg_mshr_checker #(
    .MSHR_COUNT(MSHR_COUNT)
) u_flg_mshr_checker (
    .clk              (clk),
    .rst              (rst),
    .creq_valid       (creq_valid),
    .creq_ready       (creq_ready),
    .creq_opcode      (creq_opcode),
    .creq_id          (creq_id),
    .creq_addr        (creq_addr),
    .creq_beat        (creq_beat),
    .creq_data        (creq_data),
    .cresp_valid      (cresp_valid),
    .cresp_ready      (cresp_ready),
    .cresp_opcode     (cresp_opcode),
    .cresp_id         (cresp_id),
    .cresp_beat       (cresp_beat),
    .snp_valid        (snp_valid),
    .snp_ready        (snp_ready),
    .snp_line         (snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]),
    .srsp_valid       (srsp_valid),
    .srsp_ready       (srsp_ready),
    .srsp_opcode      (srsp_opcode),
    .srsp_id          (srsp_id),
    .srsp_addr        (srsp_addr),
    .srsp_beat        (srsp_beat),
    .srsp_data        (srsp_data),
    .entry_busy       (entry_busy),
    .entry_line       (entry_line),
    .ack_pending      (ack_pending),
    .ack_request      (ack_request),
    .fill_valid       (dc.fill_valid),
    .fill_ready       (dc.fill_ready),
    .fill_urgent      (dc.fill_urgent),
    .fill_release     (fill_release),
    .fill_pick        (fill_pick),
    .snoop_read_taken (snoop_read_grant && snoop_read_beat == dc.fill_beat),
    .snoop_probe_resp (snoop_probe_resp),
    .probe_resp_hit   (dc.probe_resp_hit),
    .probe_resp_state (dc.probe_resp_state),
    .probe_resp_locked(dc.probe_resp_locked),
    .snoop_resp_valid (snoop_resp_valid),
    .snoop_resp_opcode(snoop_resp_opcode),
    .alloc_valid      (wake.alloc_valid),
    .alloc_mshr_id    (wake.alloc_mshr_id),
    .alloc_line       (wake.alloc_line)
);

bind flg_mshr_entry flg_hold_checker #(
    .NAME   ("flg_mshr_entry request"),
    .ENTRIES(1),
    .WIDTH  (LINE_ADDR_WIDTH + SET_WIDTH + PARTIAL_TAG_WIDTH)
) u_request_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (alloc_valid && step == STEP_IDLE),
    .payload({line, request_set, va_hash})
);

bind flg_fill_buffer flg_hold_checker #(
    .NAME   ("flg_fill_buffer data"),
    .ENTRIES(SLOTS),
    .WIDTH  (BEATS_PER_LINE * BEAT_WIDTH)
) u_data_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (slot_write),
    .payload(slot_data)
);

bind flg_writeback flg_hold_checker #(
    .NAME   ("flg_writeback line"),
    .ENTRIES(WRITEBACK_ENTRIES),
    .WIDTH  (LINE_ADDR_WIDTH)
) u_line_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (field_enable),
    .payload(entry_line)
);

bind flg_writeback flg_hold_checker #(
    .NAME   ("flg_writeback data"),
    .ENTRIES(WRITEBACK_ENTRIES),
    .WIDTH  (BEATS_PER_LINE * BEAT_WIDTH)
) u_data_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (data_enable),
    .payload(entry_data)
);

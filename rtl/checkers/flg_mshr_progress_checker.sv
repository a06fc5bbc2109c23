// MSHR entry progress checker

module flg_mshr_progress_checker
  import flg_pkg::*;
#(
    localparam int WritebackIdWidth = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [                3:0] step,
    input logic                       busy,
    input logic                       alloc_valid,
    input logic [LINE_ADDR_WIDTH-1:0] line,
    input logic                       touch_valid,
    input logic [LINE_ADDR_WIDTH-1:0] touch_line,

    input logic [8:0] port_request,
    input logic [8:0] port_grant,
    input logic       probe_grant,
    input logic       probe_resp_valid,
    input logic       get_fire,
    input logic       resp_valid,
    input logic       resp_data,
    input logic       resp_beat,
    input logic       ack_grant,
    input logic       ack_sent,

    input logic                                              victim_taken,
    input logic                                              victim_dirty,
    input logic [ WritebackIdWidth-1:0]                      victim_writeback_id,
    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_valid,
    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_read_done,
    input logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] writeback_line
);

  // Cycles of its own an entry may spend in one step, and steps in one allocation with at
  // most one change of its line underneath it
  localparam int StepBound = 64;
  localparam int StepChanges = 13;

  // Note the waits on other units and the L2
  logic                        probe_out;
  logic                        l2_busy;
  logic                        ack_out;
  logic                        victim_wait;
  logic [WritebackIdWidth-1:0] victim_id;
  logic                        put_pending;
  logic                        outside_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      probe_out   <= 1'b0;
      l2_busy     <= 1'b0;
      ack_out     <= 1'b0;
      victim_wait <= 1'b0;
    end else begin
      if (probe_resp_valid) probe_out <= 1'b0;
      else if (probe_grant) probe_out <= 1'b1;
      if (get_fire) l2_busy <= 1'b1;
      else if (resp_valid) l2_busy <= resp_data && !resp_beat;
      if (ack_sent) ack_out <= 1'b0;
      else if (ack_grant) ack_out <= 1'b1;
      if (victim_taken && victim_dirty) victim_wait <= 1'b1;
      else if (writeback_read_done[victim_id] || !writeback_valid[victim_id]) victim_wait <= 1'b0;
    end
    if (victim_taken && victim_dirty) victim_id <= victim_writeback_id;
  end

  always_comb begin
    put_pending = 1'b0;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++)
    if (writeback_valid[i] && writeback_line[i] == line) put_pending = 1'b1;
    outside_wait = |(port_request & ~port_grant) || probe_out || l2_busy || ack_out ||
        (busy && put_pending) || victim_wait;
  end

  // Count the entry's own cycles in its step, its steps and the changes of its line
  logic [3:0] step_q;
  logic [7:0] step_count;
  logic [4:0] step_changes;
  logic [3:0] touch_count;

  always_ff @(posedge clk) begin
    step_q <= step;
    if (rst || !busy || step != step_q) step_count <= '0;
    else if (!outside_wait && step_count != 8'hff) step_count <= step_count + 1'b1;
    if (rst || !busy) step_changes <= '0;
    else if (step != step_q && step_changes != 5'h1f) step_changes <= step_changes + 1'b1;
    if (rst || (alloc_valid && !busy)) touch_count <= '0;
    else if (busy && touch_valid && touch_line == line && touch_count != 4'hf)
      touch_count <= touch_count + 1'b1;
  end

  a_step_leaves :
  assert property (@(posedge clk) disable iff (rst) step_count < 8'(StepBound))
  else $error("MSHR entry stayed %0d cycles of its own in step %0d", StepBound, step);

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (rst)
      touch_count <= 4'd1 |-> step_changes < 5'(StepChanges))
  else $error("MSHR entry took %0d steps in one allocation", StepChanges);

endmodule

bind flg_mshr_entry flg_mshr_progress_checker u_progress_checker (
    .clk(clk),
    .rst(rst),
    .step(step),
    .busy(busy),
    .alloc_valid(alloc_valid),
    .line(line),
    .touch_valid(touch_valid),
    .touch_line(touch_line),
    .port_request({
      probe_request,
      victim_choose,
      state_request,
      fill_request,
      get_request,
      wake_request,
      announce_request,
      done_request,
      ack_request
    }),
    .port_grant({
      probe_grant,
      victim_taken,
      state_grant,
      fill_grant,
      get_grant,
      wake_grant,
      announce_grant,
      done_grant,
      ack_grant
    }),
    .probe_grant(probe_grant),
    .probe_resp_valid(probe_resp_valid),
    .get_fire(get_request && get_grant),
    .resp_valid(resp_valid),
    .resp_data          (resp_opcode == RESP_DATA_S || resp_opcode == RESP_DATA_E ||
                         resp_opcode == RESP_DATA_M),
    .resp_beat(resp_beat),
    .ack_grant(ack_grant),
    .ack_sent(ack_sent),
    .victim_taken(victim_taken),
    .victim_dirty(victim_dirty),
    .victim_writeback_id(victim_writeback_id),
    .writeback_valid(writeback_valid),
    .writeback_read_done(writeback_read_done),
    .writeback_line(writeback_line)
);

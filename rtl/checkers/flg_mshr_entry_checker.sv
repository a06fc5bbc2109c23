// MSHR entry checker

module flg_mshr_entry_checker (
    input logic       clk,
    input logic       rst,
    input logic       busy,
    input logic       woken,
    input logic       wake_grant,
    input logic [3:0] step,
    input logic       step_restart,
    input logic       outside_wait
);

  // Once its wake has gone out, an entry reports it until it frees, so no load can join it
  // and then wait for a wake that never comes
  logic wake_seen;

  always_ff @(posedge clk) begin
    if (rst || !busy) wake_seen <= 1'b0;
    else if (wake_grant) wake_seen <= 1'b1;
  end

  a_woken_until_free :
  assert property (@(posedge clk) disable iff (rst) busy && wake_seen |-> woken)
  else $error("MSHR entry stopped reporting its wake before it freed");

  // Count the cycles of its own that the entry spends in a step, apart from cycles in which it
  // waits for a port, the L1, the L2, a writeback entry or a change of its line, and the steps
  // taken since the allocation or the last restart at the tag probe
  localparam logic [3:0] StepComplete = 4'd9;
  localparam int OwnBound = 4;
  localparam int HoldBound = 64;
  localparam int StepBound = 12;

  logic [3:0] step_q;
  logic [6:0] own_cycles;
  logic [4:0] steps;

  always_ff @(posedge clk) begin
    step_q <= step;
    if (rst || !busy || step != step_q) own_cycles <= '0;
    else if (!outside_wait && own_cycles != 7'h7f) own_cycles <= own_cycles + 1'b1;
    if (rst || !busy || step_restart) steps <= '0;
    else if (step != step_q && steps != 5'h1f) steps <= steps + 1'b1;
  end

  a_step_own :
  assert property (@(posedge clk) disable iff (rst)
      step_q != StepComplete |-> own_cycles < 7'(OwnBound))
  else $error("MSHR entry spent %0d cycles of its own in step %0d", own_cycles, step_q);

  a_complete_own :
  assert property (@(posedge clk) disable iff (rst) own_cycles < 7'(HoldBound))
  else $error("MSHR entry spent %0d cycles of its own completing", own_cycles);

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (rst) steps < 5'(StepBound))
  else $error("MSHR entry took %0d steps without a restart", steps);

endmodule

bind flg_mshr_entry flg_mshr_entry_checker u_entry_checker (
    .clk(clk),
    .rst(rst),
    .busy(busy),
    .woken(woken),
    .wake_grant(wake_grant),
    .step(step),
    .step_restart(step != STEP_PROBE && step != STEP_IDLE && touched),
    .outside_wait((probe_request && !probe_grant) || (victim_choose && !victim_taken) ||
                  (state_request && !state_grant) || (fill_request && !fill_grant) ||
                  (get_request && !get_grant) || (wake_request && !wake_grant) ||
                  (announce_request && !announce_grant) || (done_request && !done_grant) ||
                  (ack_request && !ack_grant) || step == STEP_PROBE_WAIT ||
                  step == STEP_RESPONSE || (step == STEP_FILL && second_beat && !second_arrived) ||
                  (ack_granted && !ack_done) || put_pending || writeback_wait || touched)
);

// Load queue entry status

module flg_lq_status
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter type entry_control_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input entry_control_t [  LQ_ENTRIES-1:0]                      control_q,
    input logic           [  LQ_ENTRIES-1:0]                      entry_split,
    input logic           [  LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_first_line,
    input logic           [  LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_second_line,
    input logic           [  LQ_ENTRIES-1:0][   ROB_ID_WIDTH-1:0] entry_rob_id,
    input logic           [LqIndexWidth-1:0]                      head,
    input logic           [ROB_ID_WIDTH-1:0]                      oldest_rob_id,
    input logic                                                   flush_valid,

    // Replay selection
    output logic [LQ_ENTRIES-1:0] entry_ready,
    output logic [LQ_ENTRIES-1:0] entry_in_pipe,
    output logic [LQ_ENTRIES-1:0] entry_starved,
    output logic [LQ_ENTRIES-1:0] entry_slow,
    output logic                  head_rob_oldest,

    // Hand-over
    output logic [   LQ_ENTRIES-1:0]                      waiting_mshr,
    output logic [   LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    output logic [   LQ_ENTRIES-1:0]                      entry_alias_flip,
    output logic                                          oldest_waiting_fill,
    output logic [MSHR_ID_WIDTH-1:0]                      oldest_mshr_id,

    // State summaries for the checker
    output logic [LQ_ENTRIES-1:0] entry_free,
    output logic [LQ_ENTRIES-1:0] entry_waiting,
    output logic [LQ_ENTRIES-1:0] entry_in_flight,
    output logic [LQ_ENTRIES-1:0] entry_done,
    output logic [LQ_ENTRIES-1:0] entry_handover,
    output logic [LQ_ENTRIES-1:0] entry_uncached,
    output logic [LQ_ENTRIES-1:0] entry_fault
);

  localparam int ReplayCountWidth = $clog2(REPLAY_STARVE_LIMIT + 2);

  // Select replays
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_slow[i]    = entry_split[i] && control_q[i].split_slow;
      entry_ready[i]   = control_q[i].state == ENTRY_READY;
      entry_in_pipe[i] = control_q[i].state == ENTRY_PIPE;
      entry_starved[i] = control_q[i].replay_count > ReplayCountWidth'(REPLAY_STARVE_LIMIT);
    end
  end

  assign head_rob_oldest = entry_rob_id[head] == oldest_rob_id;

  // Offer the oldest load without an MSHR
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      waiting_mshr[i] = control_q[i].state == ENTRY_WAIT
          && control_q[i].wait_for.cause == WAIT_MSHR;
      entry_line[i] = control_q[i].wait_second ? entry_second_line[i] : entry_first_line[i];
      entry_alias_flip[i] = control_q[i].wait_second ? control_q[i].alias_flip2 :
          control_q[i].alias_flip;
    end
  end

  // Report the ROB-oldest load waiting on an MSHR
  assign oldest_waiting_fill = !flush_valid && head_rob_oldest
      && control_q[head].state == ENTRY_WAIT
      && control_q[head].wait_for.cause == WAIT_FILL;
  assign oldest_mshr_id = control_q[head].wait_for.id;

  // Summarize entry states for the checker
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_free[i] = control_q[i].state == ENTRY_FREE;
      entry_waiting[i] = control_q[i].state == ENTRY_WAIT || control_q[i].state == ENTRY_READY;
      entry_in_flight[i] = control_q[i].state == ENTRY_ISSUE || control_q[i].state == ENTRY_PIPE;
      entry_done[i] = control_q[i].state == ENTRY_DONE;
      entry_handover[i] = control_q[i].state == ENTRY_WAIT
          && control_q[i].wait_for.cause == WAIT_HANDOVER;
      entry_uncached[i] = control_q[i].state == ENTRY_WAIT
          && control_q[i].wait_for.cause == WAIT_UNCACHED;
      entry_fault[i] = control_q[i].fault;
    end
  end

endmodule

// Load queue reads for one load pipe

module flg_lq_pipe_read
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_static_t = logic,
    parameter type entry_control_t = logic,
    parameter type entry_result_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_static_t  [LQ_ENTRIES-1:0] static_q,
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    input entry_result_t  [LQ_ENTRIES-1:0] result_q,

    // Replay claimed for the next cycle, and the load presented now
    input logic                    claim_valid,
    input logic [LqIndexWidth-1:0] replay_index,

    // AG stage
    input  logic [LqIndexWidth-1:0] ag_lq_index,
    output logic                    ag_lq_wrap,
    output logic [  SIZE_WIDTH-1:0] ag_size,
    output logic                    ag_unsigned,
    output logic [  DEST_WIDTH-1:0] ag_dest,
    output logic [ROB_ID_WIDTH-1:0] ag_rob_id,
    output logic [  SqPosWidth-1:0] ag_sq_tail,
    output logic                    ag_atomic,

    // Replayed load
    output logic [VA_WIDTH-1:0] replay_va,
    output logic                replay_alias_flip,
    output logic                replay_fault,
    output logic                replay_alias_flip2,
    output logic                replay_split_clean,
    output logic                replay_fault_second,
    output logic                replay_split_slow
);

  logic replay_shown_q;

  // Only the fields that the pipe needs are read from the selected entry
  // verilator lint_off UNUSEDSIGNAL
  entry_static_t ag_static;
  // verilator lint_on UNUSEDSIGNAL

  // Read the entry fields for AG
  // A pipe in its replay cycle reads the presented entry, whose index comes
  // from a register, so the core's late issue index reaches the read alone.
  always_ff @(posedge clk) begin
    if (rst) replay_shown_q <= 1'b0;
    else replay_shown_q <= claim_valid;
  end

  always_comb begin
    if (replay_shown_q) begin
      ag_static  = static_q[replay_index];
      ag_lq_wrap = control_q[replay_index].wrap;
    end else begin
      ag_static  = static_q[ag_lq_index];
      ag_lq_wrap = control_q[ag_lq_index].wrap;
    end
  end

  assign ag_size = ag_static.size;
  assign ag_unsigned = ag_static.is_unsigned;
  assign ag_dest = ag_static.dest;
  assign ag_rob_id = ag_static.rob_id;
  assign ag_sq_tail = ag_static.sq_tail;
  assign ag_atomic = mem_kind_e'(ag_static.kind) == KIND_LR;

  // Read the replayed load's address and flags
  assign replay_va = result_q[replay_index].va;
  assign replay_alias_flip = control_q[replay_index].alias_flip;
  assign replay_fault = control_q[replay_index].fault;
  assign replay_alias_flip2 = control_q[replay_index].alias_flip2;
  assign replay_split_clean = control_q[replay_index].split_clean;
  assign replay_fault_second = control_q[replay_index].wait_second;
  assign replay_split_slow = control_q[replay_index].split_slow;

endmodule

// Load queue entry control state

module flg_lq_control
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter type entry_control_t = logic
) (
    input logic clk,
    input logic rst,

    // Replay and ordering state
    input  entry_control_t [LQ_ENTRIES-1:0] control_next,
    input  logic           [LQ_ENTRIES-1:0] control_enable,
    output entry_control_t [LQ_ENTRIES-1:0] control_q,

    // Atomic fault causes
    input  logic [ LQ_ENTRIES-1:0]                  atomic_resolved_hit,
    input  logic [CAUSE_WIDTH-1:0]                  atomic_resolved_cause,
    input  logic [ LOAD_PIPES-1:0][ LQ_ENTRIES-1:0] wb_hit,
    input  logic [ LOAD_PIPES-1:0]                  wb_atomic_fault,
    input  logic [ LOAD_PIPES-1:0][CAUSE_WIDTH-1:0] wb_cause,
    output logic [ LQ_ENTRIES-1:0][CAUSE_WIDTH-1:0] atomic_cause_q
);

  // Update the entries under their enables
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (rst) begin
        control_q[i] <= '0;
      end else if (control_enable[i]) begin
        control_q[i] <= control_next[i];
      end
    end
  end

  // Keep the cause of an atomic's fault
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (atomic_resolved_hit[i]) begin
        atomic_cause_q[i] <= atomic_resolved_cause;
      end else if (wb_hit[1][i] && wb_atomic_fault[1]) begin
        atomic_cause_q[i] <= wb_cause[1];
      end else if (wb_hit[0][i] && wb_atomic_fault[0]) begin
        atomic_cause_q[i] <= wb_cause[0];
      end
    end
  end

endmodule

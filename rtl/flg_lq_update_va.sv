// Load queue address write

module flg_lq_update_va
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72
) (
    input logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] wb_va,
    input logic [LQ_ENTRIES-1:0] pipe1_hit,
    input logic [LQ_ENTRIES-1:0] result_from_atomic,
    input logic [VA_WIDTH-1:0] atomic_resolved_va,
    output logic [LQ_ENTRIES-1:0][VA_WIDTH-1:0] va_next
);

  // Take the address of the pipe that names the entry, or the atomic's
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      va_next[i] = pipe1_hit[i] ? wb_va[1] : wb_va[0];
      if (result_from_atomic[i]) begin
        va_next[i] = atomic_resolved_va;
      end
    end
  end

endmodule

// Load queue line comparators

module flg_lq_line_match
  import flg_pkg::*;
#(
    parameter int SLOTS = 144,
    parameter int QUERIES = 2,
    parameter int LINE_WIDTH = LINE_ADDR_WIDTH
) (
    input  logic [  SLOTS-1:0][LINE_WIDTH-1:0] slot_line,
    input  logic [QUERIES-1:0][LINE_WIDTH-1:0] query_line,
    output logic [QUERIES-1:0][     SLOTS-1:0] match
);

  // Compare every slot with every query
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int s = 0; s < SLOTS; s++) begin
        match[q][s] = slot_line[s] == query_line[q];
      end
    end
  end

endmodule

// Forwarding physical match

module flg_stlf_match
  import flg_pkg::*;
#(
    parameter int SQ_ENTRIES = 48,
    parameter int SB_ENTRIES = 16
) (
    // Store parts older than the load, with their pages
    input logic [SQ_ENTRIES-1:0]                sq_valid,
    input logic [SQ_ENTRIES-1:0][PPN_WIDTH-1:0] sq_ppn,
    input logic [SQ_ENTRIES-1:0]                sq_valid2,
    input logic [SQ_ENTRIES-1:0][PPN_WIDTH-1:0] sq_ppn2,

    // Store buffer lines
    input logic [SB_ENTRIES-1:0]                      sb_valid,
    input logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,

    // Load in the DATA stage
    input logic [      PPN_WIDTH-1:0] load_ppn,
    input logic [LINE_ADDR_WIDTH-1:0] load_line,

    output logic [SQ_ENTRIES-1:0] sq_match,
    output logic [SQ_ENTRIES-1:0] sq_match2,
    output logic [SB_ENTRIES-1:0] sb_match
);

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      sq_match[entry]  = sq_valid[entry] && sq_ppn[entry] == load_ppn;
      sq_match2[entry] = sq_valid2[entry] && sq_ppn2[entry] == load_ppn;
    end
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    sb_match[entry] = sb_valid[entry] && sb_line[entry] == load_line;
  end

endmodule

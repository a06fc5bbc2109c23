// Store buffer L1 and miss-handling answers

module flg_sb_answers
  import flg_pkg::*;
(
    // L1
    input logic                  probe_ready,
    input logic                  probe_resp_valid,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  write_ready,
    input logic                  merge_ready,
    input logic                  merge_resp_valid,
    input logic [WORD_WIDTH-1:0] merge_resp_data,

    // Miss handling
    input logic                       getm_ready,
    input logic                       grant_valid,
    input logic [LINE_ADDR_WIDTH-1:0] grant_line,
    input logic [      SET_WIDTH-1:0] grant_set,
    input logic [      WAY_WIDTH-1:0] grant_way,
    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,

    flg_dc_store_if dc,
    flg_sb_coh_if   coh
);

  // Grant errors and snoop waits are left to simulation
  assign dc.probe_ready      = probe_ready;
  assign dc.probe_resp_valid = probe_resp_valid;
  assign dc.probe_resp_hit   = probe_resp_hit;
  assign dc.probe_resp_set   = probe_resp_set;
  assign dc.probe_resp_way   = probe_resp_way;
  assign dc.probe_resp_state = probe_resp_state;
  assign dc.write_ready      = write_ready;
  assign dc.merge_ready      = merge_ready;
  assign dc.merge_resp_valid = merge_resp_valid;
  assign dc.merge_resp_data  = merge_resp_data;
  assign coh.getm_ready      = getm_ready;
  assign coh.grant_valid     = grant_valid;
  assign coh.grant_line      = grant_line;
  assign coh.grant_set       = grant_set;
  assign coh.grant_way       = grant_way;
  assign coh.grant_error     = 1'b0;
  assign coh.lost_valid      = lost_valid;
  assign coh.lost_snoop      = lost_snoop;
  assign coh.lost_line       = lost_line;
  assign coh.put_error       = 1'b0;
  assign coh.snoop_waiting   = 1'b0;
  assign coh.snoop_line      = '0;

endmodule

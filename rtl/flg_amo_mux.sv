// Store-buffer and atomic sharing of the L1 and ownership ports

module flg_amo_mux
  import flg_pkg::*;
(
    input logic rst,
    input logic active,

    // Atomic requests
    input logic                       probe_valid,
    input logic [      SET_WIDTH-1:0] probe_set,
    input logic [      TAG_WIDTH-1:0] probe_ptag,
    input logic                       merge_valid,
    input logic [      SET_WIDTH-1:0] merge_set,
    input logic [      WAY_WIDTH-1:0] merge_way,
    input logic [     BANK_WIDTH-1:0] merge_bank,
    input logic                       write_valid,
    input logic [      SET_WIDTH-1:0] write_set,
    input logic [      WAY_WIDTH-1:0] write_way,
    input logic [     BANK_WIDTH-1:0] write_bank,
    input logic [ LANES_PER_BANK-1:0] write_lane_mask,
    input logic [     WORD_WIDTH-1:0] write_data,
    input logic                       getm_valid,
    input logic [LINE_ADDR_WIDTH-1:0] getm_line,
    input logic [      SET_WIDTH-1:0] getm_set,
    input logic                       used_valid,
    input logic [LINE_ADDR_WIDTH-1:0] used_line,

    // Store buffer side
    flg_dc_store_if.dcache sb_dc,
    flg_sb_coh_if.mshr     sb_coh,

    // Cache and miss-handling side
    flg_dc_store_if.store dc,
    flg_sb_coh_if.sb      coh
);

  // Pass the store buffer through unless an atomic runs, which needs an empty buffer
  always_comb begin
    dc.probe_valid         = active ? probe_valid : sb_dc.probe_valid;
    dc.probe_set           = active ? probe_set : sb_dc.probe_set;
    dc.probe_ptag          = active ? probe_ptag : sb_dc.probe_ptag;
    dc.probe_urgent        = active || sb_dc.probe_urgent;
    dc.write_valid         = active ? write_valid : sb_dc.write_valid;
    dc.write_set           = active ? write_set : sb_dc.write_set;
    dc.write_way           = active ? write_way : sb_dc.write_way;
    dc.write_bank          = active ? write_bank : sb_dc.write_bank;
    dc.write_lane_mask     = active ? write_lane_mask : sb_dc.write_lane_mask;
    dc.write_data          = active ? write_data : sb_dc.write_data;
    dc.write_urgent        = active || sb_dc.write_urgent;
    dc.merge_valid         = active ? merge_valid : sb_dc.merge_valid;
    dc.merge_set           = active ? merge_set : sb_dc.merge_set;
    dc.merge_way           = active ? merge_way : sb_dc.merge_way;
    dc.merge_bank          = active ? merge_bank : sb_dc.merge_bank;
    dc.merge_urgent        = active || sb_dc.merge_urgent;

    // Name the atomic's line as the next place while the buffer is empty, so that an SC that
    // writes at once inside a window finds its place recorded in the L1
    dc.next_set            = active || sb_coh.sb_empty ? merge_set : sb_dc.next_set;
    dc.next_way            = active || sb_coh.sb_empty ? merge_way : sb_dc.next_way;

    sb_dc.probe_ready      = !active && dc.probe_ready;
    sb_dc.probe_resp_valid = dc.probe_resp_valid;
    sb_dc.probe_resp_hit   = dc.probe_resp_hit;
    sb_dc.probe_resp_set   = dc.probe_resp_set;
    sb_dc.probe_resp_way   = dc.probe_resp_way;
    sb_dc.probe_resp_state = dc.probe_resp_state;
    sb_dc.write_ready      = !active && dc.write_ready;
    sb_dc.merge_ready      = !active && dc.merge_ready;
    sb_dc.merge_resp_valid = dc.merge_resp_valid;
    sb_dc.merge_resp_data  = dc.merge_resp_data;
  end

  // Share the store buffer's GetM path the same way
  always_comb begin
    coh.getm_valid       = active ? getm_valid : sb_coh.getm_valid;
    coh.getm_line        = active ? getm_line : sb_coh.getm_line;
    coh.getm_set         = active ? getm_set : sb_coh.getm_set;
    coh.getm_oldest      = active || sb_coh.getm_oldest;
    coh.used_valid       = !rst && (used_valid || sb_coh.used_valid);
    coh.used_line        = used_valid ? used_line : sb_coh.used_line;
    coh.sb_empty         = sb_coh.sb_empty;

    sb_coh.getm_ready    = !active && coh.getm_ready;
    sb_coh.grant_valid   = coh.grant_valid;
    sb_coh.grant_line    = coh.grant_line;
    sb_coh.grant_set     = coh.grant_set;
    sb_coh.grant_way     = coh.grant_way;
    sb_coh.grant_error   = coh.grant_error;
    sb_coh.lost_valid    = coh.lost_valid;
    sb_coh.lost_snoop    = coh.lost_snoop;
    sb_coh.lost_line     = coh.lost_line;
    sb_coh.put_error     = coh.put_error;
    sb_coh.snoop_waiting = coh.snoop_waiting;
    sb_coh.snoop_line    = coh.snoop_line;
  end

endmodule

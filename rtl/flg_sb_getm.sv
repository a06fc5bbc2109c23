// Store buffer GetM offer

module flg_sb_getm
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Entries
    input logic      [SB_ENTRIES-1:0]                      entry_valid,
    input sb_state_e [SB_ENTRIES-1:0]                      entry_state,
    input logic      [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic      [SB_ENTRIES-1:0][      SET_WIDTH-1:0] entry_set,
    input logic      [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] older,
    input logic      [SB_ENTRIES-1:0]                      eligible,
    input logic      [SB_ENTRIES-1:0]                      grant_hit,

    // GetM port of the miss handling
    output logic                       getm_valid,
    output logic [LINE_ADDR_WIDTH-1:0] getm_line,
    output logic [      SET_WIDTH-1:0] getm_set,
    output logic                       getm_oldest,
    input  logic                       getm_ready,

    // GetM taken, and the entries of the offered line
    output logic                  getm_fire,
    output logic [SB_ENTRIES-1:0] getm_line_hit
);

  function automatic logic [SbIndexWidth-1:0] encode(input logic [SB_ENTRIES-1:0] onehot);
    logic [SbIndexWidth-1:0] index;
    index = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (onehot[entry]) index = index | SbIndexWidth'(entry);
    return index;
  endfunction

  // Pick the oldest of a set of entries
  function automatic logic [SB_ENTRIES-1:0] oldest_of(input logic [SB_ENTRIES-1:0] value);
    logic [SB_ENTRIES-1:0] pick;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      pick[entry] = value[entry];
      for (int other = 0; other < SB_ENTRIES; other++)
      if (value[other] && older[other][entry]) pick[entry] = 1'b0;
    end
    return pick;
  endfunction

  // Offer a GetM from a register
  // The oldest entry that needs a GetM is chosen a cycle ahead, so the miss handling sees only
  // flops. The offer stays until it is taken or a grant reaches its line, and entries of the
  // offered line are left out of the next choice because both move them out of SB_GETM.
  logic [     SB_ENTRIES-1:0] getm_choice;
  logic [LINE_ADDR_WIDTH-1:0] getm_choice_line;
  logic [      SET_WIDTH-1:0] getm_choice_set;
  logic                       getm_offer_valid;
  logic [   SbIndexWidth-1:0] getm_offer_index;
  logic [LINE_ADDR_WIDTH-1:0] getm_offer_line;
  logic [      SET_WIDTH-1:0] getm_offer_set;
  logic                       getm_offer_oldest;
  logic                       getm_offer_load;

  always_comb begin
    logic [SB_ENTRIES-1:0] want;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      getm_line_hit[entry] = entry_valid[entry] && entry_state[entry] == SB_GETM &&
          entry_line[entry] == getm_offer_line;
      want[entry] = entry_valid[entry] && entry_state[entry] == SB_GETM &&
          !(getm_offer_valid && entry_line[entry] == getm_offer_line);
    end
    getm_choice = oldest_of(want);
    getm_choice_line = '0;
    getm_choice_set = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (getm_choice[entry]) begin
      getm_choice_line = getm_choice_line | entry_line[entry];
      getm_choice_set  = getm_choice_set | entry_set[entry];
    end

    getm_valid = !rst && getm_offer_valid;
    getm_line = getm_offer_line;
    getm_set = getm_offer_set;
    getm_oldest = getm_offer_oldest;
    getm_fire = getm_valid && getm_ready;
    getm_offer_load = !getm_offer_valid || getm_fire || grant_hit[getm_offer_index];
  end

  // Load the GetM offer, and note when its entry becomes free to drain while it waits
  always_ff @(posedge clk) begin
    if (rst) getm_offer_valid <= 1'b0;
    else if (getm_offer_load) getm_offer_valid <= |(getm_choice & ~grant_hit);
  end

  always_ff @(posedge clk) begin
    if (getm_offer_load) begin
      getm_offer_index  <= encode(getm_choice);
      getm_offer_line   <= getm_choice_line;
      getm_offer_set    <= getm_choice_set;
      getm_offer_oldest <= |(getm_choice & eligible);
    end else if (eligible[getm_offer_index]) begin
      getm_offer_oldest <= 1'b1;
    end
  end

endmodule

// Store buffer tag probes

module flg_sb_probe
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    parameter  int PROBE_BOUND  = 8,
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
    input logic      [SB_ENTRIES-1:0][     DATA_BANKS-1:0] pending_banks,
    input logic      [SB_ENTRIES-1:0]                      still_waiting,
    input logic      [SB_ENTRIES-1:0]                      grant_hit,
    input logic      [SB_ENTRIES-1:0]                      lost_hit,

    // GetM taken this cycle
    input logic                       getm_fire,
    input logic [LINE_ADDR_WIDTH-1:0] getm_line,

    // Tag probe port of the L1
    output logic                 probe_valid,
    output logic [SET_WIDTH-1:0] probe_set,
    output logic [TAG_WIDTH-1:0] probe_ptag,
    output logic                 probe_urgent,
    input  logic                 probe_ready,
    input  logic                 probe_resp_valid,
    input  logic                 probe_resp_hit,
    input  logic [          2:0] probe_resp_state,

    // Answer for the entry in flight, and the entry chosen for the offer
    output logic                    probe_answer,
    output logic [SbIndexWidth-1:0] probe_index,
    output logic                    probe_owned,
    output logic                    probe_lost,
    output logic                    probe_line_waiting,
    output logic                    probe_offer_load,
    output logic [  SB_ENTRIES-1:0] probe_choice
);

  localparam int ProbeCountWidth = $clog2(PROBE_BOUND + 1);
  localparam int TagShift = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;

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

  // Probe the tags
  // A choice is loaded whenever the next offer is free by registered state, and its entry turns
  // SB_PROBING at once. The L1's late probe grant only decides whether the head offer holds or
  // takes the candidate, so it stays off the choice and the entry states. An offer whose entry
  // receives a grant is withdrawn.
  logic                       probe_busy;
  logic [ProbeCountWidth-1:0] probe_wait;
  logic [     SB_ENTRIES-1:0] probe_pick;
  logic                       probe_fire;
  logic                       probe_offer_valid;
  logic [   SbIndexWidth-1:0] probe_offer_index;
  logic [      SET_WIDTH-1:0] probe_offer_set;
  logic [      TAG_WIDTH-1:0] probe_offer_ptag;
  logic                       probe_offer_granted;
  logic                       probe_offer_keep;
  logic                       probe_next_valid;
  logic [   SbIndexWidth-1:0] probe_next_index;
  logic [      SET_WIDTH-1:0] probe_next_set;
  logic [      TAG_WIDTH-1:0] probe_next_ptag;
  logic                       probe_next_keep;
  logic                       probe_candidate_valid;
  logic [   SbIndexWidth-1:0] probe_candidate_index;
  logic [      SET_WIDTH-1:0] probe_candidate_set;
  logic [      TAG_WIDTH-1:0] probe_candidate_ptag;
  logic [      SET_WIDTH-1:0] probe_choice_set;
  logic [      TAG_WIDTH-1:0] probe_choice_ptag;
  logic [     SB_ENTRIES-1:0] entry_lost_seen;

  always_comb begin
    logic [SB_ENTRIES-1:0] want;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    want[entry] = entry_valid[entry] && entry_state[entry] == SB_PROBE && |pending_banks[entry];
    probe_pick = '0;
    if (probe_offer_valid) probe_pick[probe_offer_index] = 1'b1;
    probe_choice = oldest_of(want);
    probe_choice_set = '0;
    probe_choice_ptag = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (probe_choice[entry]) begin
      probe_choice_set  = probe_choice_set | entry_set[entry];
      probe_choice_ptag = probe_choice_ptag | entry_line[entry][LINE_ADDR_WIDTH-1:TagShift];
    end

    // Offer the head, also in the cycle its predecessor is answered
    probe_valid = !rst && probe_offer_valid && (!probe_busy || probe_resp_valid);
    probe_set = probe_offer_set;
    probe_ptag = probe_offer_ptag;
    probe_urgent = probe_wait == ProbeCountWidth'(PROBE_BOUND);
    probe_fire = probe_valid && probe_ready;

    // Take a new choice whenever the next offer is free
    probe_offer_granted = probe_offer_valid && grant_hit[probe_offer_index];
    probe_offer_keep = probe_offer_valid && !probe_offer_granted && !probe_fire;
    probe_next_keep = probe_next_valid && !grant_hit[probe_next_index];
    probe_offer_load = !probe_next_keep;

    // Pick the candidate for the head
    probe_candidate_valid = probe_next_keep || |(probe_choice & ~grant_hit);
    probe_candidate_index = probe_next_keep ? probe_next_index : encode(probe_choice);
    probe_candidate_set = probe_next_keep ? probe_next_set : probe_choice_set;
    probe_candidate_ptag = probe_next_keep ? probe_next_ptag : probe_choice_ptag;

    probe_answer = probe_busy && probe_resp_valid && entry_valid[probe_index] &&
        entry_state[probe_index] == SB_PROBING;
    probe_lost = entry_lost_seen[probe_index] || lost_hit[probe_index];
    probe_owned = probe_resp_hit && !probe_lost &&
        (probe_resp_state == LINE_MODIFIED || probe_resp_state == LINE_EXCLUSIVE);
    probe_line_waiting = getm_fire && getm_line == entry_line[probe_index];
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (still_waiting[entry] && entry_line[entry] == entry_line[probe_index])
      probe_line_waiting = 1'b1;
  end

  // Move the offers
  // The next offer fills only while the head holds, which keeps the head full whenever the next
  // offer is.
  always_ff @(posedge clk) begin
    if (rst) begin
      probe_offer_valid <= 1'b0;
      probe_next_valid  <= 1'b0;
    end else begin
      probe_offer_valid <= probe_offer_keep || probe_candidate_valid;
      probe_next_valid  <= probe_offer_keep && probe_candidate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!probe_offer_keep) begin
      probe_offer_index <= probe_candidate_index;
      probe_offer_set   <= probe_candidate_set;
      probe_offer_ptag  <= probe_candidate_ptag;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_offer_load) begin
      probe_next_index <= encode(probe_choice);
      probe_next_set   <= probe_choice_set;
      probe_next_ptag  <= probe_choice_ptag;
    end
  end

  // Hold the probe in flight until its answer
  always_ff @(posedge clk) begin
    if (rst) probe_busy <= 1'b0;
    else if (probe_fire) probe_busy <= 1'b1;
    else if (probe_resp_valid) probe_busy <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (probe_fire) probe_index <= probe_offer_index;
  end

  // Count the cycles a probe has waited
  always_ff @(posedge clk) begin
    if (rst) probe_wait <= '0;
    else if (!probe_valid || probe_fire) probe_wait <= '0;
    else if (probe_wait != ProbeCountWidth'(PROBE_BOUND)) probe_wait <= probe_wait + 1'b1;
  end

  // Note a loss from the cycle the probe is offered to the L1 until its answer
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (probe_valid && probe_pick[entry]) entry_lost_seen[entry] <= lost_hit[entry];
    else if (lost_hit[entry] && probe_busy && probe_index == SbIndexWidth'(entry))
      entry_lost_seen[entry] <= 1'b1;
  end

endmodule

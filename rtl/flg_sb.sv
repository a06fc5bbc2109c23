// Committed store buffer

module flg_sb
  import flg_pkg::*;
#(
    parameter int SB_ENTRIES = 16,
    parameter int PROBE_BOUND = 8,
    parameter int DRAIN_BOUND = 16,
    localparam int LineBits = LINE_BYTES * 8,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Committed stores from the SQ head
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [WORD_ADDR_WIDTH-1:0] push_word,
    input  logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input  logic [     WORD_WIDTH-1:0] push_data,
    input  logic                       push_va_bit,
    input  logic                       push_uncached,
    input  logic                       epoch_start,
    output logic                       empty,

    // Forwarding view
    output logic [SB_ENTRIES-1:0]                      fwd_valid,
    output logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] fwd_line,
    output logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] fwd_byte_mask,
    output logic [SB_ENTRIES-1:0][       LineBits-1:0] fwd_data,
    output logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] fwd_older,

    flg_dc_store_if.store dc,
    flg_sb_coh_if.sb      coh,

    // Uncached stores, and whether the SQ holds no committed store after this cycle
          flg_uncached_store_if.sb uncached,
    input logic                    sq_drained,

    output logic evt_store_error,
    output logic evt_full_search
);

  localparam int ProbeCountWidth = $clog2(PROBE_BOUND + 1);
  localparam int DrainCountWidth = $clog2(DRAIN_BOUND + 1);
  localparam int LaneBytes = LANE_WIDTH / 8;
  localparam int TagShift = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;

  typedef enum logic [2:0] {
    SB_PROBE,
    SB_PROBING,
    SB_GETM,
    SB_WAIT_GRANT,
    SB_OWNED,
    SB_LOST,
    SB_UNCACHED,
    SB_UNCACHED_SENT
  } sb_state_e;

  // Entry state
  logic      [SB_ENTRIES-1:0]                      entry_valid;
  sb_state_e [SB_ENTRIES-1:0]                      entry_state;
  logic      [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic      [SB_ENTRIES-1:0][      SET_WIDTH-1:0] entry_set;
  logic      [SB_ENTRIES-1:0][      WAY_WIDTH-1:0] entry_way;
  logic      [SB_ENTRIES-1:0][     LINE_BYTES-1:0] entry_byte_mask;
  logic      [SB_ENTRIES-1:0][       LineBits-1:0] entry_data;
  logic      [SB_ENTRIES-1:0][     DATA_BANKS-1:0] entry_bank_issued;
  logic      [SB_ENTRIES-1:0]                      entry_current;
  logic      [SB_ENTRIES-1:0]                      entry_barrier;
  logic      [SB_ENTRIES-1:0]                      entry_granted;
  logic      [SB_ENTRIES-1:0]                      entry_lost_seen;
  logic      [SB_ENTRIES-1:0]                      entry_uncached;
  logic      [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] older;
  logic      [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] depends;
  logic                                            barrier_pending;

  function automatic logic [SB_ENTRIES-1:0] first_one(input logic [SB_ENTRIES-1:0] value);
    return value & ~(value - 1'b1);
  endfunction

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

  logic [SB_ENTRIES-1:0] drain_pick;
  logic [SB_ENTRIES-1:0] owned;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    owned[entry] = entry_valid[entry] && entry_state[entry] == SB_OWNED;
  end

  // Find the entries that may drain
  logic [SB_ENTRIES-1:0] has_older;
  logic [SB_ENTRIES-1:0] blocked;
  logic [SB_ENTRIES-1:0] eligible;
  logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] pending_banks;
  logic [SB_ENTRIES-1:0] draining;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      has_older[entry] = 1'b0;
      for (int other = 0; other < SB_ENTRIES; other++)
      if (entry_valid[other] && older[other][entry]) has_older[entry] = 1'b1;
    end
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      blocked[entry] = 1'b0;
      for (int other = 0; other < SB_ENTRIES; other++)
      if (entry_valid[other] && entry_barrier[other] && has_older[other] &&
            (older[other][entry] || other == entry))
        blocked[entry] = 1'b1;
      eligible[entry] = entry_valid[entry] && !blocked[entry] &&
          (depends[entry] & entry_valid) == '0;
      for (int bank = 0; bank < DATA_BANKS; bank++)
      pending_banks[entry][bank] = |entry_byte_mask[entry][BYTES_PER_WORD*bank+:BYTES_PER_WORD] &&
            !entry_bank_issued[entry][bank];
      draining[entry] = |entry_bank_issued[entry];
    end
  end

  // Compare broadcast lines with every entry
  logic [LINE_ADDR_WIDTH-1:0] push_line;
  logic [     BANK_WIDTH-1:0] push_bank;
  logic [     SB_ENTRIES-1:0] push_line_hit;
  logic [     SB_ENTRIES-1:0] grant_hit;
  logic [     SB_ENTRIES-1:0] lost_hit;
  logic                       lost_search;

  assign push_line = push_word[WORD_ADDR_WIDTH-1:BANK_WIDTH];
  assign push_bank = push_word[BANK_WIDTH-1:0];

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      push_line_hit[entry] = entry_valid[entry] && !entry_uncached[entry] && !push_uncached &&
          entry_line[entry] == push_line;
      grant_hit[entry] = coh.grant_valid && entry_valid[entry] && !entry_uncached[entry] &&
          entry_line[entry] == coh.grant_line;
      lost_hit[entry] = lost_search && entry_valid[entry] && !entry_uncached[entry] &&
          entry_line[entry] == coh.lost_line;
    end
  end

  // Offer a GetM from a register
  // The oldest entry that needs a GetM is chosen a cycle ahead, so the miss handling sees only
  // flops. The offer stays until it is taken or a grant reaches its line, and entries of the
  // offered line are left out of the next choice because both move them out of SB_GETM.
  logic                       getm_fire;
  logic [     SB_ENTRIES-1:0] getm_line_hit;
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

    coh.getm_valid = !rst && getm_offer_valid;
    coh.getm_line = getm_offer_line;
    coh.getm_set = getm_offer_set;
    coh.getm_oldest = getm_offer_oldest;
    getm_fire = coh.getm_valid && coh.getm_ready;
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

  // Coalesce or allocate
  logic [SB_ENTRIES-1:0] coalesce_hit;
  logic [SB_ENTRIES-1:0] alloc_onehot;
  logic [SB_ENTRIES-1:0] owned_source;
  logic                  push_fire;
  logic                  push_coalesce;
  logic                  push_alloc;
  logic                  push_waiting;
  logic [SB_ENTRIES-1:0] waiting_entries;
  logic [SB_ENTRIES-1:0] still_waiting;

  always_comb begin
    // Merge only into the youngest entry of the line, and never into one that drains
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      coalesce_hit[entry] = push_line_hit[entry] && entry_current[entry] && !draining[entry] &&
          !drain_pick[entry] && (push_line_hit & older[entry]) == '0;
      owned_source[entry] = push_line_hit[entry] && owned[entry] && !lost_hit[entry];
      waiting_entries[entry] = entry_valid[entry] && entry_state[entry] == SB_WAIT_GRANT;
    end

    // Entries that a grant reaches this cycle stop waiting. After a grant with an error or a
    // loss, an entry that joined their wait now would wait for a grant that never comes.
    still_waiting = waiting_entries & ~grant_hit;
    push_waiting  = |(push_line_hit & still_waiting) || (getm_fire && coh.getm_line == push_line);
    alloc_onehot  = first_one(~entry_valid);
    push_ready    = |coalesce_hit || |alloc_onehot;
    push_fire     = push_valid && push_ready;
    push_coalesce = push_fire && |coalesce_hit;
    push_alloc    = push_fire && !(|coalesce_hit);
  end

  // Probe the tags
  // The oldest entry that needs a probe is chosen a cycle ahead into an offer register, which
  // alone reaches the tag-port claim, and turns SB_PROBING as it is chosen. The offer is
  // reloaded in the cycle after it is taken rather than in the taking cycle, and a loss is
  // noted from the offer, so the L1's late probe grant reaches only the in-flight flags. An
  // offer whose entry receives a grant is withdrawn.
  logic                       probe_busy;
  logic [   SbIndexWidth-1:0] probe_index;
  logic [ProbeCountWidth-1:0] probe_wait;
  logic [     SB_ENTRIES-1:0] probe_pick;
  logic [     SB_ENTRIES-1:0] probe_choice;
  logic                       probe_fire;
  logic                       probe_answer;
  logic                       probe_lost;
  logic                       probe_owned;
  logic                       probe_line_waiting;
  logic                       probe_offer_valid;
  logic [   SbIndexWidth-1:0] probe_offer_index;
  logic [      SET_WIDTH-1:0] probe_offer_set;
  logic [      TAG_WIDTH-1:0] probe_offer_ptag;
  logic                       probe_offer_load;
  logic                       probe_offer_taken;
  logic                       probe_offer_granted;
  logic [      SET_WIDTH-1:0] probe_choice_set;
  logic [      TAG_WIDTH-1:0] probe_choice_ptag;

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
    dc.probe_valid = !rst && probe_offer_valid && !probe_busy;
    dc.probe_set = probe_offer_set;
    dc.probe_ptag = probe_offer_ptag;
    dc.probe_urgent = probe_wait == ProbeCountWidth'(PROBE_BOUND);
    probe_fire = dc.probe_valid && dc.probe_ready;
    probe_offer_taken = probe_offer_valid && probe_busy && probe_offer_index == probe_index;
    probe_offer_granted = probe_offer_valid && grant_hit[probe_offer_index];
    probe_offer_load = !probe_offer_valid || probe_offer_taken || probe_offer_granted;

    probe_answer = probe_busy && dc.probe_resp_valid && entry_valid[probe_index] &&
        entry_state[probe_index] == SB_PROBING;
    probe_lost = entry_lost_seen[probe_index] || lost_hit[probe_index];
    probe_owned = dc.probe_resp_hit && !probe_lost &&
        (dc.probe_resp_state == LINE_MODIFIED || dc.probe_resp_state == LINE_EXCLUSIVE);
    probe_line_waiting = getm_fire && coh.getm_line == entry_line[probe_index];
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (still_waiting[entry] && entry_line[entry] == entry_line[probe_index])
      probe_line_waiting = 1'b1;
  end

  // Load the probe offer, and drop a choice that a grant reaches in the same cycle
  always_ff @(posedge clk) begin
    if (rst) probe_offer_valid <= 1'b0;
    else if (probe_offer_load) probe_offer_valid <= |(probe_choice & ~grant_hit);
  end

  always_ff @(posedge clk) begin
    if (probe_offer_load) begin
      probe_offer_index <= encode(probe_choice);
      probe_offer_set   <= probe_choice_set;
      probe_offer_ptag  <= probe_choice_ptag;
    end
  end

  // Find each entry's lowest pending bank and its word
  // Every entry works out its next lane write from its own flops, so the drain pick only
  // selects among finished words and never indexes the line data.
  logic [SB_ENTRIES-1:0][    BANK_WIDTH-1:0] entry_next_bank;
  logic [SB_ENTRIES-1:0][BYTES_PER_WORD-1:0] entry_next_mask;
  logic [SB_ENTRIES-1:0][    WORD_WIDTH-1:0] entry_next_data;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      logic [DATA_BANKS-1:0] lowest;
      lowest = pending_banks[entry] & ~(pending_banks[entry] - 1'b1);
      entry_next_bank[entry] = '0;
      entry_next_mask[entry] = '0;
      entry_next_data[entry] = '0;
      for (int bank = 0; bank < DATA_BANKS; bank++) begin
        entry_next_bank[entry] = entry_next_bank[entry] |
            (BANK_WIDTH'(bank) & {BANK_WIDTH{lowest[bank]}});
        entry_next_mask[entry] = entry_next_mask[entry] |
            (entry_byte_mask[entry][BYTES_PER_WORD*bank+:BYTES_PER_WORD] &
             {BYTES_PER_WORD{lowest[bank]}});
        entry_next_data[entry] = entry_next_data[entry] |
            (entry_data[entry][WORD_WIDTH*bank+:WORD_WIDTH] & {WORD_WIDTH{lowest[bank]}});
      end
    end
  end

  // Choose the next lane write
  logic                       drain_any;
  logic [   SbIndexWidth-1:0] drain_index;
  logic [     BANK_WIDTH-1:0] drain_bank;
  logic [ BYTES_PER_WORD-1:0] drain_byte_mask;
  logic [     WORD_WIDTH-1:0] drain_data;
  logic [ LANES_PER_BANK-1:0] drain_lanes;
  logic                       drain_whole;
  logic [DrainCountWidth-1:0] drain_wait;

  always_comb begin
    logic [SB_ENTRIES-1:0] want;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    want[entry] = eligible[entry] && owned[entry] && |pending_banks[entry] && !lost_hit[entry];
    drain_pick = oldest_of(want);
    drain_any = |want;
    drain_index = encode(drain_pick);
    drain_bank = '0;
    drain_byte_mask = '0;
    drain_data = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      drain_bank = drain_bank | (entry_next_bank[entry] & {BANK_WIDTH{drain_pick[entry]}});
      drain_byte_mask = drain_byte_mask |
          (entry_next_mask[entry] & {BYTES_PER_WORD{drain_pick[entry]}});
      drain_data = drain_data | (entry_next_data[entry] & {WORD_WIDTH{drain_pick[entry]}});
    end
    drain_whole = 1'b1;
    for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
      drain_lanes[lane] = |drain_byte_mask[LaneBytes*lane+:LaneBytes];
      if (drain_lanes[lane] && !(&drain_byte_mask[LaneBytes*lane+:LaneBytes])) drain_whole = 1'b0;
    end
  end

  // Hold the chosen lane write in an ahead register, then in a request register
  // The L1 sees only the request register, and records the place of the next request a cycle
  // early from the ahead register, so the drain pick never reaches the L1 in the same cycle.
  // The lane counts as issued from the pick on, and a loss of the line before the write goes
  // out drops the lane from either register and gives it back.
  logic                      ahead_valid;
  logic [  SbIndexWidth-1:0] ahead_index;
  logic [    BANK_WIDTH-1:0] ahead_bank;
  logic [     SET_WIDTH-1:0] ahead_set;
  logic [     WAY_WIDTH-1:0] ahead_way;
  logic [LANES_PER_BANK-1:0] ahead_lanes;
  logic [BYTES_PER_WORD-1:0] ahead_byte_mask;
  logic [    WORD_WIDTH-1:0] ahead_data;
  logic                      ahead_whole;
  logic                      ahead_drop;
  logic                      ahead_load;
  logic                      request_valid;
  logic [  SbIndexWidth-1:0] request_index;
  logic [    BANK_WIDTH-1:0] request_bank;
  logic [     SET_WIDTH-1:0] request_set;
  logic [     WAY_WIDTH-1:0] request_way;
  logic [LANES_PER_BANK-1:0] request_lanes;
  logic [BYTES_PER_WORD-1:0] request_byte_mask;
  logic [    WORD_WIDTH-1:0] request_data;
  logic                      request_whole;
  logic                      request_fire;
  logic                      request_drop;
  logic                      request_load;

  // Read for a merge and write two cycles later
  logic                      merge_read_valid;
  logic                      merge_write_valid;
  logic [  SbIndexWidth-1:0] merge_index;
  logic [    BANK_WIDTH-1:0] merge_bank;
  logic [     SET_WIDTH-1:0] merge_set;
  logic [     WAY_WIDTH-1:0] merge_way;
  logic [LANES_PER_BANK-1:0] merge_lanes;
  logic [BYTES_PER_WORD-1:0] merge_byte_mask;
  logic [    WORD_WIDTH-1:0] merge_data;
  logic [    WORD_WIDTH-1:0] merge_write_data;
  logic                      merge_fire;
  logic                      write_fire;
  logic                      merge_write_fire;

  always_comb begin
    dc.merge_valid = !rst && request_valid && !request_whole && !merge_read_valid &&
        !merge_write_valid;
    dc.merge_set = request_set;
    dc.merge_way = request_way;
    dc.merge_bank = request_bank;
    dc.merge_urgent = drain_wait == DrainCountWidth'(DRAIN_BOUND);
    merge_fire = dc.merge_valid && dc.merge_ready;

    if (merge_write_valid) begin
      dc.write_valid = !rst;
      dc.write_set = merge_set;
      dc.write_way = merge_way;
      dc.write_bank = merge_bank;
      dc.write_lane_mask = merge_lanes;
      dc.write_data = merge_write_data;
      dc.write_urgent = 1'b1;
    end else begin
      dc.write_valid = !rst && request_valid && request_whole;
      dc.write_set = request_set;
      dc.write_way = request_way;
      dc.write_bank = request_bank;
      dc.write_lane_mask = request_lanes;
      dc.write_data = request_data;
      dc.write_urgent = drain_wait == DrainCountWidth'(DRAIN_BOUND);
    end
    merge_write_fire = merge_write_valid && dc.write_ready;
    write_fire = !merge_write_valid && dc.write_valid && dc.write_ready;

    dc.next_set = ahead_set;
    dc.next_way = ahead_way;

    request_fire = write_fire || merge_fire;
    request_drop = request_valid && !request_fire &&
        (lost_hit[request_index] || !owned[request_index]);
    ahead_drop = ahead_valid && (lost_hit[ahead_index] || !owned[ahead_index]);
    request_load = ahead_valid && !ahead_drop && (!request_valid || request_fire || request_drop);
    ahead_load = drain_any && (!ahead_valid || request_load || ahead_drop);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ahead_valid <= 1'b0;
    end else if (ahead_load) begin
      ahead_valid <= 1'b1;
    end else if (request_load || ahead_drop) begin
      ahead_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_load) begin
      ahead_index     <= drain_index;
      ahead_bank      <= drain_bank;
      ahead_set       <= entry_set[drain_index];
      ahead_way       <= entry_way[drain_index];
      ahead_lanes     <= drain_lanes;
      ahead_byte_mask <= drain_byte_mask;
      ahead_data      <= drain_data;
      ahead_whole     <= drain_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid <= 1'b0;
    end else if (request_load) begin
      request_valid <= 1'b1;
    end else if (request_fire || request_drop) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_index     <= ahead_index;
      request_bank      <= ahead_bank;
      request_set       <= ahead_set;
      request_way       <= ahead_way;
      request_lanes     <= ahead_lanes;
      request_byte_mask <= ahead_byte_mask;
      request_data      <= ahead_data;
      request_whole     <= ahead_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_read_valid  <= 1'b0;
      merge_write_valid <= 1'b0;
    end else begin
      merge_read_valid <= merge_fire;
      if (merge_read_valid) merge_write_valid <= 1'b1;
      else if (merge_write_fire) merge_write_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_fire) begin
      merge_index     <= request_index;
      merge_bank      <= request_bank;
      merge_set       <= request_set;
      merge_way       <= request_way;
      merge_lanes     <= request_lanes;
      merge_byte_mask <= request_byte_mask;
      merge_data      <= request_data;
    end

    // Merge the answer into the write word as it arrives. The L1 answers in the cycle after the
    // read, so the write port never sees the L1's read data in the same cycle.
    if (merge_read_valid)
      for (int b = 0; b < BYTES_PER_WORD; b++)
      merge_write_data[8*b+:8] <= merge_byte_mask[b] ? merge_data[8*b+:8] :
          dc.merge_resp_data[8*b+:8];
  end

  // Count the cycles a probe or lane write has waited
  always_ff @(posedge clk) begin
    if (rst) begin
      probe_wait <= '0;
      drain_wait <= '0;
    end else begin
      if (!dc.probe_valid || probe_fire) probe_wait <= '0;
      else if (probe_wait != ProbeCountWidth'(PROBE_BOUND)) probe_wait <= probe_wait + 1'b1;
      if (!request_valid || request_fire) drain_wait <= '0;
      else if (drain_wait != DrainCountWidth'(DRAIN_BOUND)) drain_wait <= drain_wait + 1'b1;
    end
  end

  // Retire one finished entry a cycle, a cycle after its last write
  logic [SB_ENTRIES-1:0] finished;
  logic [SB_ENTRIES-1:0] retire;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    finished[entry] = entry_valid[entry] && pending_banks[entry] == '0 &&
          !((merge_read_valid || merge_write_valid) && merge_index == SbIndexWidth'(entry)) &&
          !(request_valid && request_index == SbIndexWidth'(entry)) &&
          !(ahead_valid && ahead_index == SbIndexWidth'(entry));
    retire = first_one(finished);
  end

  // Report a granted line used a cycle after its entry retires
  logic                       used_valid_q;
  logic [LINE_ADDR_WIDTH-1:0] used_line_q;
  logic [LINE_ADDR_WIDTH-1:0] retire_line;

  always_comb begin
    retire_line = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (retire[entry]) retire_line = retire_line | entry_line[entry];
  end

  always_ff @(posedge clk) begin
    if (rst) used_valid_q <= 1'b0;
    else used_valid_q <= |(retire & entry_granted);
  end

  always_ff @(posedge clk) begin
    if (|retire) used_line_q <= retire_line;
  end

  assign coh.used_valid = !rst && used_valid_q;
  assign coh.used_line  = used_line_q;

  // Skip the line compare when no entry can hold the lost line
  flg_line_filter #(
      .ENTRIES(SB_ENTRIES),
      .FILLS  (1),
      .QUERIES(1),
      .BUCKETS(64)
  ) u_filter (
      .clk         (clk),
      .rst         (rst),
      .entry_valid (entry_valid),
      .entry_line  (entry_line),
      .fill_valid  (push_alloc),
      .fill_line   (push_line),
      .query_valid (coh.lost_valid),
      .query_line  (coh.lost_line),
      .query_search(lost_search)
  );

  always_ff @(posedge clk) begin
    if (rst) evt_full_search <= 1'b0;
    else evt_full_search <= coh.lost_snoop && lost_search;
  end

  // Name the payload write enables
  logic [SB_ENTRIES-1:0] line_enable;
  logic [SB_ENTRIES-1:0] data_enable;

  // Spread the pushed word over the line once for every entry
  // A per-entry write at a variable bank offset made a shifter for every byte of every entry.
  logic [LINE_BYTES-1:0] push_line_mask;
  logic [  LineBits-1:0] push_line_data;

  assign push_line_mask = LINE_BYTES'(push_byte_mask) << (BYTES_PER_WORD * push_bank);
  assign push_line_data = LineBits'(push_data) << (WORD_WIDTH * push_bank);

  assign line_enable = alloc_onehot & {SB_ENTRIES{push_alloc}};
  assign data_enable = line_enable | (coalesce_hit & {SB_ENTRIES{push_coalesce}});

  // Count store errors, one event a cycle
  // A grant error and a writeback error can arrive together, so the second waits a cycle. The
  // backlog saturates at three, which only an error in every cycle could reach.
  logic [1:0] error_backlog;
  logic [2:0] error_count;

  assign error_count = 3'(error_backlog) + 3'(coh.grant_valid && coh.grant_error) +
      3'(coh.put_error);

  // Offer the oldest uncached entry once it may drain
  // An entry accepted this cycle turns SENT at the edge, so it is kept out of
  // the next offer here rather than by its state.
  logic [SB_ENTRIES-1:0] uncached_oldest;
  logic [SB_ENTRIES-1:0] uncached_pick;
  logic [SB_ENTRIES-1:0] uncached_retire;
  logic [SbIndexWidth-1:0] uncached_index;
  logic [BANK_WIDTH-1:0] uncached_bank;
  logic [BYTES_PER_WORD-1:0] uncached_byte_mask;
  logic [WORD_WIDTH-1:0] uncached_data;
  logic [$clog2(BYTES_PER_WORD)-1:0] uncached_offset;

  always_comb begin
    uncached_oldest = oldest_of(entry_valid & entry_uncached);
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      uncached_pick[entry] = uncached_oldest[entry] && eligible[entry] &&
          entry_state[entry] == SB_UNCACHED;
      uncached_retire[entry] = uncached.done_valid && uncached.done_index == SbIndexWidth'(entry);
    end
    // An uncached entry never coalesces and never drains through the L1, so its one written
    // bank is its lowest pending bank, and its word is the one that entry already selects.
    uncached_index = encode(uncached_pick);
    uncached_bank = '0;
    uncached_byte_mask = '0;
    uncached_data = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      uncached_bank = uncached_bank | (entry_next_bank[entry] & {BANK_WIDTH{uncached_pick[entry]}});
      uncached_byte_mask = uncached_byte_mask |
          (entry_next_mask[entry] & {BYTES_PER_WORD{uncached_pick[entry]}});
      uncached_data = uncached_data | (entry_next_data[entry] & {WORD_WIDTH{uncached_pick[entry]}});
    end
    uncached_offset = '0;
    for (int b = BYTES_PER_WORD - 1; b >= 0; b--)
    if (uncached_byte_mask[b]) uncached_offset = $clog2(BYTES_PER_WORD)'(b);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      uncached.offer_valid <= 1'b0;
      uncached.quiet <= 1'b0;
    end else begin
      uncached.offer_valid <= |uncached_pick && !uncached.accept;
      uncached.quiet <= sq_drained && empty && !push_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (|uncached_pick) begin
      uncached.offer_index <= uncached_index;
      uncached.offer_pa <= {entry_line[uncached_index], uncached_bank, uncached_offset};
      uncached.offer_byte_mask <= uncached_byte_mask;
      uncached.offer_data <= uncached_data;
    end
  end

  // Drop waiting entries on a grant error
  logic [SB_ENTRIES-1:0] entry_drop;
  logic [SB_ENTRIES-1:0] first_for_line;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      entry_drop[entry] = grant_hit[entry] && coh.grant_error &&
          entry_state[entry] == SB_WAIT_GRANT;
      first_for_line[entry] = (depends[entry] & entry_valid) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid     <= '0;
      probe_busy      <= 1'b0;
      barrier_pending <= 1'b0;
      evt_store_error <= 1'b0;
      error_backlog   <= '0;
    end else begin
      evt_store_error <= error_count != '0;
      if (error_count == '0) error_backlog <= '0;
      else if (error_count > 3'd4) error_backlog <= 2'd3;
      else error_backlog <= 2'(error_count - 3'd1);
      if (probe_fire) probe_busy <= 1'b1;
      else if (dc.probe_resp_valid) probe_busy <= 1'b0;
      if (epoch_start) barrier_pending <= 1'b1;
      else if (push_alloc) barrier_pending <= 1'b0;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        if (retire[entry] || entry_drop[entry] || uncached_retire[entry])
          entry_valid[entry] <= 1'b0;
        else if (push_alloc && alloc_onehot[entry]) entry_valid[entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_fire) probe_index <= probe_offer_index;
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      // Track ownership
      if (push_alloc && alloc_onehot[entry] && push_uncached) begin
        entry_state[entry] <= SB_UNCACHED;
      end else if (push_alloc && alloc_onehot[entry]) begin
        if (coh.grant_valid && !coh.grant_error && coh.grant_line == push_line &&
            !(coh.lost_valid && coh.lost_line == push_line)) begin
          entry_state[entry] <= SB_OWNED;
          entry_set[entry]   <= coh.grant_set;
          entry_way[entry]   <= coh.grant_way;
        end else if (|owned_source && !(coh.lost_valid && coh.lost_line == push_line)) begin
          entry_state[entry] <= SB_OWNED;
          entry_set[entry]   <= entry_set[encode(first_one(owned_source))];
          entry_way[entry]   <= entry_way[encode(first_one(owned_source))];
        end else begin
          entry_state[entry] <= push_waiting ? SB_WAIT_GRANT : SB_PROBE;
          entry_set[entry]   <= {push_va_bit, push_line[SET_WIDTH-2:0]};
        end
      end else if (entry_valid[entry]) begin
        if (grant_hit[entry] && !coh.grant_error && entry_state[entry] != SB_OWNED) begin
          entry_state[entry] <= lost_hit[entry] ? SB_LOST : SB_OWNED;
          entry_set[entry]   <= coh.grant_set;
          entry_way[entry]   <= coh.grant_way;
        end else if (lost_hit[entry] && entry_state[entry] == SB_OWNED) begin
          entry_state[entry] <= SB_LOST;
        end else if (probe_answer && probe_index == SbIndexWidth'(entry)) begin
          if (probe_owned) begin
            entry_state[entry] <= SB_OWNED;
            entry_set[entry]   <= dc.probe_resp_set;
            entry_way[entry]   <= dc.probe_resp_way;
          end else if (probe_lost) begin
            entry_state[entry] <= SB_PROBE;
          end else begin
            entry_state[entry] <= probe_line_waiting ? SB_WAIT_GRANT : SB_GETM;
            if (dc.probe_resp_hit) entry_set[entry] <= dc.probe_resp_set;
          end
        end else if (probe_offer_load && probe_choice[entry] && !grant_hit[entry]) begin
          entry_state[entry] <= SB_PROBING;
        end else if (getm_fire && getm_line_hit[entry]) begin
          entry_state[entry] <= SB_WAIT_GRANT;
        end else if (entry_state[entry] == SB_LOST && eligible[entry] &&
                     |pending_banks[entry]) begin
          entry_state[entry] <= SB_PROBE;
        end else if (uncached.accept && uncached.offer_index == SbIndexWidth'(entry)) begin
          entry_state[entry] <= SB_UNCACHED_SENT;
        end
      end

      // Note a loss from the cycle the probe is offered to the L1 until its answer
      if (dc.probe_valid && probe_pick[entry]) entry_lost_seen[entry] <= lost_hit[entry];
      else if (lost_hit[entry] && probe_busy && probe_index == SbIndexWidth'(entry))
        entry_lost_seen[entry] <= 1'b1;

      // The oldest entry of a granted line reports when it has drained
      if (push_alloc && alloc_onehot[entry]) entry_granted[entry] <= 1'b0;
      else if (grant_hit[entry] && !coh.grant_error && first_for_line[entry] &&
               entry_state[entry] != SB_OWNED)
        entry_granted[entry] <= 1'b1;

      // Write bytes, data and epoch
      if (line_enable[entry]) begin
        entry_line[entry]        <= push_line;
        entry_byte_mask[entry]   <= push_line_mask;
        entry_bank_issued[entry] <= '0;
        entry_current[entry]     <= 1'b1;
        entry_barrier[entry]     <= barrier_pending;
        entry_uncached[entry]    <= push_uncached;
      end else begin
        if (data_enable[entry]) entry_byte_mask[entry] <= entry_byte_mask[entry] | push_line_mask;
        if (ahead_load && drain_pick[entry]) entry_bank_issued[entry][drain_bank] <= 1'b1;
        if (request_drop && request_index == SbIndexWidth'(entry))
          entry_bank_issued[entry][request_bank] <= 1'b0;
        if (ahead_drop && ahead_index == SbIndexWidth'(entry))
          entry_bank_issued[entry][ahead_bank] <= 1'b0;
        if (epoch_start) entry_current[entry] <= 1'b0;
      end

      // Record age and same-line order
      if (push_alloc && alloc_onehot[entry]) begin
        older[entry]   <= '0;
        depends[entry] <= push_line_hit & ~retire;
      end else begin
        if (push_alloc) older[entry] <= older[entry] | alloc_onehot;
        if (|retire) depends[entry] <= depends[entry] & ~retire;
      end
    end
  end

  // Write the line data a byte at a time
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    for (int b = 0; b < LINE_BYTES; b++)
    if (line_enable[entry] || (data_enable[entry] && push_line_mask[b]))
      entry_data[entry][8*b+:8] <= push_line_data[8*b+:8];
  end

  assign empty         = entry_valid == '0;
  assign coh.sb_empty  = empty;
  assign fwd_valid     = entry_valid & ~entry_uncached;
  assign fwd_line      = entry_line;
  assign fwd_byte_mask = entry_byte_mask;
  assign fwd_data      = entry_data;
  assign fwd_older     = older;

endmodule

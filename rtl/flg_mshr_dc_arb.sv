// MSHR access to the L1 arrays

module flg_mshr_dc_arb
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT   = 16,
    localparam int EntryIdWidth = $clog2(MSHR_COUNT),
    localparam int WbIdWidth    = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    flg_dc_fill_if.mshr dc,

    // Entry fields
    input logic [MSHR_COUNT-1:0][  LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [MSHR_COUNT-1:0][        SET_WIDTH-1:0] entry_target_set,
    input logic [MSHR_COUNT-1:0][        WAY_WIDTH-1:0] entry_target_way,
    input logic [MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] entry_va_hash,

    // Entry probes and victims
    input logic [MSHR_COUNT-1:0] probe_request,
    output logic [MSHR_COUNT-1:0] probe_grant,
    output logic [MSHR_COUNT-1:0] probe_resp_mine,
    input logic [MSHR_COUNT-1:0] victim_request,
    input logic [MSHR_COUNT-1:0] victim_choose,
    input logic [MSHR_COUNT-1:0][SET_WIDTH-1:0] victim_set,
    output logic [MSHR_COUNT-1:0] victim_taken,

    // Entry state writes
    input  logic [MSHR_COUNT-1:0]      state_request,
    input  logic [MSHR_COUNT-1:0][2:0] state_value,
    input  logic [MSHR_COUNT-1:0]      state_write_tag,
    input  logic [MSHR_COUNT-1:0]      state_write_state,
    input  logic [MSHR_COUNT-1:0]      state_lock_set,
    input  logic [MSHR_COUNT-1:0]      state_lock_clear,
    output logic [MSHR_COUNT-1:0]      state_grant,

    // Entry fill beats, with data from the fill buffer
    input  logic [  MSHR_COUNT-1:0] fill_request,
    input  logic [  MSHR_COUNT-1:0] fill_beat,
    input  logic [  MSHR_COUNT-1:0] fill_second_ready,
    output logic [  MSHR_COUNT-1:0] fill_grant,
    output logic [EntryIdWidth-1:0] fill_pick,
    output logic                    fill_pick_beat,
    output logic                    fill_release,
    input  logic [  BEAT_WIDTH-1:0] fill_data,

    // Snoop accesses
    input  logic                 snoop_probe_request,
    input  logic [SET_WIDTH-1:0] snoop_probe_set,
    input  logic [TAG_WIDTH-1:0] snoop_probe_ptag,
    output logic                 snoop_probe_grant,
    output logic                 snoop_probe_resp,
    input  logic                 snoop_state_request,
    input  logic [SET_WIDTH-1:0] snoop_state_set,
    input  logic [WAY_WIDTH-1:0] snoop_state_way,
    input  logic [          2:0] snoop_state_value,
    output logic                 snoop_state_grant,
    input  logic                 snoop_read_request,
    input  logic [SET_WIDTH-1:0] snoop_read_set,
    input  logic [WAY_WIDTH-1:0] snoop_read_way,
    input  logic                 snoop_read_beat,
    output logic                 snoop_read_grant,
    output logic                 snoop_read_resp,
    input  logic                 snoop_hold,

    // Writeback entries
    input  logic                 writeback_free_any,
    output logic                 writeback_alloc,
    input  logic                 writeback_read_request,
    input  logic [SET_WIDTH-1:0] writeback_read_set,
    input  logic [WAY_WIDTH-1:0] writeback_read_way,
    input  logic                 writeback_read_beat,
    input  logic [WbIdWidth-1:0] writeback_read_id,
    output logic                 writeback_read_grant,
    output logic                 writeback_resp_valid,
    output logic [WbIdWidth-1:0] writeback_resp_id,

    // Lines leaving the cache or changing state
    input  logic                       snoop_touch_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] snoop_touch_line,
    input  logic                       snoop_lost_valid,
    output logic                       touch_valid,
    output logic [LINE_ADDR_WIDTH-1:0] touch_line,
    output logic                       lost_valid,
    output logic                       lost_snoop,
    output logic [LINE_ADDR_WIDTH-1:0] lost_line,

    // Lines that loads can no longer read, for the load queue marks
    output logic                       load_lost_valid,
    output logic                       load_lost_snoop,
    output logic [LINE_ADDR_WIDTH-1:0] load_lost_line
);

  localparam int OwnerDepth = 4;
  localparam int OwnerIndexWidth = $clog2(OwnerDepth);
  localparam int OwnerCountWidth = $clog2(OwnerDepth + 1);

  // Once the offered fill beats have lost this many cycles to other bank users since the port
  // last stood empty, the port turns urgent and stays urgent until it empties, so every fill
  // queued behind the first loser is written at close to one beat a cycle
  localparam int UrgentWidth = 4;
  localparam logic [UrgentWidth-1:0] FillUrgentCycles = 4'd8;

  logic [       MSHR_COUNT-1:0] state_eligible;
  logic                         upgrade_mark_request;
  logic                         upgrade_mark;

  // Line state port offer
  logic                         state_pick_valid;
  logic [     EntryIdWidth-1:0] state_pick;
  logic                         state_issue;
  logic                         state_entry_issue;
  logic                         state_offer_valid;
  logic [     EntryIdWidth-1:0] state_offer_entry;
  logic [        SET_WIDTH-1:0] state_offer_set;
  logic [        WAY_WIDTH-1:0] state_offer_way;
  logic [                  2:0] state_offer_value;
  logic                         state_offer_write_tag;
  logic                         state_offer_write_state;
  logic                         state_offer_lock_set;
  logic                         state_offer_lock_clear;
  logic [        TAG_WIDTH-1:0] state_offer_ptag;
  logic [PARTIAL_TAG_WIDTH-1:0] state_offer_va_hash;
  logic                         state_offer_blocked;
  logic                         state_offer_load;
  logic [       MSHR_COUNT-1:0] state_candidates;

  function automatic logic [MSHR_COUNT-1:0] entry_bit(input logic valid,
                                                      input logic [EntryIdWidth-1:0] entry);
    return valid ? MSHR_COUNT'(1) << entry : '0;
  endfunction

  // Arbitrate the tag probe port
  // Entry requests reach the L1 ports from offer registers, so the round-robin picks and
  // field muxes never meet the tag-port claim or the bank arbiter in their own cycle. Snoop
  // requests come from the snoop unit's step register and go ahead of entry offers.
  // The L1's take depends on the load pipes' AG requests of the same cycle, so it is only
  // registered here. A requester is granted when its probe goes out, and a probe that was not
  // taken goes out again first. The answer comes in the cycle after the take.

  logic                    probe_pick_valid;
  logic [EntryIdWidth-1:0] probe_pick;
  logic                    probe_resend;
  logic                    probe_send_offer;
  logic                    probe_offer_valid;
  logic [EntryIdWidth-1:0] probe_offer_entry;
  logic [   SET_WIDTH-1:0] probe_offer_set;
  logic [   TAG_WIDTH-1:0] probe_offer_ptag;
  logic                    probe_offer_load;
  logic [  MSHR_COUNT-1:0] probe_candidates;
  logic                    probe_sent_valid;
  logic                    probe_sent_snoop;
  logic [EntryIdWidth-1:0] probe_sent_entry;
  logic [   SET_WIDTH-1:0] probe_sent_set;
  logic [   TAG_WIDTH-1:0] probe_sent_ptag;
  logic                    probe_taken_q;

  assign probe_candidates = probe_request & ~entry_bit(probe_offer_valid, probe_offer_entry);

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_probe_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (probe_candidates),
      .advance    (probe_offer_load),
      .grant_valid(probe_pick_valid),
      .grant_index(probe_pick)
  );

  always_comb begin
    probe_resend = probe_sent_valid && !probe_taken_q;
    probe_send_offer = !probe_resend && !snoop_probe_request && probe_offer_valid;
    dc.probe_valid = !rst && (probe_resend || snoop_probe_request || probe_offer_valid);
    if (probe_resend) begin
      dc.probe_snoop = probe_sent_snoop;
      dc.probe_set   = probe_sent_set;
      dc.probe_ptag  = probe_sent_ptag;
    end else if (snoop_probe_request) begin
      dc.probe_snoop = 1'b1;
      dc.probe_set   = snoop_probe_set;
      dc.probe_ptag  = snoop_probe_ptag;
    end else begin
      dc.probe_snoop = 1'b0;
      dc.probe_set   = probe_offer_set;
      dc.probe_ptag  = probe_offer_ptag;
    end
    probe_offer_load  = !probe_offer_valid || probe_send_offer;
    snoop_probe_grant = !rst && !probe_resend && snoop_probe_request;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      probe_grant[m] = !rst && probe_send_offer && (probe_offer_entry == EntryIdWidth'(m));
      probe_resp_mine[m] = dc.probe_resp_valid && !probe_sent_snoop &&
          (probe_sent_entry == EntryIdWidth'(m));
    end
    snoop_probe_resp = dc.probe_resp_valid && probe_sent_snoop;
  end

  // Load the probe offer
  always_ff @(posedge clk) begin
    if (rst) probe_offer_valid <= 1'b0;
    else if (probe_offer_load) probe_offer_valid <= probe_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (probe_offer_load && probe_pick_valid) begin
      probe_offer_entry <= probe_pick;
      probe_offer_set   <= entry_target_set[probe_pick];
      probe_offer_ptag  <= entry_line[probe_pick][LINE_ADDR_WIDTH-1:SET_WIDTH-1];
    end
  end

  // Register the sent probe and its take
  always_ff @(posedge clk) begin
    if (rst) begin
      probe_sent_valid <= 1'b0;
      probe_taken_q    <= 1'b0;
    end else begin
      probe_sent_valid <= dc.probe_valid;
      probe_taken_q    <= dc.probe_valid && dc.probe_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (dc.probe_valid && !probe_resend) begin
      probe_sent_snoop <= dc.probe_snoop;
      probe_sent_entry <= probe_offer_entry;
      probe_sent_set   <= dc.probe_set;
      probe_sent_ptag  <= dc.probe_ptag;
    end
  end

  // Arbitrate the victim port
  // The victim offer also moves on when its entry stops asking, because a read-ahead ends
  // without a take when the probe finds the line

  logic                    victim_pick_valid;
  logic [EntryIdWidth-1:0] victim_pick;
  logic                    victim_take;
  logic                    victim_clean_drop;
  logic                    victim_offer_valid;
  logic [EntryIdWidth-1:0] victim_offer_entry;
  logic [   SET_WIDTH-1:0] victim_offer_set;
  logic                    victim_offer_load;
  logic [  MSHR_COUNT-1:0] victim_candidates;

  assign victim_candidates = victim_request & ~entry_bit(victim_offer_valid, victim_offer_entry);

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_victim_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (victim_candidates),
      .advance    (victim_offer_load),
      .grant_valid(victim_pick_valid),
      .grant_index(victim_pick)
  );

  always_comb begin
    // Keep victim takes out of an upgrade mark's cycle, so that the load notice carries one line
    dc.victim_valid = !rst && victim_offer_valid && !snoop_hold && !upgrade_mark_request;
    dc.victim_set = victim_offer_set;
    victim_take = dc.victim_valid && dc.victim_ready && victim_choose[victim_offer_entry] &&
        ((dc.victim_state != LINE_MODIFIED) || writeback_free_any);
    dc.victim_take = victim_take;
    writeback_alloc = victim_take && (dc.victim_state == LINE_MODIFIED);
    victim_clean_drop = victim_take &&
        ((dc.victim_state == LINE_SHARED) || (dc.victim_state == LINE_EXCLUSIVE));
    victim_offer_load = !victim_offer_valid || !victim_request[victim_offer_entry] || victim_take;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      victim_taken[m] = victim_take && (victim_offer_entry == EntryIdWidth'(m));
    end
  end

  // Load the victim offer
  always_ff @(posedge clk) begin
    if (rst) victim_offer_valid <= 1'b0;
    else if (victim_offer_load) victim_offer_valid <= victim_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (victim_offer_load && victim_pick_valid) begin
      victim_offer_entry <= victim_pick;
      victim_offer_set   <= victim_set[victim_pick];
    end
  end

  // Tell the entries and the store buffer about lines leaving the cache
  // Send the news a cycle after the state write, from registers, to keep the victim choice out
  // of the store buffer's drain pick. The line state already bars store writes in between.
  always_ff @(posedge clk) begin
    if (rst) begin
      touch_valid <= 1'b0;
      lost_valid  <= 1'b0;
      lost_snoop  <= 1'b0;
    end else begin
      touch_valid <= snoop_touch_valid || writeback_alloc || victim_clean_drop;
      lost_valid  <= snoop_lost_valid || writeback_alloc || victim_clean_drop;
      lost_snoop  <= snoop_lost_valid;
    end
  end

  logic [LINE_ADDR_WIDTH-1:0] touch_line_next;

  assign touch_line_next = snoop_touch_valid ? snoop_touch_line :
      {dc.victim_ptag, dc.victim_set[SET_WIDTH-2:0]};

  always_ff @(posedge clk) begin
    touch_line <= touch_line_next;
  end

  // Tell the loads about the same losses, and about a shared line marked fill-pending for its
  // upgrade. Loads miss on that line from then on, and an invalidation that reaches it before
  // the GetM is answered finds no valid line and sends no notice of its own.
  always_ff @(posedge clk) begin
    if (rst) load_lost_valid <= 1'b0;
    else
      load_lost_valid <= snoop_lost_valid || writeback_alloc || victim_clean_drop || upgrade_mark;
  end

  assign load_lost_snoop = lost_snoop;

  always_ff @(posedge clk) begin
    load_lost_line <= upgrade_mark ? {state_offer_ptag, state_offer_set[SET_WIDTH-2:0]} : touch_line_next;
  end

  assign lost_line = touch_line;

  // Arbitrate the line state port

  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      // An upgrade mark waits while a snoop reads and rewrites line state, and while the news
      // of a state change is still on its way to the entries
      state_eligible[m] = state_request[m] &&
          !((snoop_hold || touch_valid) && (state_value[m] == LINE_FILLING));
    end
    state_candidates = state_eligible & ~entry_bit(state_offer_valid, state_offer_entry);
  end

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_state_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (state_candidates),
      .advance    (state_offer_load),
      .grant_valid(state_pick_valid),
      .grant_index(state_pick)
  );

  // Give the port back when an offered mark must wait, so that installs and unlocks pass it.
  // A mark whose line changed state meanwhile is dropped with it, and its entry starts over.
  assign state_offer_blocked = state_offer_valid && (state_offer_value == LINE_FILLING) &&
      (snoop_hold || touch_valid);

  always_comb begin
    dc.state_valid = !rst && (snoop_state_request || (state_offer_valid && !state_offer_blocked));
    if (snoop_state_request) begin
      dc.state_set = snoop_state_set;
      dc.state_way = snoop_state_way;
      dc.state_value = snoop_state_value;
      dc.state_write_state = 1'b1;
      dc.state_write_tag = 1'b0;
      dc.state_lock_set = 1'b0;
      dc.state_lock_clear = 1'b0;
    end else begin
      dc.state_set = state_offer_set;
      dc.state_way = state_offer_way;
      dc.state_value = state_offer_value;
      dc.state_write_state = state_offer_write_state;
      dc.state_write_tag = state_offer_write_tag;
      dc.state_lock_set = state_offer_lock_set;
      dc.state_lock_clear = state_offer_lock_clear;
    end
    dc.state_ptag = state_offer_ptag;
    dc.state_va_hash = state_offer_va_hash;
    state_issue = dc.state_valid && dc.state_ready;
    state_entry_issue = state_issue && !snoop_state_request;
    state_offer_load = !state_offer_valid || state_entry_issue || state_offer_blocked;
    upgrade_mark_request = !rst && !snoop_state_request && state_offer_valid &&
        !state_offer_blocked && state_offer_write_state && (state_offer_value == LINE_FILLING);
    upgrade_mark = upgrade_mark_request && state_issue;
    snoop_state_grant = state_issue && snoop_state_request;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      state_grant[m] = state_entry_issue && (state_offer_entry == EntryIdWidth'(m));
    end
  end

  // Load the state offer
  always_ff @(posedge clk) begin
    if (rst) state_offer_valid <= 1'b0;
    else if (state_offer_load) state_offer_valid <= state_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (state_offer_load && state_pick_valid) begin
      state_offer_entry       <= state_pick;
      state_offer_set         <= entry_target_set[state_pick];
      state_offer_way         <= entry_target_way[state_pick];
      state_offer_value       <= state_value[state_pick];
      state_offer_write_tag   <= state_write_tag[state_pick];
      state_offer_write_state <= state_write_state[state_pick];
      state_offer_lock_set    <= state_lock_set[state_pick];
      state_offer_lock_clear  <= state_lock_clear[state_pick];
      state_offer_ptag        <= entry_line[state_pick][LINE_ADDR_WIDTH-1:SET_WIDTH-1];
      state_offer_va_hash     <= entry_va_hash[state_pick];
    end
  end

  // Arbitrate the fill data port
  // The second beat of a line follows its first directly when it has already arrived

  logic                    fill_pick_valid;
  logic [EntryIdWidth-1:0] fill_pick_index;
  logic                    fill_issue;
  logic [ UrgentWidth-1:0] fill_wait;
  logic                    fill_offer_valid;
  logic [EntryIdWidth-1:0] fill_offer_entry;
  logic [   SET_WIDTH-1:0] fill_offer_set;
  logic [   WAY_WIDTH-1:0] fill_offer_way;
  logic                    fill_offer_beat;
  logic                    fill_offer_load;
  logic                    fill_offer_second;
  logic [  MSHR_COUNT-1:0] fill_candidates;

  assign fill_candidates = fill_request & ~entry_bit(fill_offer_valid, fill_offer_entry);

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_fill_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (fill_candidates),
      .advance    (fill_offer_load && !fill_offer_second),
      .grant_valid(fill_pick_valid),
      .grant_index(fill_pick_index)
  );

  always_comb begin
    dc.fill_valid = !rst && fill_offer_valid;
    dc.fill_set = fill_offer_set;
    dc.fill_way = fill_offer_way;
    dc.fill_beat = fill_offer_beat;
    dc.fill_urgent = (fill_wait == FillUrgentCycles);
    fill_issue = dc.fill_valid && dc.fill_ready;
    fill_offer_load = !fill_offer_valid || fill_issue;
    fill_offer_second = fill_issue && !fill_offer_beat && fill_second_ready[fill_offer_entry];
    for (int m = 0; m < MSHR_COUNT; m++) begin
      fill_grant[m] = fill_issue && (fill_offer_entry == EntryIdWidth'(m));
    end
  end

  // Load the fill offer
  always_ff @(posedge clk) begin
    if (rst) fill_offer_valid <= 1'b0;
    else if (fill_offer_load) fill_offer_valid <= fill_offer_second || fill_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (fill_offer_second) begin
      fill_offer_beat <= 1'b1;
    end else if (fill_offer_load && fill_pick_valid) begin
      fill_offer_entry <= fill_pick_index;
      fill_offer_set   <= entry_target_set[fill_pick_index];
      fill_offer_way   <= entry_target_way[fill_pick_index];
      fill_offer_beat  <= fill_beat[fill_pick_index];
    end
  end

  // Count lost cycles across queued fills
  always_ff @(posedge clk) begin
    if (rst || !dc.fill_valid) begin
      fill_wait <= '0;
    end else if (!fill_issue && !dc.fill_urgent) begin
      fill_wait <= fill_wait + 1'b1;
    end
  end

  // Arbitrate the line read port

  logic [     OwnerDepth-1:0]                reader_snoop;
  logic [     OwnerDepth-1:0][WbIdWidth-1:0] reader_entry;
  logic [OwnerIndexWidth-1:0]                reader_head;
  logic [OwnerIndexWidth-1:0]                reader_tail;
  logic [OwnerCountWidth-1:0]                reader_count;
  logic                                      read_issue;

  always_comb begin
    logic room;
    room = (reader_count != OwnerCountWidth'(OwnerDepth));
    dc.read_valid = !rst && room && (snoop_read_request || writeback_read_request);
    dc.read_snoop = snoop_read_request;
    dc.read_set = snoop_read_request ? snoop_read_set : writeback_read_set;
    dc.read_way = snoop_read_request ? snoop_read_way : writeback_read_way;
    dc.read_beat = snoop_read_request ? snoop_read_beat : writeback_read_beat;
    read_issue = dc.read_valid && dc.read_ready;
    snoop_read_grant = read_issue && snoop_read_request;
    writeback_read_grant = read_issue && !snoop_read_request;
    snoop_read_resp = dc.read_resp_valid && reader_snoop[reader_head];
    writeback_resp_valid = dc.read_resp_valid && !reader_snoop[reader_head];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reader_head  <= '0;
      reader_tail  <= '0;
      reader_count <= '0;
    end else begin
      if (read_issue) begin
        reader_tail <= reader_tail + 1'b1;
      end
      if (dc.read_resp_valid) begin
        reader_head <= reader_head + 1'b1;
      end
      reader_count <= reader_count + OwnerCountWidth'(read_issue) -
          OwnerCountWidth'(dc.read_resp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      reader_snoop[reader_tail] <= snoop_read_request;
      reader_entry[reader_tail] <= writeback_read_id;
    end
  end

  assign fill_pick = fill_offer_entry;
  assign fill_pick_beat = fill_offer_beat;
  assign fill_release = fill_issue && fill_offer_beat;
  assign dc.fill_data = fill_data;
  assign writeback_resp_id = reader_entry[reader_head];

endmodule

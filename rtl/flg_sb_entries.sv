// Store buffer entry state

module flg_sb_entries
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Committed stores from the SQ head
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [LINE_ADDR_WIDTH-1:0] push_line,
    input  logic                       push_va_bit,
    input  logic                       push_uncached,
    input  logic                       epoch_start,
    output logic                       push_fire,
    output logic                       push_alloc,
    output logic [     SB_ENTRIES-1:0] line_enable,
    output logic [     SB_ENTRIES-1:0] data_enable,

    // Entries
    output logic      [SB_ENTRIES-1:0]                      entry_valid,
    output sb_state_e [SB_ENTRIES-1:0]                      entry_state,
    output logic      [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    output logic      [SB_ENTRIES-1:0][      SET_WIDTH-1:0] entry_set,
    output logic      [SB_ENTRIES-1:0][      WAY_WIDTH-1:0] entry_way,
    output logic      [SB_ENTRIES-1:0]                      entry_uncached,
    output logic      [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] older,
    input  logic      [SB_ENTRIES-1:0][     DATA_BANKS-1:0] entry_stored_banks,
    output logic      [SB_ENTRIES-1:0][     DATA_BANKS-1:0] pending_banks,
    output logic      [SB_ENTRIES-1:0]                      owned,
    output logic      [SB_ENTRIES-1:0]                      eligible,
    output logic      [SB_ENTRIES-1:0]                      still_waiting,
    output logic                                            empty,
    output logic      [SB_ENTRIES-1:0]                      fwd_valid,

    // Grants and losses of lines
    input  logic                       grant_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] grant_line,
    input  logic [      SET_WIDTH-1:0] grant_set,
    input  logic [      WAY_WIDTH-1:0] grant_way,
    input  logic                       grant_error,
    input  logic                       lost_valid,
    input  logic                       lost_snoop,
    input  logic [LINE_ADDR_WIDTH-1:0] lost_line,
    input  logic                       lost_search,
    input  logic [LINE_ADDR_WIDTH-1:0] lost_lookup,
    input  logic                       put_error,
    output logic [     SB_ENTRIES-1:0] grant_hit,
    output logic [     SB_ENTRIES-1:0] lost_hit,

    // GetM offer
    input logic                       getm_fire,
    input logic [LINE_ADDR_WIDTH-1:0] getm_line,
    input logic [     SB_ENTRIES-1:0] getm_line_hit,

    // Tag probe
    input logic                    probe_answer,
    input logic [SbIndexWidth-1:0] probe_index,
    input logic                    probe_owned,
    input logic                    probe_lost,
    input logic                    probe_line_waiting,
    input logic                    probe_offer_load,
    input logic [  SB_ENTRIES-1:0] probe_choice,
    input logic                    probe_resp_hit,
    input logic [   SET_WIDTH-1:0] probe_resp_set,
    input logic [   WAY_WIDTH-1:0] probe_resp_way,

    // Lane writes in flight
    input logic [  SB_ENTRIES-1:0] drain_pick,
    input logic [  BANK_WIDTH-1:0] drain_bank,
    input logic                    ahead_load,
    input logic                    ahead_valid,
    input logic [SbIndexWidth-1:0] ahead_index,
    input logic [  BANK_WIDTH-1:0] ahead_bank,
    input logic                    ahead_drop,
    input logic                    request_valid,
    input logic [SbIndexWidth-1:0] request_index,
    input logic [  BANK_WIDTH-1:0] request_bank,
    input logic                    request_drop,
    input logic                    merge_read_valid,
    input logic                    merge_write_valid,
    input logic [SbIndexWidth-1:0] merge_index,

    // Uncached offer and its end
    input logic                    uncached_accept,
    input logic [SbIndexWidth-1:0] uncached_offer_index,
    input logic                    uncached_done_valid,
    input logic [SbIndexWidth-1:0] uncached_done_index,

    // Granted line used, and events
    output logic                       used_valid,
    output logic [LINE_ADDR_WIDTH-1:0] used_line,
    output logic [                1:0] evt_store_error,
    output logic                       evt_full_search
);

  logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] entry_bank_issued;
  logic [SB_ENTRIES-1:0]                 entry_current;
  logic [SB_ENTRIES-1:0]                 entry_granted;
  logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] depends;
  logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] earlier_epoch;
  logic [SB_ENTRIES-1:0]                 closed_epochs;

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

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    owned[entry] = entry_valid[entry] && entry_state[entry] == SB_OWNED;
  end

  // Find the entries that may drain
  logic [SB_ENTRIES-1:0] blocked;
  logic [SB_ENTRIES-1:0] draining;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      blocked[entry] = |(earlier_epoch[entry] & entry_valid);
      eligible[entry] = entry_valid[entry] && !blocked[entry] &&
          (depends[entry] & entry_valid) == '0;
      for (int bank = 0; bank < DATA_BANKS; bank++)
      pending_banks[entry][bank] = entry_stored_banks[entry][bank] &&
            !entry_bank_issued[entry][bank];
      draining[entry] = |entry_bank_issued[entry];
    end
  end

  // Compare broadcast lines with every entry
  logic [SB_ENTRIES-1:0] push_line_hit;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      push_line_hit[entry] = entry_valid[entry] && !entry_uncached[entry] && !push_uncached &&
          entry_line[entry] == push_line;
      grant_hit[entry] = grant_valid && entry_valid[entry] && !entry_uncached[entry] &&
          entry_line[entry] == grant_line;
      lost_hit[entry] = lost_search && entry_valid[entry] && !entry_uncached[entry] &&
          entry_line[entry] == lost_lookup;
    end
  end

  // Coalesce or allocate
  logic [SB_ENTRIES-1:0] coalesce_hit;
  logic [SB_ENTRIES-1:0] alloc_onehot;
  logic [SB_ENTRIES-1:0] owned_source;
  logic                  push_coalesce;
  logic                  push_waiting;
  logic [SB_ENTRIES-1:0] waiting_entries;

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
    push_waiting  = |(push_line_hit & still_waiting) || (getm_fire && getm_line == push_line);
    alloc_onehot  = first_one(~entry_valid);
    push_ready    = |coalesce_hit || |alloc_onehot;
    push_fire     = push_valid && push_ready;
    push_coalesce = push_fire && |coalesce_hit;
    push_alloc    = push_fire && !(|coalesce_hit);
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
    if (|retire) used_line <= retire_line;
  end

  assign used_valid = !rst && used_valid_q;

  // Count full searches of the lost line
  always_ff @(posedge clk) begin
    if (rst) evt_full_search <= 1'b0;
    else evt_full_search <= lost_snoop && lost_search;
  end

  // Name the payload write enables
  assign line_enable = alloc_onehot & {SB_ENTRIES{push_alloc}};
  assign data_enable = line_enable | (coalesce_hit & {SB_ENTRIES{push_coalesce}});

  // Drop waiting entries on a grant error
  logic [SB_ENTRIES-1:0] entry_drop;
  logic [SB_ENTRIES-1:0] first_for_line;
  logic [SB_ENTRIES-1:0] uncached_retire;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      entry_drop[entry] = grant_hit[entry] && grant_error && entry_state[entry] == SB_WAIT_GRANT;
      first_for_line[entry] = (depends[entry] & entry_valid) == '0;
      uncached_retire[entry] = uncached_done_valid && uncached_done_index == SbIndexWidth'(entry);
    end
  end

  // Count dropped stores and writeback errors together
  // The grant broadcast also carries the atomics unit's grants, so a grant error is counted only
  // when it drops an entry here.
  logic [1:0] error_count;

  assign error_count = 2'(|entry_drop) + 2'(put_error);

  // Mark the entries of closed epochs
  always_ff @(posedge clk) begin
    if (rst) closed_epochs <= '0;
    else if (epoch_start) closed_epochs <= entry_valid;
    else if (push_alloc) closed_epochs <= closed_epochs & ~alloc_onehot;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid     <= '0;
      evt_store_error <= '0;
    end else begin
      evt_store_error <= error_count;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        if (retire[entry] || entry_drop[entry] || uncached_retire[entry])
          entry_valid[entry] <= 1'b0;
        else if (push_alloc && alloc_onehot[entry]) entry_valid[entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      // Track ownership
      if (push_alloc && alloc_onehot[entry] && push_uncached) begin
        entry_state[entry] <= SB_UNCACHED;
      end else if (push_alloc && alloc_onehot[entry]) begin
        if (grant_valid && !grant_error && grant_line == push_line &&
            !(lost_valid && lost_line == push_line)) begin
          entry_state[entry] <= SB_OWNED;
          entry_set[entry]   <= grant_set;
          entry_way[entry]   <= grant_way;
        end else if (|owned_source && !(lost_valid && lost_line == push_line)) begin
          entry_state[entry] <= SB_OWNED;
          entry_set[entry]   <= entry_set[encode(first_one(owned_source))];
          entry_way[entry]   <= entry_way[encode(first_one(owned_source))];
        end else begin
          entry_state[entry] <= push_waiting ? SB_WAIT_GRANT : SB_PROBE;
          entry_set[entry]   <= {push_va_bit, push_line[SET_WIDTH-2:0]};
        end
      end else if (entry_valid[entry]) begin
        if (grant_hit[entry] && !grant_error && entry_state[entry] != SB_OWNED) begin
          entry_state[entry] <= lost_hit[entry] ? SB_LOST : SB_OWNED;
          entry_set[entry]   <= grant_set;
          entry_way[entry]   <= grant_way;
        end else if (lost_hit[entry] && entry_state[entry] == SB_OWNED) begin
          entry_state[entry] <= SB_LOST;
        end else if (probe_answer && probe_index == SbIndexWidth'(entry)) begin
          if (probe_owned) begin
            entry_state[entry] <= SB_OWNED;
            entry_set[entry]   <= probe_resp_set;
            entry_way[entry]   <= probe_resp_way;
          end else if (probe_lost) begin
            entry_state[entry] <= SB_PROBE;
          end else begin
            entry_state[entry] <= probe_line_waiting ? SB_WAIT_GRANT : SB_GETM;
            if (probe_resp_hit) entry_set[entry] <= probe_resp_set;
          end
        end else if (probe_offer_load && probe_choice[entry] && !grant_hit[entry]) begin
          entry_state[entry] <= SB_PROBING;
        end else if (getm_fire && getm_line_hit[entry]) begin
          entry_state[entry] <= SB_WAIT_GRANT;
        end else if (entry_state[entry] == SB_LOST && eligible[entry] &&
                     |pending_banks[entry]) begin
          entry_state[entry] <= SB_PROBE;
        end else if (uncached_accept && uncached_offer_index == SbIndexWidth'(entry)) begin
          entry_state[entry] <= SB_UNCACHED_SENT;
        end
      end

      // The oldest entry of a granted line reports when it has drained
      if (push_alloc && alloc_onehot[entry]) entry_granted[entry] <= 1'b0;
      else if (grant_hit[entry] && !grant_error && first_for_line[entry] &&
               entry_state[entry] != SB_OWNED)
        entry_granted[entry] <= 1'b1;

      // Write line, banks and epoch
      if (line_enable[entry]) begin
        entry_line[entry]        <= push_line;
        entry_bank_issued[entry] <= '0;
        entry_current[entry]     <= 1'b1;
        entry_uncached[entry]    <= push_uncached;
      end else begin
        if (ahead_load && drain_pick[entry]) entry_bank_issued[entry][drain_bank] <= 1'b1;
        if (request_drop && request_index == SbIndexWidth'(entry))
          entry_bank_issued[entry][request_bank] <= 1'b0;
        if (ahead_drop && ahead_index == SbIndexWidth'(entry))
          entry_bank_issued[entry][ahead_bank] <= 1'b0;
        if (epoch_start) entry_current[entry] <= 1'b0;
      end

      // Record age, same-line order and older epochs
      // Each entry lists the older-epoch entries it waits for, so the boundary holds when the
      // first entry of an epoch is dropped on a grant error while an older epoch still waits.
      if (push_alloc && alloc_onehot[entry]) begin
        older[entry]         <= '0;
        depends[entry]       <= push_line_hit & ~retire;
        earlier_epoch[entry] <= closed_epochs & entry_valid;
      end else begin
        if (push_alloc) begin
          older[entry]         <= older[entry] | alloc_onehot;
          earlier_epoch[entry] <= earlier_epoch[entry] & ~alloc_onehot;
        end
        if (|retire) depends[entry] <= depends[entry] & ~retire;
      end
    end
  end

  assign empty     = entry_valid == '0;
  assign fwd_valid = entry_valid & ~entry_uncached;

endmodule

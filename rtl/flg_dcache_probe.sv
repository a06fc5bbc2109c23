// L1 probe and victim answers

module flg_dcache_probe
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int TagCopies = 2,
    localparam int MergeSlots = 3
) (
    input logic clk,
    input logic rst,

    input logic [      L1_SETS-1:0][  L1_WAYS-1:0][        2:0]                line_state,
    input logic [      L1_SETS-1:0][  L1_WAYS-1:0]                             line_lock,
    input logic [      L1_WAYS-1:0][          2:0]                             victim_row_state,
    input logic [      L1_WAYS-1:0]                                            victim_row_lock,
    input logic [TAG_SET_BANKS-1:0][TagCopies-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] tag_rdata,

    // Lines between a merge read and its write, and the line an atomic holds
    input logic [MergeSlots-1:0]                merge_valid,
    input logic [MergeSlots-1:0][SET_WIDTH-1:0] merge_set,
    input logic [MergeSlots-1:0][WAY_WIDTH-1:0] merge_way,

    // Miss-handling probe
    input  logic                 fill_take,
    input  logic [SET_WIDTH-1:0] fill_set,
    input  logic [TAG_WIDTH-1:0] fill_ptag,
    output logic                 fill_resp_valid,
    output logic                 fill_resp_hit,
    output logic [SET_WIDTH-1:0] fill_resp_set,
    output logic [WAY_WIDTH-1:0] fill_resp_way,
    output logic [          2:0] fill_resp_state,
    output logic                 fill_resp_locked,

    // Store-buffer probe
    input  logic                 store_take,
    input  logic [SET_WIDTH-1:0] store_set,
    input  logic [TAG_WIDTH-1:0] store_ptag,
    output logic                 store_resp_valid,
    output logic                 store_resp_hit,
    output logic [SET_WIDTH-1:0] store_resp_set,
    output logic [WAY_WIDTH-1:0] store_resp_way,
    output logic [          2:0] store_resp_state,

    // Victim choice
    input  logic                 victim_read,
    input  logic                 victim_valid,
    input  logic [SET_WIDTH-1:0] victim_set,
    input  logic                 victim_found,
    input  logic [WAY_WIDTH-1:0] victim_way,
    input  logic [  L1_WAYS-1:0] victim_guard,
    output logic [  L1_WAYS-1:0] victim_exclude,
    output logic [SET_WIDTH-1:0] choice_set,
    output logic [WAY_WIDTH-1:0] choice_way,
    input  logic                 choice_guard,
    output logic                 victim_ready,
    output logic [          2:0] victim_state,
    output logic [TAG_WIDTH-1:0] victim_ptag,

    output logic [1:0][TagCopies-1:0][L1_WAYS-1:0] probe_hits
);

  localparam int SetBankWidth = $clog2(TAG_SET_BANKS);

  function automatic logic line_valid(input logic [2:0] state);
    return state == LINE_SHARED || state == LINE_EXCLUSIVE || state == LINE_MODIFIED;
  endfunction

  function automatic logic [2:0] state_at(input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] states,
                                          input logic [SET_WIDTH-1:0] set,
                                          input logic [WAY_WIDTH-1:0] way);
    logic [2:0] state;
    state = LINE_INVALID;
    for (int index = 0; index < L1_WAYS; index++) begin
      if (way == WAY_WIDTH'(index)) state = states[set][index];
    end
    return state;
  endfunction

  // Find a line locked in its row or held by a merge slot
  function automatic logic row_locked(input logic [L1_WAYS-1:0] row_lock,
                                      input logic [WAY_WIDTH-1:0] way);
    logic locked;
    locked = 1'b0;
    for (int index = 0; index < L1_WAYS; index++) begin
      if (way == WAY_WIDTH'(index)) locked = row_lock[index];
    end
    return locked;
  endfunction

  function automatic logic slot_match(
      input logic [MergeSlots-1:0] slot_valid, input logic [MergeSlots-1:0][SET_WIDTH-1:0] slot_set,
      input logic [MergeSlots-1:0][WAY_WIDTH-1:0] slot_way, input logic [SET_WIDTH-1:0] set,
      input logic [WAY_WIDTH-1:0] way);
    logic match;
    match = 1'b0;
    for (int slot = 0; slot < MergeSlots; slot++) begin
      if (slot_valid[slot] && slot_set[slot] == set && slot_way[slot] == way) match = 1'b1;
    end
    return match;
  endfunction

  function automatic logic locked_at(
      input logic [L1_SETS-1:0][L1_WAYS-1:0] locks, input logic [MergeSlots-1:0] slot_valid,
      input logic [MergeSlots-1:0][SET_WIDTH-1:0] slot_set,
      input logic [MergeSlots-1:0][WAY_WIDTH-1:0] slot_way, input logic [SET_WIDTH-1:0] set,
      input logic [WAY_WIDTH-1:0] way);
    return row_locked(locks[set], way) || slot_match(slot_valid, slot_set, slot_way, set, way);
  endfunction

  logic [1:0]                probe_q;
  logic [1:0][SET_WIDTH-1:0] probe_set_q;
  logic [1:0][TAG_WIDTH-1:0] probe_tag_q;
  logic [1:0]                resp_hit;
  logic [1:0][SET_WIDTH-1:0] resp_set;
  logic [1:0][WAY_WIDTH-1:0] resp_way;

  // Hold the probe for the answer cycle
  always_ff @(posedge clk) begin
    if (rst) probe_q <= '0;
    else probe_q <= {store_take, fill_take};
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      probe_set_q[0] <= fill_set;
      probe_tag_q[0] <= fill_ptag;
    end
    if (store_take) begin
      probe_set_q[1] <= store_set;
      probe_tag_q[1] <= store_ptag;
    end
  end

  // Compare both alias sets, copy 1 holding the set with bit 6 inverted
  always_comb begin
    for (int source = 0; source < 2; source++) begin
      for (int copy = 0; copy < TagCopies; copy++) begin
        for (int way = 0; way < L1_WAYS; way++) begin
          probe_hits[source][copy][way] =
              line_valid(line_state[alias_set(probe_set_q[source], copy==1)][way]) &&
              tag_rdata[probe_set_q[source][SetBankWidth-1:0]][copy][way] == probe_tag_q[source];
        end
      end
      resp_hit[source] = |probe_hits[source];
      resp_set[source] = probe_set_q[source];
      resp_way[source] = '0;
      for (int copy = TagCopies - 1; copy >= 0; copy--) begin
        for (int way = L1_WAYS - 1; way >= 0; way--) begin
          if (probe_hits[source][copy][way]) begin
            resp_set[source] = alias_set(probe_set_q[source], copy == 1);
            resp_way[source] = WAY_WIDTH'(way);
          end
        end
      end
    end
  end

  assign fill_resp_valid = probe_q[0];
  assign fill_resp_hit = resp_hit[0];
  assign fill_resp_set = resp_set[0];
  assign fill_resp_way = resp_way[0];
  assign fill_resp_state = resp_hit[0] ? state_at(
      line_state, resp_set[0], resp_way[0]
  ) : LINE_INVALID;
  assign fill_resp_locked = resp_hit[0] && locked_at(
      line_lock, merge_valid, merge_set, merge_way, resp_set[0], resp_way[0]
  );

  assign store_resp_valid = probe_q[1];
  assign store_resp_hit = resp_hit[1];
  assign store_resp_set = resp_set[1];
  assign store_resp_way = resp_way[1];
  assign store_resp_state = resp_hit[1] ? state_at(
      line_state, resp_set[1], resp_way[1]
  ) : LINE_INVALID;

  // Answer a victim request once its set's tags have been read
  logic                 victim_read_q;
  logic [SET_WIDTH-1:0] victim_read_set_q;
  logic [TAG_WIDTH-1:0] victim_ptag_now;

  always_ff @(posedge clk) begin
    if (rst) victim_read_q <= 1'b0;
    else victim_read_q <= victim_read;
  end

  always_ff @(posedge clk) begin
    if (victim_read) victim_read_set_q <= victim_set;
  end

  always_comb begin
    for (int way = 0; way < L1_WAYS; way++) begin
      victim_exclude[way] = line_state[victim_set][way] == LINE_FILLING || victim_guard[way] ||
          locked_at(line_lock, merge_valid, merge_set, merge_way, victim_set, WAY_WIDTH'(way));
    end
    victim_ptag_now = '0;
    for (int way = 0; way < L1_WAYS; way++) begin
      if (victim_way == WAY_WIDTH'(way)) begin
        victim_ptag_now = tag_rdata[victim_set[SetBankWidth-1:0]][1][way];
      end
    end
  end

  // Choose the victim a cycle after its tag read, and offer it a cycle later from registers
  // The take then never sees the replacement walk in its own cycle. A choice whose way became
  // fill-pending, locked or wanted by a store or state write meanwhile is not offered.
  logic                 choice_now;
  logic                 choice_valid_q;
  logic [SET_WIDTH-1:0] choice_set_q;
  logic [WAY_WIDTH-1:0] choice_way_q;
  logic [TAG_WIDTH-1:0] choice_ptag_q;
  logic                 choice_excluded;

  assign choice_now = victim_valid && victim_read_q && victim_read_set_q == victim_set &&
      victim_found;

  always_ff @(posedge clk) begin
    if (rst) choice_valid_q <= 1'b0;
    else choice_valid_q <= choice_now;
  end

  always_ff @(posedge clk) begin
    if (choice_now) begin
      choice_set_q  <= victim_set;
      choice_way_q  <= victim_way;
      choice_ptag_q <= victim_ptag_now;
    end
  end

  // Read the choice's state and lock from the victim set's registered row. A valid choice was
  // made from last cycle's victim set, which is the set of that row.
  logic [2:0] choice_state;
  logic       choice_locked;

  always_comb begin
    choice_state = LINE_INVALID;
    for (int way = 0; way < L1_WAYS; way++) begin
      if (choice_way_q == WAY_WIDTH'(way)) begin
        choice_state = victim_row_state[way];
      end
    end
    choice_locked = row_locked(victim_row_lock, choice_way_q) ||
        slot_match(merge_valid, merge_set, merge_way, choice_set_q, choice_way_q);
  end

  assign choice_excluded = choice_state == LINE_FILLING || choice_locked || choice_guard;
  assign victim_ready = !rst && victim_valid && choice_valid_q && choice_set_q == victim_set &&
      !choice_excluded;
  assign victim_state = choice_state;
  assign victim_ptag = choice_ptag_q;
  assign choice_set = choice_set_q;
  assign choice_way = choice_way_q;

endmodule

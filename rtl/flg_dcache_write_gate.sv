// L1 store write gate

module flg_dcache_write_gate
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int StorePlaces = 3
) (
    input logic clk,
    input logic rst,

    input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state,

    // Store port requests
    input logic                  write_valid,
    input logic [ SET_WIDTH-1:0] write_set,
    input logic [ WAY_WIDTH-1:0] write_way,
    input logic                  merge_valid,
    input logic [ SET_WIDTH-1:0] merge_set,
    input logic [ WAY_WIDTH-1:0] merge_way,
    input logic [BANK_WIDTH-1:0] merge_bank,
    input logic                  merge_take,
    input logic [ SET_WIDTH-1:0] next_set,
    input logic [ WAY_WIDTH-1:0] next_way,

    // State writes, probes and victim takes of miss handling
    input logic                 state_valid,
    input logic                 state_take,
    input logic                 state_write_state,
    input logic [SET_WIDTH-1:0] state_set,
    input logic [WAY_WIDTH-1:0] state_way,
    input logic [          2:0] state_value,
    input logic                 probe_take,
    input logic                 probe_snoop,
    input logic [SET_WIDTH-2:0] probe_pair,
    input logic                 victim_take,
    input logic [SET_WIDTH-1:0] victim_set,
    input logic [SET_WIDTH-1:0] choice_set,
    input logic [WAY_WIDTH-1:0] choice_way,

    // Line the atomics hold
    input logic                 lock_valid,
    input logic [SET_WIDTH-1:0] lock_set,
    input logic [WAY_WIDTH-1:0] lock_way,

    // Requests let through at the bank arbiter
    output logic write_owned,
    output logic merge_allowed,

    // Ways the victim choice keeps off
    output logic [L1_WAYS-1:0] victim_guard,
    output logic               choice_guard,

    // Recorded store places
    output logic [StorePlaces-1:0][SET_WIDTH-1:0] place_set_q,
    output logic [StorePlaces-1:0][WAY_WIDTH-1:0] place_way_q,
    output logic [StorePlaces-1:0]                place_owned_q,
    output logic [StorePlaces-1:0]                place_taken_q,

    // Merge write slots
    output logic                  reserve_next_valid_q,
    output logic [BANK_WIDTH-1:0] reserve_next_bank_q,
    output logic [ SET_WIDTH-1:0] reserve_next_set_q,
    output logic [ WAY_WIDTH-1:0] reserve_next_way_q,
    output logic                  reserve_now_valid_q,
    output logic [BANK_WIDTH-1:0] reserve_now_bank_q,
    output logic [ SET_WIDTH-1:0] reserve_now_set_q,
    output logic [ WAY_WIDTH-1:0] reserve_now_way_q
);

  function automatic logic line_owned(input logic [2:0] state);
    return state == LINE_EXCLUSIVE || state == LINE_MODIFIED;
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

  // Hold store writes and merge reads off a line that is not owned
  // No probe answer or victim choice reaches the bank arbiter in its own cycle. The victim
  // choice keeps off the ways that the store buffer and the state port ask for instead. A
  // merge read also waits while a probe answer for its set pair is out, because a snoop acts
  // on that answer's lock flag, and in the cycle after, in which the snoop writes the line
  // state, because the merge write two cycles later would land in a line already taken away.
  logic                 fill_probe_q;
  logic                 snoop_probe_q;
  logic [SET_WIDTH-2:0] fill_probe_pair_q;
  logic                 fill_probe_late_q;
  logic [SET_WIDTH-2:0] fill_probe_late_pair_q;
  logic                 merge_locked;
  logic                 write_locked;
  logic                 write_taken_away;

  assign merge_locked = lock_valid && lock_set == merge_set && lock_way == merge_way;
  assign write_locked = lock_valid && lock_set == write_set && lock_way == write_way;
  assign write_taken_away = state_valid && state_write_state && state_set == write_set &&
      state_way == write_way && state_value != LINE_EXCLUSIVE && state_value != LINE_MODIFIED;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_probe_q      <= 1'b0;
      snoop_probe_q     <= 1'b0;
      fill_probe_late_q <= 1'b0;
    end else begin
      fill_probe_q      <= probe_take;
      snoop_probe_q     <= probe_take && probe_snoop;
      fill_probe_late_q <= fill_probe_q;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_take) fill_probe_pair_q <= probe_pair;
    if (fill_probe_q) fill_probe_late_pair_q <= fill_probe_pair_q;
  end

  // Record the places the store port can name next cycle, with their ownership
  // A write or merge read goes ahead only at a place recorded a cycle earlier, whose ownership
  // already includes that cycle's state write and victim take, so no request reads the line
  // state through a set and way mux in its own cycle. A request elsewhere waits a cycle.
  logic [StorePlaces-1:0][SET_WIDTH-1:0] place_set;
  logic [StorePlaces-1:0][WAY_WIDTH-1:0] place_way;
  logic [StorePlaces-1:0]                place_owned;
  logic                                  merge_owned;

  assign place_set = {next_set, merge_set, write_set};
  assign place_way = {next_way, merge_way, write_way};

  always_comb begin
    for (int place = 0; place < StorePlaces; place++) begin
      place_owned[place] = line_owned(state_at(line_state, place_set[place], place_way[place]));
      if (state_take && state_write_state && state_set == place_set[place] &&
          state_way == place_way[place] && int'(place_way[place]) < L1_WAYS)
        place_owned[place] = line_owned(state_value);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      place_owned_q <= '0;
      place_taken_q <= '0;
    end else begin
      place_owned_q <= place_owned;
      for (int place = 0; place < StorePlaces; place++) begin
        place_taken_q[place] <= victim_take && victim_set == place_set[place] &&
            choice_way == place_way[place];
      end
    end
  end

  always_ff @(posedge clk) begin
    place_set_q <= place_set;
    place_way_q <= place_way;
  end

  always_comb begin
    write_owned = 1'b0;
    merge_owned = 1'b0;
    for (int place = 0; place < StorePlaces; place++) begin
      if (place_owned_q[place] && !place_taken_q[place]) begin
        if (place_set_q[place] == write_set && place_way_q[place] == write_way) write_owned = 1'b1;
        if (place_set_q[place] == merge_set && place_way_q[place] == merge_way) merge_owned = 1'b1;
      end
    end

    // Keep store writes off a line from a snoop's probe answer to its state write
    // The snoop answers with data only for a line it found in M, so a write that turned E
    // into M in those two cycles would be lost. A line the atomics hold is answered as
    // locked, and the snoop then probes again instead of writing the state.
    if (!write_locked && snoop_probe_q && fill_probe_pair_q == write_set[SET_WIDTH-2:0]) begin
      write_owned = 1'b0;
    end
    if (write_taken_away) write_owned = 1'b0;
  end

  always_comb begin
    merge_allowed = merge_owned;
    // Let a merge read of the line that an atomic holds go ahead, because every probe answer
    // for that line carries the lock, and a snoop that keeps probing it would stall the atomic
    if (!merge_locked && fill_probe_q && fill_probe_pair_q == merge_set[SET_WIDTH-2:0]) begin
      merge_allowed = 1'b0;
    end
    if (!merge_locked && fill_probe_late_q &&
        fill_probe_late_pair_q == merge_set[SET_WIDTH-2:0]) begin
      merge_allowed = 1'b0;
    end
  end

  // Keep the victim off ways that stores or a state write want now
  always_comb begin
    choice_guard = (write_valid && write_set == choice_set && write_way == choice_way) ||
        (merge_valid && merge_set == choice_set && merge_way == choice_way) ||
        (state_valid && state_write_state && state_set == choice_set && state_way == choice_way);
    for (int way = 0; way < L1_WAYS; way++) begin
      victim_guard[way] =
          (write_valid && write_set == victim_set && write_way == WAY_WIDTH'(way)) ||
          (merge_valid && merge_set == victim_set && merge_way == WAY_WIDTH'(way)) ||
          (state_valid && state_write_state && state_set == victim_set &&
           state_way == WAY_WIDTH'(way));
    end
  end

  // Merge write slot two cycles after the read
  always_ff @(posedge clk) begin
    if (rst) begin
      reserve_next_valid_q <= 1'b0;
      reserve_now_valid_q  <= 1'b0;
    end else begin
      reserve_next_valid_q <= merge_take;
      reserve_now_valid_q  <= reserve_next_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      reserve_next_bank_q <= merge_bank;
      reserve_next_set_q  <= merge_set;
      reserve_next_way_q  <= merge_way;
    end
    if (reserve_next_valid_q) begin
      reserve_now_bank_q <= reserve_next_bank_q;
      reserve_now_set_q  <= reserve_next_set_q;
      reserve_now_way_q  <= reserve_next_way_q;
    end
  end

endmodule

// L1 data cache checker

module flg_dcache_checker
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int MacrosPerLane = L1_WAYS / 2,
    localparam int TagCopies = 2
) (
    input logic clk,
    input logic rst,

    input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state,

    // Load pipes
    input logic [LOAD_PIPES-1:0]                     tlb_read,
    input logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] tlb_set_q,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] predict_way,
    input logic [LOAD_PIPES-1:0]                     data_live,
    input logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] data_set_q,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] data_way,
    input logic [LOAD_PIPES-1:0][       L1_WAYS-1:0] data_hit_ways,
    input logic [LOAD_PIPES-1:0]                     data_mispredict,
    input logic [LOAD_PIPES-1:0]                     reread_valid_q,
    input logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] reread_bank_q,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] reread_way_q,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] reread_lanes_q,

    // Arrays
    input logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0] data_ce,
    input logic [DATA_BANKS-1:0][ MacrosPerLane-1:0][      SET_WIDTH:0] data_addr,
    input logic [DATA_BANKS-1:0]                                        data_we,
    input logic [DATA_BANKS-1:0][               4:0]                    bank_user,
    input logic                                                         fill_probe_q,
    input logic                                                         store_probe_q,
    input logic [           1:0][     TagCopies-1:0][      L1_WAYS-1:0] probe_hits,

    // Store side
    input logic                  write_take,
    input logic [ SET_WIDTH-1:0] write_set,
    input logic [ WAY_WIDTH-1:0] write_way,
    input logic                  write_valid,
    input logic                  write_ready,
    input logic [BANK_WIDTH-1:0] write_bank,
    input logic                  reserve_now_valid_q,
    input logic [BANK_WIDTH-1:0] reserve_now_bank_q,

    // Miss-handling side
    input logic                                 probe_valid,
    input logic                                 probe_ready,
    input logic [ SET_WIDTH-1:0]                probe_set,
    input logic [ TAG_WIDTH-1:0]                probe_ptag,
    input logic                                 probe_snoop,
    input logic                                 victim_ready,
    input logic                                 victim_take,
    input logic [ SET_WIDTH-1:0]                victim_set,
    input logic [ WAY_WIDTH-1:0]                victim_way,
    input logic                                 merge_take,
    input logic [ SET_WIDTH-1:0]                merge_set,
    input logic [ WAY_WIDTH-1:0]                merge_way,
    input logic [           2:0][SET_WIDTH-1:0] place_set_q,
    input logic [           2:0][WAY_WIDTH-1:0] place_way_q,
    input logic [           2:0]                place_owned_q,
    input logic [           2:0]                place_taken_q,
    input logic [   L1_WAYS-1:0]                victim_exclude,
    input logic                                 fill_ready,
    input logic                                 read_ready,
    input logic                                 state_ready,
    input logic [LOAD_PIPES-1:0]                ag_grant,

    // Probe answers and state writes of miss handling and snoops
    input logic                 probe_resp_hit,
    input logic [SET_WIDTH-1:0] probe_resp_set,
    input logic [WAY_WIDTH-1:0] probe_resp_way,
    input logic [          2:0] probe_resp_state,
    input logic                 probe_resp_locked,
    input logic                 state_take,
    input logic                 state_write_state,
    input logic [SET_WIDTH-1:0] state_set,
    input logic [WAY_WIDTH-1:0] state_way,
    input logic [          2:0] state_value
);

  function automatic logic [2:0] state_at(input logic [SET_WIDTH-1:0] set,
                                          input logic [WAY_WIDTH-1:0] way);
    logic [2:0] state;
    state = LINE_INVALID;
    for (int index = 0; index < L1_WAYS; index++) begin
      if (way == WAY_WIDTH'(index)) state = line_state[set][index];
    end
    return state;
  endfunction

  function automatic int victim_way_index(input logic [WAY_WIDTH-1:0] way);
    return int'(way) % L1_WAYS;
  endfunction

  function automatic logic line_valid(input logic [2:0] state);
    return state inside {LINE_SHARED, LINE_EXCLUSIVE, LINE_MODIFIED};
  endfunction

  function automatic logic reread_enabled(input logic [BANK_WIDTH-1:0] bank,
                                          input logic [WAY_WIDTH-1:0] way,
                                          input logic [LANES_PER_BANK-1:0] lanes);
    logic enabled;
    enabled = 1'b1;
    for (int macro = 0; macro < MacrosPerLane; macro++) begin
      if (way >> 1 == WAY_WIDTH'(macro)) begin
        for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
          if (lanes[lane] && !data_ce[bank][lane][macro]) enabled = 1'b0;
        end
      end
    end
    return enabled;
  endfunction

  // At most one copy of a line across both alias sets
  a_fill_probe_one_hit :
  assert property (@(posedge clk) disable iff (rst) fill_probe_q |-> $countones(
      probe_hits[0]
  ) <= 1);

  a_store_probe_one_hit :
  assert property (@(posedge clk) disable iff (rst) store_probe_q |-> $countones(
      probe_hits[1]
  ) <= 1);

  // Stores write only owned lines
  a_store_write_owned :
  assert property (@(posedge clk) disable iff (rst) write_take |-> state_at(
      write_set, write_way
  ) inside {LINE_EXCLUSIVE, LINE_MODIFIED});

  // Data macros take a write other than a fill beat only into a line held in E or M. The row
  // address holds the set and the low way bit, and the macro the high way bits.
  logic macro_write_unowned;

  always_comb begin
    macro_write_unowned = 1'b0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
        for (int macro = 0; macro < MacrosPerLane; macro++) begin
          if (data_we[bank] && !bank_user[bank][2] && data_ce[bank][lane][macro] && !(state_at(
                  data_addr[bank][macro][SET_WIDTH:1],
                  WAY_WIDTH'(2 * macro + int'(data_addr[bank][macro][0]))
              ) inside {LINE_EXCLUSIVE, LINE_MODIFIED}))
            macro_write_unowned = 1'b1;
        end
      end
    end
  end

  a_macro_write_owned :
  assert property (@(posedge clk) disable iff (rst) !macro_write_unowned)
  else $error("dcache: a data macro took a store write into a line not held in E or M");

  // A store place recorded as owned holds its line in E or M
  for (genvar place = 0; place < 3; place++) begin : g_place
    a_place_owned :
    assert property (@(posedge clk) disable iff (rst)
        place_owned_q[place] && !place_taken_q[place] |-> state_at(
        place_set_q[place], place_way_q[place]
    ) inside {LINE_EXCLUSIVE, LINE_MODIFIED});
  end

  // The reserved merge write always gets its bank
  a_merge_slot_granted :
  assert property (@(posedge clk) disable iff (rst)
      write_valid && reserve_now_valid_q && write_bank == reserve_now_bank_q |-> write_ready);

  // One user per data bank
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    a_one_bank_user :
    assert property (@(posedge clk) disable iff (rst) $onehot0(bank_user[bank]));
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    // Never read a fill-pending way
    a_no_pending_read :
    assert property (@(posedge clk) disable iff (rst) tlb_read[pipe] |-> state_at(
        tlb_set_q[pipe], predict_way[pipe]
    ) != LINE_FILLING);

    // A re-read may find its way taken for a fill in the hit cycle, and still holds the old line
    a_reread_was_valid :
    assert property (@(posedge clk) disable iff (rst) reread_valid_q[pipe] |-> $past(
        line_valid(state_at(data_set_q[pipe], data_way[pipe]))
    ));

    // One tag hit per set
    a_one_way_hit :
    assert property (@(posedge clk) disable iff (rst) data_live[pipe] |-> $onehot0(
        data_hit_ways[pipe]
    ));

    // Exactly one re-read per mispredict, on the enabled macros
    a_reread_follows :
    assert property (@(posedge clk) disable iff (rst) data_mispredict[pipe] |=> reread_valid_q[pipe]);

    a_reread_cause :
    assert property (@(posedge clk) disable iff (rst) reread_valid_q[pipe] |-> $past(
        data_mispredict[pipe]
    ));

    a_reread_enabled :
    assert property (@(posedge clk) disable iff (rst) reread_valid_q[pipe] |-> reread_enabled(
        reread_bank_q[pipe], reread_way_q[pipe], reread_lanes_q[pipe]
    ));

    a_mispredict_clears_pipe :
    assert property (@(posedge clk) disable iff (rst) data_mispredict[pipe] |=> !data_live[pipe]);
  end

  // A snoop probe holds while its claim is pending
  a_snoop_probe_held :
  assert property (@(posedge clk) disable iff (rst)
      probe_valid && probe_snoop && !probe_ready |=>
      probe_valid && probe_snoop && $stable(
      probe_set
  ) && $stable(
      probe_ptag
  ));

  // Victims avoid fill-pending and locked ways
  a_victim_allowed :
  assert property (@(posedge clk) disable iff (rst)
      victim_ready |-> !victim_exclude[victim_way_index(
      victim_way
  )]);

  // A victim take never meets a store write or merge read of its way in one cycle
  a_victim_not_written :
  assert property (@(posedge clk) disable iff (rst)
      victim_take && write_take |-> !(write_set == victim_set && write_way == victim_way));

  a_victim_not_merged :
  assert property (@(posedge clk) disable iff (rst)
      victim_take && merge_take |-> !(merge_set == victim_set && merge_way == victim_way));

  // Reserve a merge write slot only two cycles after its merge read
  a_reserve_after_merge :
  assert property (@(posedge clk) disable iff (rst) reserve_now_valid_q |-> $past(merge_take, 2));

  // A store write never lands in the cycle that a state write takes its line out of E or M
  a_write_meets_state_owned :
  assert property (@(posedge clk) disable iff (rst)
      write_take && state_take && state_write_state && write_set == state_set &&
      write_way == state_way |-> state_value inside {LINE_EXCLUSIVE, LINE_MODIFIED})
  else $error("dcache: a store write met the state write that took its line away");

  // Follow a snoop's probe answer for a clean line in E to its state write
  logic                 snoop_probe_q;
  logic                 clean_answer_q;
  logic [SET_WIDTH-1:0] clean_set_q;
  logic [WAY_WIDTH-1:0] clean_way_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      snoop_probe_q  <= 1'b0;
      clean_answer_q <= 1'b0;
    end else begin
      snoop_probe_q <= probe_valid && probe_ready && probe_snoop;
      clean_answer_q <= snoop_probe_q && fill_probe_q && probe_resp_hit && !probe_resp_locked &&
          probe_resp_state == LINE_EXCLUSIVE;
    end
    clean_set_q <= probe_resp_set;
    clean_way_q <= probe_resp_way;
  end

  // Keep that line clean up to and through the state write, which follows the answer directly,
  // so the snoop's answer without data is right
  a_snoop_state_follows :
  assert property (@(posedge clk) disable iff (rst)
      clean_answer_q |-> state_take && state_set == clean_set_q && state_way == clean_way_q)
  else $error("dcache: no state write in the cycle after a snoop's probe answer");

  logic [2:0] clean_state;
  logic       clean_line_written;

  assign clean_state = state_at(clean_set_q, clean_way_q);
  assign clean_line_written = clean_state != LINE_EXCLUSIVE ||
      write_take && write_set == clean_set_q && write_way == clean_way_q;

  a_snoop_line_clean :
  assert property (@(posedge clk) disable iff (rst) clean_answer_q |-> !clean_line_written)
  else
    $error("dcache: a store write dirtied a line between a snoop probe answer and its state write");

  // Nothing is ready in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !(|ag_grant) && !probe_ready && !victim_ready && !fill_ready && !read_ready &&
          !state_ready && !write_ready);

endmodule

bind flg_dcache flg_dcache_checker #(
    .L1_WAYS(L1_WAYS)
) u_checker (
    .clk                (clk),
    .rst                (rst),
    .line_state         (line_state),
    .tlb_read           (tlb_read),
    .tlb_set_q          (tlb_set_q),
    .predict_way        (predict_way),
    .data_live          (data_live),
    .data_set_q         (data_set_q),
    .data_way           (data_way),
    .data_hit_ways      (data_hit_ways),
    .data_mispredict    (data_mispredict),
    .reread_valid_q     (reread_valid_q),
    .reread_bank_q      (reread_bank_q),
    .reread_way_q       (reread_way_q),
    .reread_lanes_q     (reread_lanes_q),
    .data_ce            (data_ce),
    .data_addr          (data_addr),
    .data_we            (data_we),
    .bank_user          (bank_user),
    .fill_probe_q       (fill.probe_resp_valid),
    .store_probe_q      (store.probe_resp_valid),
    .probe_hits         (probe_hits),
    .write_take         (write_take),
    .write_set          (store.write_set),
    .write_way          (store.write_way),
    .write_valid        (store.write_valid),
    .write_ready        (store.write_ready),
    .write_bank         (store.write_bank),
    .reserve_now_valid_q(reserve_now_valid_q),
    .reserve_now_bank_q (reserve_now_bank_q),
    .probe_valid        (fill.probe_valid),
    .probe_ready        (fill.probe_ready),
    .probe_set          (fill.probe_set),
    .probe_ptag         (fill.probe_ptag),
    .victim_ready       (fill.victim_ready),
    .victim_take        (victim_take),
    .victim_set         (fill.victim_set),
    .victim_way         (fill.victim_way),
    .merge_take         (merge_take),
    .merge_set          (store.merge_set),
    .merge_way          (store.merge_way),
    .place_set_q        (place_set_q),
    .place_way_q        (place_way_q),
    .place_owned_q      (place_owned_q),
    .place_taken_q      (place_taken_q),
    .victim_exclude     (victim_exclude),
    .probe_snoop        (fill.probe_snoop),
    .fill_ready         (fill.fill_ready),
    .read_ready         (fill.read_ready),
    .state_ready        (fill.state_ready),
    .ag_grant           (ag_grant),
    .probe_resp_hit     (fill.probe_resp_hit),
    .probe_resp_set     (fill.probe_resp_set),
    .probe_resp_way     (fill.probe_resp_way),
    .probe_resp_state   (fill.probe_resp_state),
    .probe_resp_locked  (fill.probe_resp_locked),
    .state_take         (state_take),
    .state_write_state  (fill.state_write_state),
    .state_set          (fill.state_set),
    .state_way          (fill.state_way),
    .state_value        (fill.state_value)
);

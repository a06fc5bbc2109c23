// L1 write gate proof

module flg_dcache_write_formal
  import flg_pkg::*;
#(
    parameter  int L1_WAYS       = 4,
    localparam int MacrosPerLane = L1_WAYS / 2,
    localparam int RowWidth      = SET_WIDTH + 1
) (
    input logic clk,
    input logic rst,

    // Store buffer requests
    input logic                      probe_valid,
    input logic [     SET_WIDTH-1:0] probe_set,
    input logic [     TAG_WIDTH-1:0] probe_ptag,
    input logic                      probe_urgent,
    input logic                      write_valid,
    input logic [     SET_WIDTH-1:0] write_set,
    input logic [     WAY_WIDTH-1:0] write_way,
    input logic [    BANK_WIDTH-1:0] write_bank,
    input logic [LANES_PER_BANK-1:0] write_lane_mask,
    input logic [    WORD_WIDTH-1:0] write_data,
    input logic                      write_urgent,
    input logic                      merge_valid,
    input logic [     SET_WIDTH-1:0] merge_set,
    input logic [     WAY_WIDTH-1:0] merge_way,
    input logic [    BANK_WIDTH-1:0] merge_bank,
    input logic                      merge_urgent,
    input logic [     SET_WIDTH-1:0] next_set,
    input logic [     WAY_WIDTH-1:0] next_way,

    // Miss handling requests
    input logic                         fill_probe_valid,
    input logic                         fill_probe_snoop,
    input logic [        SET_WIDTH-1:0] fill_probe_set,
    input logic [        TAG_WIDTH-1:0] fill_probe_ptag,
    input logic                         victim_valid,
    input logic [        SET_WIDTH-1:0] victim_set,
    input logic                         victim_take,
    input logic                         state_valid,
    input logic [        SET_WIDTH-1:0] state_set,
    input logic [        WAY_WIDTH-1:0] state_way,
    input logic [                  2:0] state_value,
    input logic                         state_write_tag,
    input logic                         state_write_state,
    input logic [        TAG_WIDTH-1:0] state_ptag,
    input logic [PARTIAL_TAG_WIDTH-1:0] state_va_hash,
    input logic                         state_lock_set,
    input logic                         state_lock_clear,
    input logic                         fill_valid,
    input logic [        SET_WIDTH-1:0] fill_set,
    input logic [        WAY_WIDTH-1:0] fill_way,
    input logic                         fill_beat,
    input logic [       BEAT_WIDTH-1:0] fill_data,
    input logic                         fill_urgent,
    input logic                         read_valid,
    input logic                         read_snoop,
    input logic [        SET_WIDTH-1:0] read_set,
    input logic [        WAY_WIDTH-1:0] read_way,
    input logic                         read_beat,

    // Atomics lock
    input logic                 lock_valid,
    input logic [SET_WIDTH-1:0] lock_set,
    input logic [WAY_WIDTH-1:0] lock_way
);

  flg_dc_load_if load0 ();
  flg_dc_load_if load1 ();
  flg_dc_fill_if fill ();
  flg_dc_store_if store ();
  flg_amo_lock_if amo_lock ();

  // Leave the load pipes idle, because they only read the data macros
  assign load0.ag_valid         = 1'b0;
  assign load0.ag_set           = '0;
  assign load0.ag_bank          = '0;
  assign load0.ag_lane_mask     = '0;
  assign load0.tlb_valid        = 1'b0;
  assign load0.tlb_va           = '0;
  assign load0.tlb_no_read      = 1'b0;
  assign load0.data_valid       = 1'b0;
  assign load0.data_ptag        = '0;
  assign load1.ag_valid         = 1'b0;
  assign load1.ag_set           = '0;
  assign load1.ag_bank          = '0;
  assign load1.ag_lane_mask     = '0;
  assign load1.tlb_valid        = 1'b0;
  assign load1.tlb_va           = '0;
  assign load1.tlb_no_read      = 1'b0;
  assign load1.data_valid       = 1'b0;
  assign load1.data_ptag        = '0;

  assign store.probe_valid      = probe_valid;
  assign store.probe_set        = probe_set;
  assign store.probe_ptag       = probe_ptag;
  assign store.probe_urgent     = probe_urgent;
  assign store.write_valid      = write_valid;
  assign store.write_set        = write_set;
  assign store.write_way        = write_way;
  assign store.write_bank       = write_bank;
  assign store.write_lane_mask  = write_lane_mask;
  assign store.write_data       = write_data;
  assign store.write_urgent     = write_urgent;
  assign store.merge_valid      = merge_valid;
  assign store.merge_set        = merge_set;
  assign store.merge_way        = merge_way;
  assign store.merge_bank       = merge_bank;
  assign store.merge_urgent     = merge_urgent;
  assign store.next_set         = next_set;
  assign store.next_way         = next_way;

  assign fill.probe_valid       = fill_probe_valid;
  assign fill.probe_snoop       = fill_probe_snoop;
  assign fill.probe_set         = fill_probe_set;
  assign fill.probe_ptag        = fill_probe_ptag;
  assign fill.victim_valid      = victim_valid;
  assign fill.victim_set        = victim_set;
  assign fill.victim_take       = victim_take;
  assign fill.state_valid       = state_valid;
  assign fill.state_set         = state_set;
  assign fill.state_way         = state_way;
  assign fill.state_value       = state_value;
  assign fill.state_write_tag   = state_write_tag;
  assign fill.state_write_state = state_write_state;
  assign fill.state_ptag        = state_ptag;
  assign fill.state_va_hash     = state_va_hash;
  assign fill.state_lock_set    = state_lock_set;
  assign fill.state_lock_clear  = state_lock_clear;
  assign fill.fill_valid        = fill_valid;
  assign fill.fill_set          = fill_set;
  assign fill.fill_way          = fill_way;
  assign fill.fill_beat         = fill_beat;
  assign fill.fill_data         = fill_data;
  assign fill.fill_urgent       = fill_urgent;
  assign fill.read_valid        = read_valid;
  assign fill.read_snoop        = read_snoop;
  assign fill.read_set          = read_set;
  assign fill.read_way          = read_way;
  assign fill.read_beat         = read_beat;

  assign amo_lock.valid         = lock_valid;
  assign amo_lock.set           = lock_set;
  assign amo_lock.way           = lock_way;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_dcache #(
      .L1_WAYS(L1_WAYS)
  ) u_dcache (
      .clk               (clk),
      .rst               (rst),
      .waypred_enable    (1'b1),
      .load0             (load0),
      .load1             (load1),
      .fill              (fill),
      .store             (store),
      .amo_lock          (amo_lock),
      .evt_data_way_reads()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Track one line place, chosen freely by the solver
  logic [SET_WIDTH-1:0] tracked_set;
  logic [WAY_WIDTH-1:0] tracked_way;

  always_ff @(posedge clk) begin
    tracked_set <= tracked_set;
    tracked_way <= tracked_way;
  end

  always_comb begin
    assume (tracked_way < WAY_WIDTH'(L1_WAYS));
  end

  // Follow the rules of the store buffer and the miss handling
  // A merge write comes two cycles after its read was taken, to the same place and bank. A
  // snoop that takes ownership away writes the line state two cycles after its tag probe was
  // taken, and the miss handling lowers a line only in that way. A snoop retries and leaves a
  // line alone while an atomic holds its lock.
  logic [1:0]                 merge_taken;
  logic [1:0][ SET_WIDTH-1:0] merge_set_q;
  logic [1:0][ WAY_WIDTH-1:0] merge_way_q;
  logic [1:0][BANK_WIDTH-1:0] merge_bank_q;
  logic [1:0]                 snoop_probe_taken;
  logic [1:0][ SET_WIDTH-1:0] snoop_probe_set_q;
  logic [1:0]                 lock_valid_q;
  logic [1:0][ SET_WIDTH-1:0] lock_set_q;
  logic [1:0][ WAY_WIDTH-1:0] lock_way_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_taken       <= '0;
      snoop_probe_taken <= '0;
      lock_valid_q      <= '0;
    end else begin
      lock_valid_q      <= {lock_valid_q[0], amo_lock.valid};
      merge_taken       <= {merge_taken[0], store.merge_valid && store.merge_ready};
      snoop_probe_taken <= {snoop_probe_taken[0], fill.probe_valid && fill.probe_ready};
    end
    merge_set_q       <= {merge_set_q[0], store.merge_set};
    merge_way_q       <= {merge_way_q[0], store.merge_way};
    merge_bank_q      <= {merge_bank_q[0], store.merge_bank};
    snoop_probe_set_q <= {snoop_probe_set_q[0], fill.probe_set};
    lock_set_q        <= {lock_set_q[0], amo_lock.set};
    lock_way_q        <= {lock_way_q[0], amo_lock.way};
  end

  logic [2:0] state_now;
  logic       lowers;

  assign state_now = u_dcache.line_state[state_set][state_way];
  assign lowers = fill.state_valid && fill.state_write_state &&
      (state_now == LINE_EXCLUSIVE || state_now == LINE_MODIFIED) &&
      state_value != LINE_EXCLUSIVE && state_value != LINE_MODIFIED;

  always_comb begin
    if (!rst) begin
      if (merge_taken[1]) begin
        assume (store.write_valid && store.write_set == merge_set_q[1] &&
                store.write_way == merge_way_q[1] && store.write_bank == merge_bank_q[1]);
        assume (!store.merge_valid);
      end
      if (merge_taken[0]) assume (!store.merge_valid);
      if (lowers) begin
        assume (snoop_probe_taken[1] &&
                snoop_probe_set_q[1][SET_WIDTH-2:0] == state_set[SET_WIDTH-2:0]);
        for (int age = 0; age < 2; age++)
        assume (!(lock_valid_q[age] && lock_set_q[age] == state_set &&
                  lock_way_q[age] == state_way));
        assume (!(amo_lock.valid && amo_lock.set == state_set && amo_lock.way == state_way));
      end
    end
  end

  // Watch the data macros for a write into the tracked line
  logic                tracked_fill;
  logic                tracked_data_write;
  logic [RowWidth-1:0] tracked_row;

  assign tracked_row = {tracked_set, tracked_way[0]};
  assign tracked_fill = fill.fill_valid && fill.fill_ready && fill.fill_set == tracked_set &&
      fill.fill_way == tracked_way;

  always_comb begin
    tracked_data_write = 1'b0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
        for (int macro = 0; macro < MacrosPerLane; macro++) begin
          if (u_dcache.data_we[bank] && u_dcache.data_ce[bank][lane][macro] &&
              WAY_WIDTH'(macro) == tracked_way >> 1 &&
              u_dcache.data_addr[bank][macro] == tracked_row)
            tracked_data_write = 1'b1;
        end
      end
    end
  end

  // A data macro write that is not a fill beat lands only in a line held in E or M
  logic [2:0] tracked_state;

  assign tracked_state = u_dcache.line_state[tracked_set][tracked_way];

  always_comb begin
    if (!rst && tracked_data_write && !tracked_fill) begin
      a_data_write_owned :
      assert (tracked_state == LINE_EXCLUSIVE || tracked_state == LINE_MODIFIED);
    end
  end

  // Check the store places that the L1 recorded as owned, which must name a way that exists
  logic places_owned;

  always_comb begin
    places_owned = 1'b1;
    for (int place = 0; place < 3; place++) begin
      if (u_dcache.place_owned_q[place] && !u_dcache.place_taken_q[place] &&
          (int'(u_dcache.place_way_q[place]) >= L1_WAYS ||
           (u_dcache.line_state[u_dcache.place_set_q[place]][u_dcache.place_way_q[place]] !=
            LINE_EXCLUSIVE &&
            u_dcache.line_state[u_dcache.place_set_q[place]][u_dcache.place_way_q[place]] !=
            LINE_MODIFIED)))
        places_owned = 1'b0;
    end
  end

  // State the invariants that k-induction needs: the L1's merge slot and probe registers match
  // the wrapper's record, the line of a merge in flight stays owned until its write, and every
  // store place recorded as owned holds its line in E or M
  logic [2:0] merge_state_0;
  logic [2:0] merge_state_1;

  assign merge_state_0 = u_dcache.line_state[merge_set_q[0]][merge_way_q[0]];
  assign merge_state_1 = u_dcache.line_state[merge_set_q[1]][merge_way_q[1]];

  always_comb begin
    if (!rst && started) begin
      a_merge_slot_next : assert (u_dcache.reserve_next_valid_q == merge_taken[0]);
      a_merge_slot_now : assert (u_dcache.reserve_now_valid_q == merge_taken[1]);
      if (merge_taken[1]) begin
        a_merge_slot_place :
        assert (u_dcache.reserve_now_bank_q == merge_bank_q[1] &&
                u_dcache.reserve_now_set_q == merge_set_q[1] &&
                u_dcache.reserve_now_way_q == merge_way_q[1]);
        a_merge_line_owned_now :
        assert (merge_state_1 == LINE_EXCLUSIVE || merge_state_1 == LINE_MODIFIED);
      end
      if (merge_taken[0]) begin
        a_merge_slot_next_place :
        assert (u_dcache.reserve_next_bank_q == merge_bank_q[0] &&
                u_dcache.reserve_next_set_q == merge_set_q[0] &&
                u_dcache.reserve_next_way_q == merge_way_q[0]);
        a_merge_line_owned_next :
        assert (merge_state_0 == LINE_EXCLUSIVE || merge_state_0 == LINE_MODIFIED);
      end
      a_place_owned : assert (places_owned);
      a_probe_early : assert (u_dcache.u_write_gate.fill_probe_q == snoop_probe_taken[0]);
      a_probe_late : assert (u_dcache.u_write_gate.fill_probe_late_q == snoop_probe_taken[1]);
      if (snoop_probe_taken[0])
        a_probe_early_pair :
        assert (u_dcache.u_write_gate.fill_probe_pair_q == snoop_probe_set_q[0][SET_WIDTH-2:0]);
      if (snoop_probe_taken[1])
        a_probe_late_pair :
        assert (u_dcache.u_write_gate.fill_probe_late_pair_q == snoop_probe_set_q[1][SET_WIDTH-2:0]);
    end
  end

  // Reach a merge write and a whole-lane write of the tracked line
  always_comb begin
    if (!rst) begin
      c_merge_write : cover (tracked_data_write && !tracked_fill && merge_taken[1]);
      c_lane_write : cover (tracked_data_write && !tracked_fill && !merge_taken[1]);
    end
  end

endmodule

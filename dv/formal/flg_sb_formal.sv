// Store buffer drain proof

module flg_sb_formal
  import flg_pkg::*;
#(
    parameter  int CHECK        = 0,
    parameter  int SB_ENTRIES   = 4,
    parameter  int TRACKED_BYTE = 5,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES),
    localparam int TagShift     = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH
) (
    input logic clk,
    input logic rst,

    input logic                       push_valid,
    input logic [WORD_ADDR_WIDTH-1:0] push_word,
    input logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [     WORD_WIDTH-1:0] push_data,
    input logic                       push_va_bit,
    input logic                       epoch_start,
    input logic                       sq_drained,

    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  write_ready,
    input logic                  merge_ready,
    input logic [WORD_WIDTH-1:0] merge_resp_data,

    input logic                       getm_ready,
    input logic                       grant_valid,
    input logic [LINE_ADDR_WIDTH-1:0] grant_line,
    input logic [      SET_WIDTH-1:0] grant_set,
    input logic [      WAY_WIDTH-1:0] grant_way,
    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,
    input logic                       gain_valid,
    input logic                       gain_owned
);

  flg_dc_store_if dc ();
  flg_sb_coh_if coh ();

  logic push_ready;
  logic empty;
  logic started;

  flg_sb_unit_env #(.SB_ENTRIES(SB_ENTRIES)) u_unit (.*);

  // Track one byte of a word chosen freely by the solver
  // The byte's place within its word is fixed, because the buffer treats the eight byte places
  // of a word alike once uncached stores are tied off. Only the tracked byte place of each
  // entry then stays in the proof's cone.
  logic [WORD_ADDR_WIDTH-1:0] tracked_word;
  logic [                2:0] tracked_byte;

  always_ff @(posedge clk) tracked_word <= tracked_word;

  assign tracked_byte = 3'(TRACKED_BYTE);

  // Answer the store buffer as the L1 would for the tracked line
  localparam logic [7:0] ForeignValue = 8'hff;

  logic [      SET_WIDTH-1:0] tracked_set;
  logic [      WAY_WIDTH-1:0] tracked_way;
  logic [LINE_ADDR_WIDTH-1:0] tracked_line;
  logic [     BANK_WIDTH-1:0] tracked_bank;
  logic                       probe_resp_valid_q;
  logic                       probe_tracked;
  logic [      SET_WIDTH-1:0] probe_set_q;
  logic                       merge_resp_valid_q;
  logic                       merge_fire;
  logic                       merge_tracked_q;
  logic                       merge_line;
  logic                       merge_open;
  logic                       held_owned;
  logic                       grant_tracked;
  logic                       lost_tracked;
  logic [                7:0] memory_byte;
  logic                       write_fire;
  logic                       write_place;
  logic                       write_tracked;
  logic [                7:0] write_byte;
  logic                       write_changes;
  logic [                7:0] last_written;

  flg_sb_l1_env #(
      .FOREIGN_VALUE(ForeignValue)
  ) u_l1 (
      .merge_write_done(u_unit.u_sb.u_drain.merge_write_fire),
      .*
  );

  // Take the push rules that the SQ proofs assert
  logic       push_tracked;
  logic [7:0] push_count;

  flg_sb_push_rules #(
      .ASSUME(1'b1)
  ) u_push_rules (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (push_valid),
      .push_ready    (push_ready),
      .push_word     (push_word),
      .push_byte_mask(push_byte_mask),
      .push_data     (push_data),
      .push_uncached (1'b0),
      .tracked_word  (tracked_word),
      .tracked_byte  (tracked_byte),
      .push_tracked  (push_tracked),
      .last_value    (push_count)
  );

  // Strengthen the induction with facts of the buffer, each asserted and proved beside the
  // property
  localparam logic [2:0] StateProbing = 3'd1;
  localparam logic [2:0] StateGetm = 3'd2;
  localparam logic [2:0] StateOwned = 3'd4;
  localparam int LaneBytes = BYTES_PER_WORD / LANES_PER_BANK;

  logic [SB_ENTRIES-1:0]      line_hit;
  logic [SB_ENTRIES-1:0]      has_byte;
  logic [SB_ENTRIES-1:0][7:0] entry_byte;
  logic [SB_ENTRIES-1:0]      bank_issued;
  logic [SB_ENTRIES-1:0]      request_here;
  logic [SB_ENTRIES-1:0]      ahead_here;
  logic [SB_ENTRIES-1:0]      merge_here;
  logic                       merge_busy;
  logic                       youngest_held;

  function automatic logic lanes_match(input logic [BYTES_PER_WORD-1:0] byte_mask,
                                       input logic [LANES_PER_BANK-1:0] lanes, input logic whole);
    logic expect_whole;
    expect_whole = 1'b1;
    for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
      if (lanes[lane] != |byte_mask[LaneBytes*lane+:LaneBytes]) return 1'b0;
      if (lanes[lane] && !(&byte_mask[LaneBytes*lane+:LaneBytes])) expect_whole = 1'b0;
    end
    return whole == expect_whole;
  endfunction

  always_comb begin
    merge_busy = u_unit.u_sb.merge_read_valid || u_unit.u_sb.merge_write_valid;
    youngest_held = 1'b0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      line_hit[entry] = u_unit.u_sb.entry_valid[entry] && u_unit.u_sb.entry_line[entry] == tracked_line;
      has_byte[entry] = line_hit[entry] &&
          u_unit.u_sb.entry_byte_mask[entry][BYTES_PER_WORD*tracked_bank+tracked_byte];
      entry_byte[entry] = u_unit.u_sb.entry_data[entry][8*(BYTES_PER_WORD*tracked_bank+tracked_byte)+:8];
      bank_issued[entry] = u_unit.u_sb.u_entries.entry_bank_issued[entry][tracked_bank];
      request_here[entry] = u_unit.u_sb.request_valid && u_unit.u_sb.request_index == SbIndexWidth'(entry) &&
          u_unit.u_sb.request_bank == tracked_bank;
      ahead_here[entry] = u_unit.u_sb.ahead_valid && u_unit.u_sb.ahead_index == SbIndexWidth'(entry) &&
          u_unit.u_sb.ahead_bank == tracked_bank;
      merge_here[entry] = merge_busy && u_unit.u_sb.merge_index == SbIndexWidth'(entry) &&
          u_unit.u_sb.u_drain.merge_bank == tracked_bank;
      if (has_byte[entry] && entry_byte[entry] == push_count) youngest_held = 1'b1;
    end
  end

  // Check the entries, their age order and the tracked byte in each
  always_comb begin
    if (CHECK <= 2 && !rst) begin
      a_count_order : assert (last_written <= push_count && push_count <= 8'd200);
      a_youngest_kept : assert (youngest_held || last_written == push_count);
      a_memory_known : assert (memory_byte == last_written || memory_byte == ForeignValue);
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        if (u_unit.u_sb.entry_valid[entry]) begin
          assert (!u_unit.u_sb.entry_uncached[entry] && u_unit.u_sb.entry_byte_mask[entry] != '0);
          assert (u_unit.u_sb.entry_set[entry][SET_WIDTH-2:0] == u_unit.u_sb.entry_line[entry][SET_WIDTH-2:0]);
          assert (!u_unit.u_sb.older[entry][entry]);
          if (u_unit.u_sb.owned[entry] && u_unit.u_sb.entry_set[entry] == tracked_set &&
              u_unit.u_sb.entry_way[entry] == tracked_way)
            assert (u_unit.u_sb.entry_line[entry] == tracked_line);
          if (u_unit.u_sb.entry_state[entry] == StateProbing)
            assert ((u_unit.u_sb.u_probe.probe_offer_valid && u_unit.u_sb.u_probe.probe_offer_index == SbIndexWidth'(entry)) ||
                    (u_unit.u_sb.u_probe.probe_next_valid && u_unit.u_sb.u_probe.probe_next_index == SbIndexWidth'(entry)) ||
                    (u_unit.u_sb.u_probe.probe_busy && u_unit.u_sb.probe_index == SbIndexWidth'(entry)));
          if (u_unit.u_sb.entry_state[entry] < StateOwned)
            assert (|u_unit.u_sb.pending_banks[entry]);
        end
        if (line_hit[entry] && u_unit.u_sb.owned[entry]) begin
          assert (u_unit.u_sb.entry_set[entry] == tracked_set && u_unit.u_sb.entry_way[entry] == tracked_way &&
                  held_owned);
        end
        if (has_byte[entry]) begin
          assert (entry_byte[entry] != '0 && entry_byte[entry] <= push_count);
          if (!bank_issued[entry] || request_here[entry] || ahead_here[entry] || merge_here[entry])
            assert (entry_byte[entry] > last_written);
            else assert (entry_byte[entry] <= last_written);
        end
        for (int other = 0; other < SB_ENTRIES; other++) begin
          if (other != entry && u_unit.u_sb.entry_valid[entry] && u_unit.u_sb.entry_valid[other])
            assert (u_unit.u_sb.older[entry][other] != u_unit.u_sb.older[other][entry]);
          for (int third = 0; third < SB_ENTRIES; third++) begin
            if (u_unit.u_sb.entry_valid[third] && u_unit.u_sb.older[entry][other] && u_unit.u_sb.older[other][third])
              assert (u_unit.u_sb.older[entry][third] || !u_unit.u_sb.entry_valid[entry] ||
                      !u_unit.u_sb.entry_valid[other]);
          end
          if (other != entry && line_hit[entry] && line_hit[other] && u_unit.u_sb.older[entry][other])
            assert (u_unit.u_sb.u_entries.depends[other][entry] && u_unit.u_sb.u_entries.entry_bank_issued[other] == '0);
          if (other != entry && has_byte[entry] && has_byte[other] && u_unit.u_sb.older[entry][other])
            assert (entry_byte[entry] < entry_byte[other]);
        end
      end
    end
  end

  // Check that the loss filter searches for every line the buffer holds
  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (CHECK <= 2 && !rst && lost_valid && u_unit.u_sb.entry_valid[entry] &&
          !u_unit.u_sb.entry_uncached[entry] && u_unit.u_sb.entry_line[entry] == lost_line)
        assert (u_unit.u_sb.lost_search);
    end
  end

  // Check the probe offer, the probe in flight and the L1's answer to it
  always_comb begin
    if (CHECK <= 2 && !rst) begin
      a_probe_answer_timed : assert (probe_resp_valid_q == u_unit.u_sb.u_probe.probe_busy);
      if (u_unit.u_sb.u_probe.probe_busy && u_unit.u_sb.u_probe.probe_offer_valid)
        a_offer_not_in_flight :
        assert (u_unit.u_sb.u_probe.probe_offer_index != u_unit.u_sb.probe_index);
      if (u_unit.u_sb.u_probe.probe_offer_valid) begin
        a_offer_entry :
        assert (u_unit.u_sb.entry_valid[u_unit.u_sb.u_probe.probe_offer_index] &&
                u_unit.u_sb.entry_state[u_unit.u_sb.u_probe.probe_offer_index] == StateProbing &&
                u_unit.u_sb.u_probe.probe_offer_set == u_unit.u_sb.entry_set[u_unit.u_sb.u_probe.probe_offer_index] &&
                u_unit.u_sb.u_probe.probe_offer_ptag ==
                u_unit.u_sb.entry_line[u_unit.u_sb.u_probe.probe_offer_index][LINE_ADDR_WIDTH-1:TagShift]);
      end
      if (u_unit.u_sb.u_probe.probe_next_valid) begin
        a_next_entry :
        assert (u_unit.u_sb.u_probe.probe_offer_valid &&
                u_unit.u_sb.u_probe.probe_next_index != u_unit.u_sb.u_probe.probe_offer_index &&
                u_unit.u_sb.entry_valid[u_unit.u_sb.u_probe.probe_next_index] &&
                u_unit.u_sb.entry_state[u_unit.u_sb.u_probe.probe_next_index] == StateProbing &&
                u_unit.u_sb.u_probe.probe_next_set == u_unit.u_sb.entry_set[u_unit.u_sb.u_probe.probe_next_index] &&
                u_unit.u_sb.u_probe.probe_next_ptag ==
                u_unit.u_sb.entry_line[u_unit.u_sb.u_probe.probe_next_index][LINE_ADDR_WIDTH-1:TagShift]);
      end
      if (u_unit.u_sb.u_probe.probe_busy && u_unit.u_sb.entry_valid[u_unit.u_sb.probe_index] &&
          u_unit.u_sb.entry_state[u_unit.u_sb.probe_index] == StateProbing) begin
        a_probe_line :
        assert (probe_tracked == (u_unit.u_sb.entry_line[u_unit.u_sb.probe_index] == tracked_line) &&
                probe_set_q == u_unit.u_sb.entry_set[u_unit.u_sb.probe_index]);
      end
    end
  end

  // Check the GetM offer against its entry
  always_comb begin
    if (CHECK <= 2 && !rst && u_unit.u_sb.u_getm.getm_offer_valid) begin
      a_getm_offer_entry :
      assert (u_unit.u_sb.entry_valid[u_unit.u_sb.u_getm.getm_offer_index] &&
              u_unit.u_sb.entry_state[u_unit.u_sb.u_getm.getm_offer_index] == StateGetm &&
              u_unit.u_sb.u_getm.getm_offer_line == u_unit.u_sb.entry_line[u_unit.u_sb.u_getm.getm_offer_index] &&
              u_unit.u_sb.u_getm.getm_offer_set == u_unit.u_sb.entry_set[u_unit.u_sb.u_getm.getm_offer_index]);
    end
  end

  // Check the lane write request and the merge in flight against their entries
  always_comb begin
    if (CHECK <= 2 && !rst) begin
      if (u_unit.u_sb.request_valid) begin
        a_request_entry :
        assert (u_unit.u_sb.entry_valid[u_unit.u_sb.request_index] && u_unit.u_sb.owned[u_unit.u_sb.request_index] &&
                u_unit.u_sb.u_entries.entry_bank_issued[u_unit.u_sb.request_index][u_unit.u_sb.request_bank] &&
                u_unit.u_sb.u_drain.request_set == u_unit.u_sb.entry_set[u_unit.u_sb.request_index] &&
                u_unit.u_sb.u_drain.request_way == u_unit.u_sb.entry_way[u_unit.u_sb.request_index] &&
                u_unit.u_sb.u_drain.request_byte_mask ==
                u_unit.u_sb.entry_byte_mask[u_unit.u_sb.request_index][BYTES_PER_WORD*u_unit.u_sb.request_bank+:BYTES_PER_WORD] &&
                u_unit.u_sb.u_drain.request_data[8*tracked_byte+:8] ==
                u_unit.u_sb.entry_data[u_unit.u_sb.request_index][8*(BYTES_PER_WORD*u_unit.u_sb.request_bank+tracked_byte)+:8] &&
                lanes_match(
            u_unit.u_sb.u_drain.request_byte_mask,
            u_unit.u_sb.u_drain.request_lanes,
            u_unit.u_sb.u_drain.request_whole
        ));
      end
      if (u_unit.u_sb.ahead_valid) begin
        a_ahead_entry :
        assert (u_unit.u_sb.entry_valid[u_unit.u_sb.ahead_index] && u_unit.u_sb.owned[u_unit.u_sb.ahead_index] &&
                u_unit.u_sb.u_entries.entry_bank_issued[u_unit.u_sb.ahead_index][u_unit.u_sb.ahead_bank] &&
                u_unit.u_sb.u_drain.ahead_set == u_unit.u_sb.entry_set[u_unit.u_sb.ahead_index] &&
                u_unit.u_sb.u_drain.ahead_way == u_unit.u_sb.entry_way[u_unit.u_sb.ahead_index] &&
                u_unit.u_sb.u_drain.ahead_byte_mask ==
                u_unit.u_sb.entry_byte_mask[u_unit.u_sb.ahead_index][BYTES_PER_WORD*u_unit.u_sb.ahead_bank+:BYTES_PER_WORD] &&
                u_unit.u_sb.u_drain.ahead_data[8*tracked_byte+:8] ==
                u_unit.u_sb.entry_data[u_unit.u_sb.ahead_index][8*(BYTES_PER_WORD*u_unit.u_sb.ahead_bank+tracked_byte)+:8] &&
                lanes_match(
            u_unit.u_sb.u_drain.ahead_byte_mask,
            u_unit.u_sb.u_drain.ahead_lanes,
            u_unit.u_sb.u_drain.ahead_whole
        ));
        if (u_unit.u_sb.request_valid)
          a_ahead_apart :
          assert (u_unit.u_sb.request_index != u_unit.u_sb.ahead_index || u_unit.u_sb.request_bank != u_unit.u_sb.ahead_bank);
        if (merge_busy)
          a_ahead_merge_apart :
          assert (u_unit.u_sb.merge_index != u_unit.u_sb.ahead_index || u_unit.u_sb.u_drain.merge_bank != u_unit.u_sb.ahead_bank);
      end
      a_merge_one_phase : assert (!(u_unit.u_sb.merge_read_valid && u_unit.u_sb.merge_write_valid));
      a_merge_answer_timed : assert (merge_resp_valid_q == u_unit.u_sb.merge_read_valid);
      a_merge_open :
      assert (merge_open == (merge_busy && u_unit.u_sb.u_drain.merge_set == tracked_set &&
                             u_unit.u_sb.u_drain.merge_way == tracked_way));
      if (merge_busy) begin
        a_merge_entry :
        assert (u_unit.u_sb.entry_valid[u_unit.u_sb.merge_index] &&
                u_unit.u_sb.u_entries.entry_bank_issued[u_unit.u_sb.merge_index][u_unit.u_sb.u_drain.merge_bank] &&
                u_unit.u_sb.u_drain.merge_byte_mask ==
                u_unit.u_sb.entry_byte_mask[u_unit.u_sb.merge_index][BYTES_PER_WORD*u_unit.u_sb.u_drain.merge_bank+:BYTES_PER_WORD] &&
                u_unit.u_sb.u_drain.merge_data[8*tracked_byte+:8] ==
                u_unit.u_sb.entry_data[u_unit.u_sb.merge_index][8*(BYTES_PER_WORD*u_unit.u_sb.u_drain.merge_bank+tracked_byte)+:8] &&
                lanes_match(
            u_unit.u_sb.u_drain.merge_byte_mask, u_unit.u_sb.u_drain.merge_lanes, 1'b0
        ));
        a_merge_place :
        assert ((u_unit.u_sb.u_drain.merge_set == tracked_set && u_unit.u_sb.u_drain.merge_way == tracked_way) ==
                (u_unit.u_sb.entry_line[u_unit.u_sb.merge_index] == tracked_line));
        if (u_unit.u_sb.u_drain.merge_set == tracked_set && u_unit.u_sb.u_drain.merge_way == tracked_way)
          a_merge_line :
          assert (u_unit.u_sb.owned[u_unit.u_sb.merge_index] && u_unit.u_sb.entry_set[u_unit.u_sb.merge_index] == tracked_set &&
                  u_unit.u_sb.entry_way[u_unit.u_sb.merge_index] == tracked_way);
        if (u_unit.u_sb.request_valid)
          a_merge_apart :
          assert (u_unit.u_sb.request_index != u_unit.u_sb.merge_index || u_unit.u_sb.request_bank != u_unit.u_sb.u_drain.merge_bank);
      end
      if (u_unit.u_sb.merge_read_valid) begin
        a_merge_read :
        assert (merge_tracked_q == (u_unit.u_sb.u_drain.merge_set == tracked_set && u_unit.u_sb.u_drain.merge_way == tracked_way &&
                                    u_unit.u_sb.u_drain.merge_bank == tracked_bank));
      end
      if (u_unit.u_sb.merge_write_valid && u_unit.u_sb.u_drain.merge_set == tracked_set &&
          u_unit.u_sb.u_drain.merge_way == tracked_way && u_unit.u_sb.u_drain.merge_bank == tracked_bank)
        a_merge_write_byte :
        assert (u_unit.u_sb.u_drain.merge_write_data[8*tracked_byte+:8] ==
                (u_unit.u_sb.u_drain.merge_byte_mask[tracked_byte] ? u_unit.u_sb.u_drain.merge_data[8*tracked_byte+:8] :
                 memory_byte));
    end
  end

  // Every store reaches the L1 at most once and after every older store to its byte. A merge
  // that rewrites the byte's current value is not a store reaching the L1.
  always_comb begin
    if (CHECK == 0 && !rst && write_tracked) begin
      a_store_once_in_order :
      assert (write_byte == memory_byte || (write_byte > last_written && write_byte <= push_count));
    end
  end

  // Every store reaches the L1: once the buffer is empty the youngest store is in the L1
  always_comb begin
    if (CHECK == 1 && !rst && started)
      a_store_reaches : assert (!empty || last_written == push_count);
  end

  // The buffer writes and merges only into a line held in E or M
  always_comb begin
    if (CHECK == 2 && !rst && ((write_fire && write_place) || (merge_fire && merge_line)))
      a_write_owned : assert (held_owned);
  end

  // Reach a write after two stores coalesced, after a GetM grant, and after a loss of the line
  // that followed an earlier write, and an empty buffer after two written stores
  logic       coalesced;
  logic       granted;
  logic       lost_after_write;
  logic [1:0] writes;

  always_ff @(posedge clk) begin
    if (rst) begin
      coalesced        <= 1'b0;
      granted          <= 1'b0;
      lost_after_write <= 1'b0;
      writes           <= '0;
    end else begin
      if (u_unit.u_sb.u_entries.push_coalesce && u_unit.u_sb.push_line == tracked_line)
        coalesced <= 1'b1;
      if (grant_tracked) granted <= 1'b1;
      if (lost_tracked && writes != '0) lost_after_write <= 1'b1;
      if (write_changes && writes != 2'd3) writes <= writes + 1'b1;
    end
  end

  // Place the tracked byte at address and place zero, send only whole-word stores to its word,
  // name only its line in grants and losses, and keep the L1 ports ready in the cover run, so
  // the solver reaches the deep covers within the time limit. A cover reached under these extra
  // rules is reached without them too.
  always_comb begin
    if (CHECK == 3 && !rst) begin
      assume (tracked_word == '0 && tracked_set == '0 && tracked_way == '0);
      assume (push_word == tracked_word && push_byte_mask == '1 && !push_va_bit && !epoch_start);
      assume (probe_ready && write_ready && merge_ready && getm_ready && !gain_valid);
      assume (grant_line == tracked_line && lost_line == tracked_line);
    end
  end

  always_comb begin
    if (CHECK == 3 && !rst) begin
      c_coalesced_write : cover (coalesced && write_changes);
      c_granted_write : cover (granted && write_changes);
      c_write_loss_write : cover (lost_after_write && write_changes);
      c_two_writes_drained : cover (empty && writes >= 2'd2 && last_written == push_count);
    end
  end

endmodule

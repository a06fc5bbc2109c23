// Store buffer checker

module flg_sb_checker
  import flg_pkg::*;
#(
    parameter int SB_ENTRIES = 16
) (
    input logic clk,
    input logic rst,

    input logic [        SB_ENTRIES-1:0]                      entry_valid,
    input logic [        SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [        SB_ENTRIES-1:0][      SET_WIDTH-1:0] entry_set,
    input logic [        SB_ENTRIES-1:0][      WAY_WIDTH-1:0] entry_way,
    input logic [        SB_ENTRIES-1:0]                      owned,
    input logic [        SB_ENTRIES-1:0]                      alloc_onehot,
    input logic [        SB_ENTRIES-1:0]                      coalesce_hit,
    input logic [        SB_ENTRIES-1:0]                      drain_pick,
    input logic [        SB_ENTRIES-1:0]                      retire,
    input logic [        SB_ENTRIES-1:0]                      entry_drop,
    input logic                                               push_alloc,
    input logic                                               push_coalesce,
    input logic                                               push_valid,
    input logic                                               epoch_start,
    input logic                                               write_fire,
    input logic                                               merge_fire,
    input logic                                               merge_read_valid,
    input logic                                               merge_write_valid,
    input logic                                               probe_fire,
    input logic [        SB_ENTRIES-1:0]                      probe_pick,
    input logic                                               probe_answer,
    input logic [        SB_ENTRIES-1:0]                      waiting_entries,
    input logic                                               getm_fire,
    input logic                                               getm_valid,
    input logic [   LINE_ADDR_WIDTH-1:0]                      getm_line,
    input logic                                               probe_owned,
    input logic [$clog2(SB_ENTRIES)-1:0]                      probe_index,
    input logic [        SB_ENTRIES-1:0][                2:0] entry_state,
    input logic [        SB_ENTRIES-1:0]                      eligible,
    input logic [        SB_ENTRIES-1:0]                      entry_granted,
    input logic [$clog2(SB_ENTRIES)-1:0]                      getm_index,
    input logic [         SET_WIDTH-1:0]                      getm_set,
    input logic                                               getm_oldest,
    input logic                                               getm_reload,
    input logic                                               used_valid,
    input logic [   LINE_ADDR_WIDTH-1:0]                      used_line,
    input logic [                   1:0]                      evt_store_error,

    input logic                       dc_write_valid,
    input logic                       dc_write_ready,
    input logic                       dc_merge_resp_valid,
    input logic                       dc_probe_resp_hit,
    input logic [      SET_WIDTH-1:0] dc_probe_resp_set,
    input logic [      WAY_WIDTH-1:0] dc_probe_resp_way,
    input logic [                2:0] dc_probe_resp_state,
    input logic                       coh_grant_valid,
    input logic                       coh_grant_error,
    input logic [LINE_ADDR_WIDTH-1:0] coh_grant_line,
    input logic [      SET_WIDTH-1:0] coh_grant_set,
    input logic [      WAY_WIDTH-1:0] coh_grant_way,
    input logic                       coh_lost_valid,
    input logic [LINE_ADDR_WIDTH-1:0] coh_lost_line,
    input logic                       coh_put_error,

    input logic mshr_outside_wait,
    input logic mshr_busy,
    input logic mshr_working
);

  // Shadow epoch, allocation order and E/M state per entry
  int unsigned epoch;
  int unsigned alloc_count;
  int unsigned entry_epoch[SB_ENTRIES];
  int unsigned entry_sequence[SB_ENTRIES];
  bit held_em[logic [LINE_ADDR_WIDTH-1:0]];
  logic [SET_WIDTH+WAY_WIDTH-1:0] held_place[logic [LINE_ADDR_WIDTH-1:0]];

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch <= 0;
      alloc_count <= 0;
    end else begin
      if (epoch_start) epoch <= epoch + 1;
      if (push_alloc) alloc_count <= alloc_count + 1;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        if (push_alloc && alloc_onehot[entry]) begin
          entry_epoch[entry] <= epoch;
          entry_sequence[entry] <= alloc_count;
        end
      end
    end
  end

  // Ownership comes only from an E or M probe answer or a clean grant
  always_ff @(posedge clk) begin
    if (!rst && probe_answer && probe_owned)
      assert (dc_probe_resp_hit && (dc_probe_resp_state == LINE_EXCLUSIVE ||
                                    dc_probe_resp_state == LINE_MODIFIED))
      else
        $error(
            "store buffer took ownership from a probe that found the line in state %0d",
            dc_probe_resp_state
        );
  end

  logic [SB_ENTRIES-1:0] older_same_line;
  logic                  drain_issue;

  assign drain_issue = write_fire || merge_fire;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      older_same_line[entry] = 1'b0;
      for (int other = 0; other < SB_ENTRIES; other++)
      if (entry_valid[other] && entry_line[other] == entry_line[entry] &&
            entry_sequence[other] < entry_sequence[entry])
        older_same_line[entry] = 1'b1;
    end
  end

  // One GetM at a time for a line
  always_ff @(posedge clk) begin
    if (!rst && getm_fire)
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      assert (!(waiting_entries[entry] && entry_line[entry] == getm_line))
      else $error("second GetM for line %h while entry %0d waits for a grant", getm_line, entry);
  end

  // Offer a GetM only for an entry that waits to send it, at that entry's line and set
  localparam logic [2:0] StateGetm = 3'd2;

  a_getm_offer_entry :
  assert property (@(posedge clk) disable iff (rst)
      getm_valid |-> entry_valid[getm_index] && entry_state[getm_index] == StateGetm &&
      entry_line[getm_index] == getm_line && entry_set[getm_index] == getm_set)
  else $error("GetM offered for entry %0d, which does not wait to send one", getm_index);

  // Keep an offer that is not taken, unless a grant reaches its line
  a_getm_offer_held :
  assert property (@(posedge clk) disable iff (rst)
      getm_valid && !getm_fire && !(coh_grant_valid && coh_grant_line == getm_line) |=>
      getm_valid && $stable(
      getm_line
  ) && $stable(
      getm_index
  ))
  else $error("GetM offer withdrawn or changed before it was taken");

  // Mark the offer oldest only for an entry that may drain, and a cycle after it may
  a_getm_oldest_drains :
  assert property (@(posedge clk) disable iff (rst) getm_valid && getm_oldest |-> eligible[getm_index])
  else $error("GetM offered as oldest for entry %0d, which may not drain", getm_index);

  a_getm_oldest_follows :
  assert property (@(posedge clk) disable iff (rst)
      getm_valid && !getm_reload && eligible[getm_index] |=> getm_oldest)
  else $error("GetM offer for an entry that may drain is not marked oldest");

  // Report a granted entry's line used in the cycle after it retires, and only then
  logic [LINE_ADDR_WIDTH-1:0] retire_line;

  always_comb begin
    retire_line = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (retire[entry]) retire_line = entry_line[entry];
  end

  a_used_after_retire :
  assert property (@(posedge clk) disable iff (rst)
      |(retire & entry_granted) |=> used_valid && used_line == $past(
      retire_line
  ))
  else $error("granted store-buffer entry retired without a used notice");

  a_used_only_after_retire :
  assert property (@(posedge clk) disable iff (rst) used_valid |-> $past(|(retire & entry_granted)))
  else $error("used notice without a granted entry retired");

  // A GetM gets an MSHR within a bound, because loads cannot hold it off. Count only the cycles
  // in which some busy MSHR works on its own, as the MSHR bound checker counts them, because a
  // stalled request channel, a snoop or a late answer to a Get can keep every MSHR busy for any
  // time.
  localparam int GetmWaitBound = 512;
  int unsigned getm_wait;
  logic mshr_own_cycle;

  assign mshr_own_cycle = !mshr_outside_wait && (!mshr_busy || mshr_working);

  always_ff @(posedge clk) begin
    if (rst || !getm_valid || getm_fire) getm_wait <= 0;
    else if (mshr_own_cycle) getm_wait <= getm_wait + 1;
  end

  // Track the longest wait, in all cycles and in working cycles, for the report
  int unsigned getm_wait_all;
  int unsigned getm_wait_all_max;
  int unsigned getm_wait_max;

  always_ff @(posedge clk) begin
    if (rst || !getm_valid || getm_fire) getm_wait_all <= 0;
    else getm_wait_all <= getm_wait_all + 1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      getm_wait_all_max <= 0;
      getm_wait_max <= 0;
    end else begin
      if (getm_wait_all > getm_wait_all_max) getm_wait_all_max <= getm_wait_all;
      if (getm_wait > getm_wait_max) getm_wait_max <= getm_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst)
      assert (getm_wait < GetmWaitBound)
      else $error("store buffer GetM waited %0d working cycles for an MSHR", getm_wait);
  end

  // Drain only from the oldest epoch in the buffer
  always_ff @(posedge clk) begin
    if (!rst && drain_issue)
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      if (drain_pick[entry])
        for (int other = 0; other < SB_ENTRIES; other++)
        assert (!(entry_valid[other] && entry_epoch[other] < entry_epoch[entry]))
        else
          $error(
              "entry %0d of epoch %0d drained ahead of entry %0d of epoch %0d",
              entry,
              entry_epoch[entry],
              other,
              entry_epoch[other]
          );
  end

  // Let no entry drain, mark its GetM oldest or go out uncached while an older epoch is present
  always_ff @(posedge clk) begin
    if (!rst)
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      if (eligible[entry])
        for (int other = 0; other < SB_ENTRIES; other++)
        assert (!(entry_valid[other] && entry_epoch[other] < entry_epoch[entry]))
        else
          $error(
              "entry %0d of epoch %0d may drain while entry %0d of epoch %0d is present",
              entry,
              entry_epoch[entry],
              other,
              entry_epoch[other]
          );
  end

  // Count a grant error only when it drops an entry that waits for the granted line
  logic [SB_ENTRIES-1:0] waiting_for_grant;
  logic [           1:0] expected_store_error;
  logic [           1:0] expected_store_error_q;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    waiting_for_grant[entry] = waiting_entries[entry] && entry_line[entry] == coh_grant_line;
    expected_store_error = 2'(coh_grant_valid && coh_grant_error && |waiting_for_grant) +
        2'(coh_put_error);
  end

  always_ff @(posedge clk) begin
    if (rst) expected_store_error_q <= '0;
    else expected_store_error_q <= expected_store_error;
  end

  a_store_error_count :
  assert property (@(posedge clk) disable iff (rst) evt_store_error == expected_store_error_q)
  else
    $error(
        "store buffer counted %0d store errors, expected %0d",
        evt_store_error,
        expected_store_error_q
    );

  a_drop_waiting :
  assert property (@(posedge clk) disable iff (rst) entry_drop == (waiting_for_grant & {
      SB_ENTRIES{coh_grant_valid && coh_grant_error}
  }))
  else $error("grant error dropped entries %b, expected %b", entry_drop, waiting_for_grant);

  // Drain only owned lines, never one just lost
  property drain_owned_p;
    @(posedge clk) disable iff (rst) drain_issue |-> (drain_pick & owned) == drain_pick && $onehot(
        drain_pick
    ) && !(coh_lost_valid && coh_lost_line == entry_line[$clog2(
        drain_pick
    )]);
  endproperty
  assert property (drain_owned_p)
  else $error("store buffer drained an entry it does not own");

  // Same-line entries drain in program order
  property drain_order_p;
    @(posedge clk) disable iff (rst) drain_issue |-> (drain_pick & older_same_line) == '0;
  endproperty
  assert property (drain_order_p)
  else $error("store buffer drained a line ahead of an older entry for it");

  // No coalescing across an epoch, and only into the youngest entry of the line
  always_ff @(posedge clk) begin
    if (!rst && push_coalesce) begin
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      if (coalesce_hit[entry]) begin
        assert (entry_epoch[entry] == epoch)
        else
          $error(
              "store coalesced into entry %0d of epoch %0d in epoch %0d",
              entry,
              entry_epoch[entry],
              epoch
          );
        for (int other = 0; other < SB_ENTRIES; other++)
        assert (!(entry_valid[other] && entry_line[other] == entry_line[entry] &&
                      entry_sequence[other] > entry_sequence[entry]))
        else $error("store coalesced into entry %0d behind a younger entry %0d", entry, other);
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) $onehot0(coalesce_hit))
  else $error("store matches two coalescing entries");

  assert property (@(posedge clk) disable iff (rst) !(epoch_start && push_valid))
  else $error("epoch change and store push in one cycle");

  // The reserved write is taken, and the merge answer comes in the cycle after the read, where
  // the buffer takes it into the write word
  assert property (@(posedge clk) disable iff (rst) merge_write_valid |-> dc_write_ready)
  else $error("reserved merge write refused");

  a_merge_answer_next :
  assert property (@(posedge clk) disable iff (rst) merge_read_valid |-> dc_merge_resp_valid)
  else $error("merge read not answered in the cycle after it");

  assert property (@(posedge clk) disable iff (rst) merge_read_valid |=> merge_write_valid)
  else $error("merge read not followed by its write");

  // Lanes are written only into lines held in E or M, at the set and way that hold them
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst) begin
      held_em.delete();
      held_place.delete();
    end else begin
      if (drain_issue)
        for (int entry = 0; entry < SB_ENTRIES; entry++)
        if (drain_pick[entry]) begin
          assert (held_em.exists(entry_line[entry]) && held_em[entry_line[entry]])
          else $error("store buffer write to line %h not held in E or M", entry_line[entry]);
          assert (!held_place.exists(
              entry_line[entry]
          ) || held_place[entry_line[entry]] == {entry_set[entry], entry_way[entry]})
          else
            $error(
                "store buffer write for line %h to set %0d way %0d, which the line does not occupy",
                entry_line[entry],
                entry_set[entry],
                entry_way[entry]
            );
        end
      if (probe_answer && dc_probe_resp_hit &&
          (dc_probe_resp_state == LINE_EXCLUSIVE || dc_probe_resp_state == LINE_MODIFIED)) begin
        held_em[entry_line[probe_index]] = 1'b1;
        held_place[entry_line[probe_index]] = {dc_probe_resp_set, dc_probe_resp_way};
      end
      if (coh_grant_valid && !coh_grant_error) begin
        held_em[coh_grant_line] = 1'b1;
        held_place[coh_grant_line] = {coh_grant_set, coh_grant_way};
      end
      if (coh_lost_valid) begin
        held_em[coh_lost_line] = 1'b0;
        held_place.delete(coh_lost_line);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assert property (@(posedge clk) disable iff (rst) $onehot0(retire))
  else $error("two store buffer entries retired in one cycle");

  assert property (@(posedge clk) disable iff (rst)
                   dc_write_valid |-> !(write_fire && merge_write_valid))
  else $error("lane write collided with the reserved write");

  // Count losses that meet a probe from its take to the cycle after its answer
  logic        [LINE_ADDR_WIDTH-1:0] answer_line_q;
  logic                              answer_owned_q;
  int unsigned                       take_loss_count;
  int unsigned                       answer_loss_count;
  int unsigned                       after_loss_count;
  int unsigned                       grant_loss_count;
  int unsigned                       expected_races;
  int unsigned                       boundary_drop_count;
  int unsigned                       expected_boundary_drops;

  initial if (!$value$plusargs("sb_loss_races=%d", expected_races)) expected_races = 0;
  initial
    if (!$value$plusargs("sb_boundary_drops=%d", expected_boundary_drops))
      expected_boundary_drops = 0;

  // Count drops of the oldest entry of an epoch that leave a younger entry of that epoch behind
  // an older epoch
  logic boundary_drop;

  always_comb begin
    boundary_drop = 1'b0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (entry_drop[entry]) begin
      automatic logic first_of_epoch = 1'b1;
      automatic logic older_epoch = 1'b0;
      automatic logic kept_behind = 1'b0;
      for (int other = 0; other < SB_ENTRIES; other++)
      if (entry_valid[other]) begin
        if (entry_epoch[other] == entry_epoch[entry] &&
            entry_sequence[other] < entry_sequence[entry])
          first_of_epoch = 1'b0;
        if (entry_epoch[other] < entry_epoch[entry]) older_epoch = 1'b1;
        if (entry_epoch[other] == entry_epoch[entry] && !entry_drop[other]) kept_behind = 1'b1;
      end
      if (first_of_epoch && older_epoch && kept_behind) boundary_drop = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) boundary_drop_count <= 0;
    else if (boundary_drop) boundary_drop_count <= boundary_drop_count + 1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      answer_owned_q    <= 1'b0;
      take_loss_count   <= 0;
      answer_loss_count <= 0;
      after_loss_count  <= 0;
      grant_loss_count  <= 0;
    end else begin
      answer_owned_q <= probe_answer && dc_probe_resp_hit &&
          (dc_probe_resp_state == LINE_EXCLUSIVE || dc_probe_resp_state == LINE_MODIFIED);
      answer_line_q <= entry_line[probe_index];
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      if (probe_fire && probe_pick[entry] && coh_lost_valid && coh_lost_line == entry_line[entry])
        take_loss_count <= take_loss_count + 1;
      if (probe_answer && coh_lost_valid && coh_lost_line == entry_line[probe_index])
        answer_loss_count <= answer_loss_count + 1;
      if (answer_owned_q && coh_lost_valid && coh_lost_line == answer_line_q)
        after_loss_count <= after_loss_count + 1;
      if (coh_grant_valid && coh_lost_valid && coh_lost_line == coh_grant_line)
        grant_loss_count <= grant_loss_count + 1;
    end
  end

  // Report the counts, and fail a test that asked for these races and did not reach them
  final begin
    $display(
        "sb checker: lines lost at probe take %0d, at answer %0d, after answer %0d, at grant %0d",
        take_loss_count, answer_loss_count, after_loss_count, grant_loss_count);
    $display("sb checker: %0d grant errors dropped the first entry of an epoch behind an older one",
             boundary_drop_count);
    if (boundary_drop_count < expected_boundary_drops)
      $error(
          "sb checker: %0d epoch boundary drops reached, %0d asked for",
          boundary_drop_count,
          expected_boundary_drops
      );
    $display("sb checker: longest GetM wait for an MSHR %0d cycles, %0d of them working cycles",
             getm_wait_all_max, getm_wait_max);
    if (take_loss_count + answer_loss_count + after_loss_count < expected_races)
      $error(
          "sb checker: %0d probe and loss races reached, %0d asked for",
          take_loss_count + answer_loss_count + after_loss_count,
          expected_races
      );
  end

endmodule

bind flg_sb flg_sb_checker #(
    .SB_ENTRIES(SB_ENTRIES)
) u_sb_checker (
    .clk                (clk),
    .rst                (rst),
    .entry_valid        (entry_valid),
    .entry_line         (entry_line),
    .entry_set          (entry_set),
    .entry_way          (entry_way),
    .owned              (owned),
    .alloc_onehot       (u_entries.alloc_onehot),
    .coalesce_hit       (u_entries.coalesce_hit),
    .drain_pick         (SB_ENTRIES'(1) << request_index),
    .retire             (u_entries.retire),
    .entry_drop         (u_entries.entry_drop),
    .push_alloc         (push_alloc),
    .push_coalesce      (u_entries.push_coalesce),
    .push_valid         (push_valid),
    .epoch_start        (epoch_start),
    .write_fire         (u_drain.write_fire),
    .merge_fire         (u_drain.merge_fire),
    .merge_read_valid   (merge_read_valid),
    .merge_write_valid  (merge_write_valid),
    .probe_fire         (u_probe.probe_fire),
    .probe_pick         (u_probe.probe_pick),
    .probe_answer       (probe_answer),
    .waiting_entries    (u_entries.waiting_entries),
    .getm_fire          (getm_fire),
    .getm_valid         (coh.getm_valid),
    .getm_line          (coh.getm_line),
    .probe_owned        (probe_owned),
    .probe_index        (probe_index),
    .entry_state        (entry_state),
    .eligible           (eligible),
    .entry_granted      (u_entries.entry_granted),
    .getm_index         (u_getm.getm_offer_index),
    .getm_set           (coh.getm_set),
    .getm_oldest        (coh.getm_oldest),
    .getm_reload        (u_getm.getm_offer_load),
    .used_valid         (coh.used_valid),
    .used_line          (coh.used_line),
    .evt_store_error    (evt_store_error),
    .dc_write_valid     (dc.write_valid),
    .dc_write_ready     (dc.write_ready),
    .dc_merge_resp_valid(dc.merge_resp_valid),
    .dc_probe_resp_hit  (dc.probe_resp_hit),
    .dc_probe_resp_set  (dc.probe_resp_set),
    .dc_probe_resp_way  (dc.probe_resp_way),
    .dc_probe_resp_state(dc.probe_resp_state),
    .coh_grant_valid    (coh.grant_valid),
    .coh_grant_error    (coh.grant_error),
    .coh_grant_line     (coh.grant_line),
    .coh_grant_set      (coh.grant_set),
    .coh_grant_way      (coh.grant_way),
    .coh_lost_valid     (coh.lost_valid),
    .coh_lost_line      (coh.lost_line),
    .coh_put_error      (coh.put_error),
    .mshr_outside_wait  (flg_lsu.u_mshr.u_bound_checker.outside_wait),
    .mshr_busy          (|flg_lsu.u_mshr.entry_busy),
    .mshr_working       (|(flg_lsu.u_mshr.entry_busy & ~flg_lsu.u_mshr.u_bound_checker.l2_owes))
);

bind flg_sb flg_hold_checker #(
    .NAME   ("flg_sb line"),
    .ENTRIES(SB_ENTRIES),
    .WIDTH  (LINE_ADDR_WIDTH)
) u_line_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (line_enable),
    .payload(entry_line)
);

bind flg_sb flg_hold_checker #(
    .NAME   ("flg_sb bytes"),
    .ENTRIES(SB_ENTRIES),
    .WIDTH  (LINE_BYTES)
) u_mask_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (data_enable),
    .payload(entry_byte_mask)
);

bind flg_sb flg_hold_checker #(
    .NAME   ("flg_sb data"),
    .ENTRIES(SB_ENTRIES),
    .WIDTH  (LINE_BYTES * 8)
) u_data_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (data_enable),
    .payload(entry_data)
);

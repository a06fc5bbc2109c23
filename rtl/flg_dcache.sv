// L1 data cache

module flg_dcache
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8
) (
    input logic clk,
    input logic rst,
    input logic waypred_enable,

    flg_dc_load_if.dcache  load0,
    flg_dc_load_if.dcache  load1,
    flg_dc_fill_if.dcache  fill,
    flg_dc_store_if.dcache store,
    flg_amo_lock_if.dcache amo_lock,

    output logic [2:0] evt_data_way_reads
);

  localparam int MacrosPerLane = L1_WAYS / 2;
  localparam int RowWidth = SET_WIDTH + 1;
  localparam int SetBankWidth = $clog2(TAG_SET_BANKS);
  localparam int TagCopies = 2;
  localparam int ReadWaitBound = 8;
  localparam int ReadWaitWidth = $clog2(ReadWaitBound + 1);
  localparam int HalfBanks = DATA_BANKS / 2;

  typedef logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0][LANE_WIDTH-1:0] data_rd_t;
  typedef logic [TAG_SET_BANKS-1:0][TagCopies-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] tag_rd_t;

  // Check the supported shapes
  if (L1_WAYS != 4 && L1_WAYS != 8) begin : g_bad_ways
    $error("flg_dcache: L1_WAYS must be 4 or 8");
  end

  function automatic logic line_valid(input logic [2:0] state);
    return state == LINE_SHARED || state == LINE_EXCLUSIVE || state == LINE_MODIFIED;
  endfunction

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

  function automatic logic [WORD_WIDTH-1:0] bank_word(
      input data_rd_t rdata, input logic [BANK_WIDTH-1:0] bank, input logic [WAY_WIDTH-1:0] way);
    logic [WORD_WIDTH-1:0] word;
    word = '0;
    for (int macro = 0; macro < MacrosPerLane; macro++) begin
      if (way >> 1 == WAY_WIDTH'(macro)) begin
        for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
          word[lane*LANE_WIDTH+:LANE_WIDTH] = rdata[bank][lane][macro];
        end
      end
    end
    return word;
  endfunction

  // Arrays and state
  logic     [   L1_SETS-1:0][       L1_WAYS-1:0][              2:0] line_state;
  logic     [   L1_SETS-1:0][       L1_WAYS-1:0]                    line_lock;

  logic     [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0] data_ce;
  logic     [DATA_BANKS-1:0][ MacrosPerLane-1:0][     RowWidth-1:0] data_addr;
  logic     [DATA_BANKS-1:0]                                        data_we;
  logic     [DATA_BANKS-1:0][LANES_PER_BANK-1:0][   LANE_WIDTH-1:0] data_wdata;
  data_rd_t                                                         data_rdata;
  tag_rd_t                                                          tag_rdata;
  logic     [DATA_BANKS-1:0][               4:0]                    bank_user;

  // Load pipe views
  logic     [LOAD_PIPES-1:0]                                        ag_valid;
  logic     [LOAD_PIPES-1:0][     SET_WIDTH-1:0]                    ag_set;
  logic     [LOAD_PIPES-1:0][    BANK_WIDTH-1:0]                    ag_bank;
  logic     [LOAD_PIPES-1:0][LANES_PER_BANK-1:0]                    ag_lanes;
  logic     [LOAD_PIPES-1:0]                                        ag_grant;
  logic     [LOAD_PIPES-1:0]                                        ag_tag_grant;
  logic     [LOAD_PIPES-1:0]                                        tlb_pipe_valid;
  logic     [LOAD_PIPES-1:0][      VA_WIDTH-1:0]                    tlb_va;
  logic     [LOAD_PIPES-1:0]                                        tlb_no_read;
  logic     [LOAD_PIPES-1:0]                                        data_pipe_valid;
  logic     [LOAD_PIPES-1:0][     TAG_WIDTH-1:0]                    data_ptag;

  assign ag_valid        = {load1.ag_valid, load0.ag_valid};
  assign ag_set          = {load1.ag_set, load0.ag_set};
  assign ag_bank         = {load1.ag_bank, load0.ag_bank};
  assign ag_lanes        = {load1.ag_lane_mask, load0.ag_lane_mask};
  assign tlb_pipe_valid  = {load1.tlb_valid, load0.tlb_valid};
  assign tlb_va          = {load1.tlb_va, load0.tlb_va};
  assign tlb_no_read     = {load1.tlb_no_read, load0.tlb_no_read};
  assign data_pipe_valid = {load1.data_valid, load0.data_valid};
  assign data_ptag       = {load1.data_ptag, load0.data_ptag};

  // TLB stage registers
  logic [   LOAD_PIPES-1:0]                                               tlb_valid_q;
  logic [   LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        tlb_set_q;
  logic [   LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        tlb_bank_q;
  logic [   LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        tlb_lanes_q;

  logic [   LOAD_PIPES-1:0]                                               tlb_live;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0]                        tlb_ways_valid;
  logic [   LOAD_PIPES-1:0]                                               predict_valid;
  logic [   LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        predict_way;
  logic [   LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0]                        tlb_hash;
  logic [   LOAD_PIPES-1:0]                                               tlb_wants_read;
  logic [   LOAD_PIPES-1:0]                                               tlb_read;
  logic [   LOAD_PIPES-1:0]                                               tlb_bank_cancel;
  logic [   LOAD_PIPES-1:0]                                               tlb_cancel;
  logic                                                                   tlb_same_line;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0]                        tlb_stale;

  // DATA stage registers
  logic [   LOAD_PIPES-1:0]                                               data_valid_q;
  logic [   LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        data_set_q;
  logic [   LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        data_bank_q;
  logic [   LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        data_lanes_q;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0][        TAG_WIDTH-1:0] data_tag_q;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0]                        data_stale_q;
  logic [   LOAD_PIPES-1:0]                                               data_read_q;
  logic [   LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        data_read_way_q;
  logic [   LOAD_PIPES-1:0]                                               data_no_read_q;
  logic [   LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0]                        data_hash_q;

  logic [   LOAD_PIPES-1:0]                                               data_live;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0]                        data_hit_ways;
  logic [   LOAD_PIPES-1:0]                                               data_hit;
  logic [   LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        data_way;
  logic [   LOAD_PIPES-1:0][                  2:0]                        data_state;
  logic [   LOAD_PIPES-1:0]                                               data_mispredict;

  // Re-read and WB stage registers
  logic [   LOAD_PIPES-1:0]                                               reread_valid_q;
  logic [   LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        reread_set_q;
  logic [   LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        reread_bank_q;
  logic [   LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        reread_way_q;
  logic [   LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        reread_lanes_q;
  logic [   LOAD_PIPES-1:0]                                               reread_out_valid_q;
  logic [   LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        reread_out_bank_q;
  logic [   LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        reread_out_way_q;
  logic [   LOAD_PIPES-1:0]                                               wb_valid_q;
  logic [   LOAD_PIPES-1:0][       WORD_WIDTH-1:0]                        wb_word_q;
  logic [   LOAD_PIPES-1:0]                                               wb_data_valid;
  logic [   LOAD_PIPES-1:0][       WORD_WIDTH-1:0]                        wb_data;

  // Merge write reservations
  logic                                                                   reserve_next_valid_q;
  logic [   BANK_WIDTH-1:0]                                               reserve_next_bank_q;
  logic [    SET_WIDTH-1:0]                                               reserve_next_set_q;
  logic [    WAY_WIDTH-1:0]                                               reserve_next_way_q;
  logic                                                                   reserve_now_valid_q;
  logic [   BANK_WIDTH-1:0]                                               reserve_now_bank_q;
  logic [    SET_WIDTH-1:0]                                               reserve_now_set_q;
  logic [    WAY_WIDTH-1:0]                                               reserve_now_way_q;

  logic                                                                   merge_take;
  logic                                                                   write_take;
  logic                                                                   read_take;
  logic                                                                   state_take;
  logic                                                                   victim_take;
  logic                                                                   tag_write_grant;
  logic                                                                   read_urgent;
  logic [ReadWaitWidth-1:0]                                               read_wait_q;
  logic                                                                   victim_read_grant;

  logic [              1:0]                                               pred_insert_valid;
  logic [              1:0][        SET_WIDTH-1:0]                        pred_insert_set;
  logic [              1:0][        WAY_WIDTH-1:0]                        pred_insert_way;
  logic [              1:0][PARTIAL_TAG_WIDTH-1:0]                        pred_insert_hash;
  logic [   LOAD_PIPES-1:0]                                               pred_insert_dropped;
  logic [              1:0]                                               pred_insert_full;
  logic [              1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] pred_insert_row;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] tlb_row;
  logic [   LOAD_PIPES-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] data_row_q;

  // Tag arrays
  flg_dcache_tags #(
      .L1_WAYS(L1_WAYS)
  ) u_tags (
      .clk               (clk),
      .rst               (rst),
      .load_valid        (ag_valid),
      .load_set          (ag_set),
      .load_grant        (ag_tag_grant),
      .write_valid       (fill.state_valid && fill.state_write_tag),
      .write_set         (fill.state_set),
      .write_way         (fill.state_way),
      .write_tag         (fill.state_ptag),
      .write_grant       (tag_write_grant),
      .fill_probe_valid  (fill.probe_valid),
      .fill_probe_snoop  (fill.probe_snoop),
      .fill_probe_set    (fill.probe_set),
      .fill_probe_grant  (fill.probe_ready),
      .store_probe_valid (store.probe_valid),
      .store_probe_urgent(store.probe_urgent),
      .store_probe_set   (store.probe_set),
      .store_probe_grant (store.probe_ready),
      .victim_valid      (fill.victim_valid),
      .victim_set        (fill.victim_set),
      .victim_grant      (victim_read_grant),
      .rdata             (tag_rdata)
  );

  // Hold store writes and merge reads off a line that is not owned
  // No probe answer or victim choice reaches the bank arbiter in its own cycle. The victim
  // choice keeps off the ways that the store buffer and the state port ask for instead. A
  // merge read also waits while a probe answer for its set pair is out, because a snoop acts
  // on that answer's lock flag, and in the cycle after, in which the snoop writes the line
  // state, because the merge write two cycles later would land in a line already taken away.
  logic                 store_write_valid;
  logic                 store_merge_valid;
  logic                 store_write_reserved;
  logic                 fill_probe_q;
  logic [SET_WIDTH-2:0] fill_probe_pair_q;
  logic                 fill_probe_late_q;
  logic [SET_WIDTH-2:0] fill_probe_late_pair_q;
  logic [  L1_WAYS-1:0] victim_guard;
  logic [SET_WIDTH-1:0] choice_set;
  logic [WAY_WIDTH-1:0] choice_way;
  logic                 choice_guard;
  logic                 merge_locked;

  assign merge_locked = amo_lock.valid && amo_lock.set == store.merge_set &&
      amo_lock.way == store.merge_way;
  assign store_write_reserved = reserve_now_valid_q && store.write_bank == reserve_now_bank_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_probe_q      <= 1'b0;
      fill_probe_late_q <= 1'b0;
    end else begin
      fill_probe_q      <= fill.probe_valid && fill.probe_ready;
      fill_probe_late_q <= fill_probe_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill.probe_valid && fill.probe_ready) fill_probe_pair_q <= fill.probe_set[SET_WIDTH-2:0];
    if (fill_probe_q) fill_probe_late_pair_q <= fill_probe_pair_q;
  end

  // Record the places the store port can name next cycle, with their ownership
  // A write or merge read goes ahead only at a place recorded a cycle earlier, whose ownership
  // already includes that cycle's state write and victim take, so no request reads the line
  // state through a set and way mux in its own cycle. A request elsewhere waits a cycle.
  localparam int StorePlaces = 3;

  logic [StorePlaces-1:0][SET_WIDTH-1:0] place_set;
  logic [StorePlaces-1:0][WAY_WIDTH-1:0] place_way;
  logic [StorePlaces-1:0]                place_owned;
  logic [StorePlaces-1:0][SET_WIDTH-1:0] place_set_q;
  logic [StorePlaces-1:0][WAY_WIDTH-1:0] place_way_q;
  logic [StorePlaces-1:0]                place_owned_q;
  logic [StorePlaces-1:0]                place_taken_q;
  logic                                  write_owned;
  logic                                  merge_owned;

  assign place_set = {store.next_set, store.merge_set, store.write_set};
  assign place_way = {store.next_way, store.merge_way, store.write_way};

  always_comb begin
    for (int place = 0; place < StorePlaces; place++) begin
      place_owned[place] = line_owned(state_at(line_state, place_set[place], place_way[place]));
      if (state_take && fill.state_write_state && fill.state_set == place_set[place] &&
          fill.state_way == place_way[place] && int'(place_way[place]) < L1_WAYS)
        place_owned[place] = line_owned(fill.state_value);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      place_owned_q <= '0;
      place_taken_q <= '0;
    end else begin
      place_owned_q <= place_owned;
      for (int place = 0; place < StorePlaces; place++) begin
        place_taken_q[place] <= victim_take && fill.victim_set == place_set[place] &&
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
        if (place_set_q[place] == store.write_set && place_way_q[place] == store.write_way)
          write_owned = 1'b1;
        if (place_set_q[place] == store.merge_set && place_way_q[place] == store.merge_way)
          merge_owned = 1'b1;
      end
    end
  end

  always_comb begin
    store_write_valid = store.write_valid && (store_write_reserved || write_owned);
    store_merge_valid = store.merge_valid && merge_owned;
    // Let a merge read of the line that an atomic holds go ahead, because every probe answer
    // for that line carries the lock, and a snoop that keeps probing it would stall the atomic
    if (!merge_locked && fill_probe_q && fill_probe_pair_q == store.merge_set[SET_WIDTH-2:0]) begin
      store_merge_valid = 1'b0;
    end
    if (!merge_locked && fill_probe_late_q &&
        fill_probe_late_pair_q == store.merge_set[SET_WIDTH-2:0]) begin
      store_merge_valid = 1'b0;
    end
  end

  // Keep the victim off ways that stores or a state write want now
  always_comb begin
    choice_guard =
        (store.write_valid && store.write_set == choice_set && store.write_way == choice_way) ||
        (store.merge_valid && store.merge_set == choice_set && store.merge_way == choice_way) ||
        (fill.state_valid && fill.state_write_state && fill.state_set == choice_set &&
         fill.state_way == choice_way);
    for (int way = 0; way < L1_WAYS; way++) begin
      victim_guard[way] =
          (store.write_valid && store.write_set == fill.victim_set &&
           store.write_way == WAY_WIDTH'(way)) ||
          (store.merge_valid && store.merge_set == fill.victim_set &&
           store.merge_way == WAY_WIDTH'(way)) ||
          (fill.state_valid && fill.state_write_state && fill.state_set == fill.victim_set &&
           fill.state_way == WAY_WIDTH'(way));
    end
  end

  // Bank arbitration
  flg_bank_arb #(
      .L1_WAYS(L1_WAYS)
  ) u_bank_arb (
      .rst               (rst),
      .ag_valid          (ag_valid),
      .ag_set            (ag_set),
      .ag_bank           (ag_bank),
      .ag_tag_grant      (ag_tag_grant),
      .ag_grant          (ag_grant),
      .tlb_live          (tlb_live),
      .tlb_set           (tlb_set_q),
      .tlb_bank          (tlb_bank_q),
      .tlb_lanes         (tlb_lanes_q),
      .tlb_wants_read    (tlb_wants_read),
      .tlb_way           (predict_way),
      .tlb_same_line     (tlb_same_line),
      .tlb_cancel        (tlb_bank_cancel),
      .tlb_read          (tlb_read),
      .reread_valid      (reread_valid_q),
      .reread_set        (reread_set_q),
      .reread_bank       (reread_bank_q),
      .reread_way        (reread_way_q),
      .reread_lanes      (reread_lanes_q),
      .reserve_now_valid (reserve_now_valid_q),
      .reserve_now_bank  (reserve_now_bank_q),
      .reserve_next_valid(reserve_next_valid_q),
      .reserve_next_bank (reserve_next_bank_q),
      .fill_valid        (fill.fill_valid),
      .fill_set          (fill.fill_set),
      .fill_way          (fill.fill_way),
      .fill_beat         (fill.fill_beat),
      .fill_data         (fill.fill_data),
      .fill_urgent       (fill.fill_urgent),
      .fill_ready        (fill.fill_ready),
      .read_valid        (fill.read_valid),
      .read_snoop        (fill.read_snoop),
      .read_urgent       (read_urgent),
      .read_set          (fill.read_set),
      .read_way          (fill.read_way),
      .read_beat         (fill.read_beat),
      .read_ready        (fill.read_ready),
      .write_valid       (store_write_valid),
      .write_set         (store.write_set),
      .write_way         (store.write_way),
      .write_bank        (store.write_bank),
      .write_lanes       (store.write_lane_mask),
      .write_data        (store.write_data),
      .write_urgent      (store.write_urgent),
      .write_ready       (store.write_ready),
      .merge_valid       (store_merge_valid),
      .merge_set         (store.merge_set),
      .merge_way         (store.merge_way),
      .merge_bank        (store.merge_bank),
      .merge_urgent      (store.merge_urgent),
      .merge_ready       (store.merge_ready),
      .data_ce           (data_ce),
      .data_addr         (data_addr),
      .data_we           (data_we),
      .data_wdata        (data_wdata),
      .bank_user         (bank_user)
  );

  // Data arrays
  flg_dcache_data #(
      .L1_WAYS(L1_WAYS)
  ) u_data (
      .clk  (clk),
      .ce   (data_ce),
      .addr (data_addr),
      .we   (data_we),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  // Line state, locks and replacement
  logic [  L1_WAYS-1:0]                victim_exclude;
  logic [  L1_WAYS-1:0][          2:0] victim_row_state;
  logic [  L1_WAYS-1:0]                victim_row_lock;
  logic                                victim_found;
  logic [WAY_WIDTH-1:0]                victim_way;
  logic [          2:0]                touch_valid;
  logic [          2:0][SET_WIDTH-1:0] touch_set;
  logic [          2:0][WAY_WIDTH-1:0] touch_way;

  assign state_take  = fill.state_valid && fill.state_ready;
  assign victim_take = fill.victim_valid && fill.victim_ready && fill.victim_take;
  assign write_take  = store_write_valid && store.write_ready;
  assign merge_take  = store_merge_valid && store.merge_ready;
  assign read_take   = fill.read_valid && fill.read_ready;

  assign touch_valid = {state_take && fill.state_write_tag, data_hit[1], data_hit[0]};
  assign touch_set   = {fill.state_set, data_set_q[1], data_set_q[0]};
  assign touch_way   = {fill.state_way, data_way[1], data_way[0]};

  flg_dcache_state #(
      .L1_WAYS(L1_WAYS)
  ) u_state (
      .clk               (clk),
      .rst               (rst),
      .dirty_valid       (write_take),
      .dirty_set         (store.write_set),
      .dirty_way         (store.write_way),
      .take_valid        (victim_take),
      .take_set          (fill.victim_set),
      .take_way          (choice_way),
      .update_valid      (state_take),
      .update_set        (fill.state_set),
      .update_way        (fill.state_way),
      .update_write_state(fill.state_write_state),
      .update_state      (fill.state_value),
      .update_lock_set   (fill.state_lock_set),
      .update_lock_clear (fill.state_lock_clear),
      .touch_valid       (touch_valid),
      .touch_set         (touch_set),
      .touch_way         (touch_way),
      .victim_set        (fill.victim_set),
      .victim_exclude    (victim_exclude),
      .victim_found      (victim_found),
      .victim_way        (victim_way),
      .victim_row_state  (victim_row_state),
      .victim_row_lock   (victim_row_lock),
      .line_state        (line_state),
      .line_lock         (line_lock)
  );

  assign fill.state_ready = !rst && (!fill.state_write_tag || tag_write_grant);

  // TLB stage: register the AG grant
  always_ff @(posedge clk) begin
    if (rst) tlb_valid_q <= '0;
    else tlb_valid_q <= ag_grant;
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    always_ff @(posedge clk) begin
      if (ag_grant[pipe]) begin
        tlb_set_q[pipe]   <= ag_set[pipe];
        tlb_bank_q[pipe]  <= ag_bank[pipe];
        tlb_lanes_q[pipe] <= ag_lanes[pipe];
      end
    end

    assign tlb_live[pipe] = tlb_valid_q[pipe] && tlb_pipe_valid[pipe];
    assign tlb_hash[pipe] = waypred_hash(tlb_va[pipe]);

    // Predict only ways that hold a line. A tag written during the TLB stage makes the
    // registered copy stale, so that way cannot hit in DATA.
    always_comb begin
      for (int way = 0; way < L1_WAYS; way++) begin
        tlb_ways_valid[pipe][way] = line_valid(line_state[tlb_set_q[pipe]][way]);
        tlb_stale[pipe][way] = tag_write_grant && fill.state_set == tlb_set_q[pipe] &&
            fill.state_way == WAY_WIDTH'(way);
      end
    end

    flg_way_pred #(
        .L1_WAYS(L1_WAYS)
    ) u_way_pred (
        .clk           (clk),
        .rst           (rst),
        .enable        (waypred_enable),
        .read_valid    (ag_valid[pipe]),
        .read_set      (ag_set[pipe]),
        .lookup_set    (tlb_set_q[pipe]),
        .lookup_hash   (tlb_hash[pipe]),
        .lookup_ways   (tlb_ways_valid[pipe]),
        .predict_valid (predict_valid[pipe]),
        .predict_way   (predict_way[pipe]),
        .insert_valid  (pred_insert_valid),
        .insert_set    (pred_insert_set),
        .insert_way    (pred_insert_way),
        .insert_hash   (pred_insert_hash),
        .insert_full   (pred_insert_full),
        .insert_row    (pred_insert_row),
        .lookup_row    (tlb_row[pipe]),
        .insert_dropped(pred_insert_dropped[pipe])
    );

    assign tlb_wants_read[pipe] = tlb_live[pipe] && predict_valid[pipe] && !tlb_no_read[pipe];

    // A mispredict in DATA always takes out the same pipe's TLB-stage load. Its data read
    // has already launched, because the tag compare is too late for the macro enable.
    assign tlb_cancel[pipe] = tlb_valid_q[pipe] && (tlb_bank_cancel[pipe] || data_mispredict[pipe]);

    // DATA stage: register the tags read in AG
    always_ff @(posedge clk) begin
      if (rst) data_valid_q[pipe] <= 1'b0;
      else data_valid_q[pipe] <= tlb_live[pipe] && !tlb_cancel[pipe];
    end

    always_ff @(posedge clk) begin
      if (tlb_live[pipe]) begin
        data_set_q[pipe]      <= tlb_set_q[pipe];
        data_bank_q[pipe]     <= tlb_bank_q[pipe];
        data_lanes_q[pipe]    <= tlb_lanes_q[pipe];
        data_tag_q[pipe]      <= tag_rdata[tlb_set_q[pipe][SetBankWidth-1:0]][pipe];
        data_stale_q[pipe]    <= tlb_stale[pipe];
        data_read_q[pipe]     <= tlb_read[pipe];
        data_read_way_q[pipe] <= predict_way[pipe];
        data_no_read_q[pipe]  <= tlb_no_read[pipe];
        data_hash_q[pipe]     <= tlb_hash[pipe];
        data_row_q[pipe]      <= tlb_row[pipe];
      end
    end

    // Compare tags
    assign data_live[pipe] = data_valid_q[pipe] && data_pipe_valid[pipe];

    always_comb begin
      for (int way = 0; way < L1_WAYS; way++) begin
        data_hit_ways[pipe][way] = line_valid(line_state[data_set_q[pipe]][way]) &&
            !data_stale_q[pipe][way] && data_tag_q[pipe][way] == data_ptag[pipe];
      end
      data_way[pipe] = '0;
      for (int way = L1_WAYS - 1; way >= 0; way--) begin
        if (data_hit_ways[pipe][way]) data_way[pipe] = WAY_WIDTH'(way);
      end
      data_hit[pipe] = data_live[pipe] && |data_hit_ways[pipe];
      data_state[pipe] = data_hit[pipe] ? state_at(line_state, data_set_q[pipe], data_way[pipe]) :
          LINE_INVALID;
      data_mispredict[pipe] = data_hit[pipe] && !data_no_read_q[pipe] &&
          !(data_read_q[pipe] && data_read_way_q[pipe] == data_way[pipe]);
    end

    // Re-read the hit way next cycle
    always_ff @(posedge clk) begin
      if (rst) reread_valid_q[pipe] <= 1'b0;
      else reread_valid_q[pipe] <= data_mispredict[pipe];
    end

    always_ff @(posedge clk) begin
      if (data_mispredict[pipe]) begin
        reread_set_q[pipe]   <= data_set_q[pipe];
        reread_bank_q[pipe]  <= data_bank_q[pipe];
        reread_way_q[pipe]   <= data_way[pipe];
        reread_lanes_q[pipe] <= data_lanes_q[pipe];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) reread_out_valid_q[pipe] <= 1'b0;
      else reread_out_valid_q[pipe] <= reread_valid_q[pipe];
    end

    always_ff @(posedge clk) begin
      if (reread_valid_q[pipe]) begin
        reread_out_bank_q[pipe] <= reread_bank_q[pipe];
        reread_out_way_q[pipe]  <= reread_way_q[pipe];
      end
    end

    // WB stage: register the predicted way's word
    always_ff @(posedge clk) begin
      if (rst) wb_valid_q[pipe] <= 1'b0;
      else wb_valid_q[pipe] <= data_hit[pipe] && !data_mispredict[pipe] && data_read_q[pipe];
    end

    always_ff @(posedge clk) begin
      if (data_live[pipe] && data_read_q[pipe]) begin
        wb_word_q[pipe] <= bank_word(data_rdata, data_bank_q[pipe], data_read_way_q[pipe]);
      end
    end

    assign wb_data_valid[pipe] = wb_valid_q[pipe] || reread_out_valid_q[pipe];
    assign wb_data[pipe] = reread_out_valid_q[pipe] ? bank_word(
        data_rdata, reread_out_bank_q[pipe], reread_out_way_q[pipe]
    ) : wb_word_q[pipe];
  end

  assign tlb_same_line = tlb_va[0][VA_WIDTH-1:LINE_OFFSET_WIDTH] ==
      tlb_va[1][VA_WIDTH-1:LINE_OFFSET_WIDTH];

  // Drive the load interfaces
  assign load0.ag_grant = ag_grant[0];
  assign load1.ag_grant = ag_grant[1];
  assign load0.tlb_cancel = tlb_cancel[0];
  assign load1.tlb_cancel = tlb_cancel[1];
  assign load0.data_hit = data_hit[0];
  assign load1.data_hit = data_hit[1];
  assign load0.data_way = data_way[0];
  assign load1.data_way = data_way[1];
  assign load0.data_state = data_state[0];
  assign load1.data_state = data_state[1];
  assign load0.data_mispredict = data_mispredict[0];
  assign load1.data_mispredict = data_mispredict[1];
  assign load0.wb_data_valid = wb_data_valid[0];
  assign load1.wb_data_valid = wb_data_valid[1];
  assign load0.wb_data = wb_data[0];
  assign load1.wb_data = wb_data[1];

  // Way predictor updates: fills on port 0, one mispredict on port 1 with the row it read
  always_comb begin
    pred_insert_valid[0] = state_take && fill.state_write_tag;
    pred_insert_set[0]   = fill.state_set;
    pred_insert_way[0]   = fill.state_way;
    pred_insert_hash[0]  = fill.state_va_hash;
    pred_insert_full[0]  = 1'b0;
    pred_insert_row[0]   = '0;
    pred_insert_valid[1] = waypred_enable && |data_mispredict;
    pred_insert_set[1]   = data_mispredict[0] ? data_set_q[0] : data_set_q[1];
    pred_insert_way[1]   = data_mispredict[0] ? data_way[0] : data_way[1];
    pred_insert_hash[1]  = data_mispredict[0] ? data_hash_q[0] : data_hash_q[1];
    pred_insert_full[1]  = 1'b1;
    pred_insert_row[1]   = data_mispredict[0] ? data_row_q[0] : data_row_q[1];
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
      reserve_next_bank_q <= store.merge_bank;
      reserve_next_set_q  <= store.merge_set;
      reserve_next_way_q  <= store.merge_way;
    end
    if (reserve_next_valid_q) begin
      reserve_now_bank_q <= reserve_next_bank_q;
      reserve_now_set_q  <= reserve_next_set_q;
      reserve_now_way_q  <= reserve_next_way_q;
    end
  end

  // Merge read answer
  logic                  merge_resp_valid_q;
  logic [BANK_WIDTH-1:0] merge_resp_bank_q;
  logic [ WAY_WIDTH-1:0] merge_resp_way_q;

  always_ff @(posedge clk) begin
    if (rst) merge_resp_valid_q <= 1'b0;
    else merge_resp_valid_q <= merge_take;
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      merge_resp_bank_q <= store.merge_bank;
      merge_resp_way_q  <= store.merge_way;
    end
  end

  assign store.merge_resp_valid = merge_resp_valid_q;
  assign store.merge_resp_data  = bank_word(data_rdata, merge_resp_bank_q, merge_resp_way_q);

  // Line read answer
  logic                 read_resp_valid_q;
  logic                 read_resp_beat_q;
  logic [WAY_WIDTH-1:0] read_resp_way_q;

  always_ff @(posedge clk) begin
    if (rst) read_resp_valid_q <= 1'b0;
    else read_resp_valid_q <= read_take;
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      read_resp_beat_q <= fill.read_beat;
      read_resp_way_q  <= fill.read_way;
    end
  end

  always_comb begin
    for (int part = 0; part < HalfBanks; part++) begin
      fill.read_resp_data[part*WORD_WIDTH+:WORD_WIDTH] =
          bank_word(data_rdata, {read_resp_beat_q, (BANK_WIDTH - 1)'(part)}, read_resp_way_q);
    end
  end

  assign fill.read_resp_valid = read_resp_valid_q;
  assign fill.read_resp_beat = read_resp_beat_q;

  // Raise a waiting writeback read past its bound
  assign read_urgent = read_wait_q == ReadWaitWidth'(ReadWaitBound);

  always_ff @(posedge clk) begin
    if (rst || !fill.read_valid || fill.read_snoop || fill.read_ready) read_wait_q <= '0;
    else if (!read_urgent) read_wait_q <= read_wait_q + 1'b1;
  end

  // Probe and victim answers
  assign fill.victim_way = choice_way;

  logic [1:0][TagCopies-1:0][L1_WAYS-1:0] probe_hits;

  flg_dcache_probe #(
      .L1_WAYS(L1_WAYS)
  ) u_probe (
      .clk             (clk),
      .rst             (rst),
      .line_state      (line_state),
      .line_lock       (line_lock),
      .victim_row_state(victim_row_state),
      .victim_row_lock (victim_row_lock),
      .tag_rdata       (tag_rdata),
      .merge_valid     ({amo_lock.valid, reserve_now_valid_q, reserve_next_valid_q}),
      .merge_set       ({amo_lock.set, reserve_now_set_q, reserve_next_set_q}),
      .merge_way       ({amo_lock.way, reserve_now_way_q, reserve_next_way_q}),
      .fill_take       (fill.probe_valid && fill.probe_ready),
      .fill_set        (fill.probe_set),
      .fill_ptag       (fill.probe_ptag),
      .fill_resp_valid (fill.probe_resp_valid),
      .fill_resp_hit   (fill.probe_resp_hit),
      .fill_resp_set   (fill.probe_resp_set),
      .fill_resp_way   (fill.probe_resp_way),
      .fill_resp_state (fill.probe_resp_state),
      .fill_resp_locked(fill.probe_resp_locked),
      .store_take      (store.probe_valid && store.probe_ready),
      .store_set       (store.probe_set),
      .store_ptag      (store.probe_ptag),
      .store_resp_valid(store.probe_resp_valid),
      .store_resp_hit  (store.probe_resp_hit),
      .store_resp_set  (store.probe_resp_set),
      .store_resp_way  (store.probe_resp_way),
      .store_resp_state(store.probe_resp_state),
      .victim_read     (victim_read_grant),
      .victim_valid    (fill.victim_valid),
      .victim_set      (fill.victim_set),
      .victim_found    (victim_found),
      .victim_way      (victim_way),
      .victim_guard    (victim_guard),
      .victim_exclude  (victim_exclude),
      .choice_set      (choice_set),
      .choice_way      (choice_way),
      .choice_guard    (choice_guard),
      .victim_ready    (fill.victim_ready),
      .victim_state    (fill.victim_state),
      .victim_ptag     (fill.victim_ptag),
      .probe_hits      (probe_hits)
  );

  // Count data-way reads
  logic [2:0] way_reads;

  always_comb begin
    int count;
    count = int'(merge_take);
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      count += int'(tlb_read[pipe]) + int'(reread_valid_q[pipe]);
    end
    if (tlb_read[0] && tlb_read[1] && tlb_bank_q[0] == tlb_bank_q[1] &&
        predict_way[0] == predict_way[1]) begin
      count -= 1;
    end
    if (reread_valid_q[0] && reread_valid_q[1] && reread_bank_q[0] == reread_bank_q[1] &&
        reread_way_q[0] == reread_way_q[1]) begin
      count -= 1;
    end
    way_reads = 3'(count);
  end

  // Register the count to keep the bank arbiter off the output port
  always_ff @(posedge clk) begin
    if (rst) evt_data_way_reads <= '0;
    else evt_data_way_reads <= way_reads;
  end

  logic unused_inputs;
  assign unused_inputs = ^{pred_insert_dropped, bank_user};

endmodule

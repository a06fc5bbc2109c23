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
  localparam int TagCopies = 2;
  localparam int StorePlaces = 3;

  typedef logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0][LANE_WIDTH-1:0] data_rd_t;
  typedef logic [TAG_SET_BANKS-1:0][TagCopies-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] tag_rd_t;

  // Check the supported shapes
  if (L1_WAYS != 4 && L1_WAYS != 8) begin : g_bad_ways
    $error("flg_dcache: L1_WAYS must be 4 or 8");
  end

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

  // TLB stage
  logic [ LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        tlb_set_q;
  logic [ LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        tlb_bank_q;
  logic [ LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        tlb_lanes_q;
  logic [ LOAD_PIPES-1:0]                                               tlb_live;
  logic [ LOAD_PIPES-1:0][          L1_WAYS-1:0]                        tlb_ways_valid;
  logic [ LOAD_PIPES-1:0]                                               predict_valid;
  logic [ LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        predict_way;
  logic [ LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0]                        tlb_hash;
  logic [ LOAD_PIPES-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] tlb_row;
  logic [ LOAD_PIPES-1:0]                                               tlb_row_known;
  logic [ LOAD_PIPES-1:0]                                               tlb_wants_read;
  logic [ LOAD_PIPES-1:0]                                               tlb_read;
  logic [ LOAD_PIPES-1:0]                                               tlb_bank_cancel;
  logic [ LOAD_PIPES-1:0]                                               tlb_cancel;
  logic                                                                 tlb_same_line;

  // DATA stage
  logic [ LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        data_set_q;
  logic [ LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        data_bank_q;
  logic [ LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        data_lanes_q;
  logic [ LOAD_PIPES-1:0]                                               data_read_q;
  logic [ LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        data_read_way_q;
  logic [ LOAD_PIPES-1:0]                                               data_live;
  logic [ LOAD_PIPES-1:0][          L1_WAYS-1:0]                        data_hit_ways;
  logic [ LOAD_PIPES-1:0]                                               data_hit;
  logic [ LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        data_way;
  logic [ LOAD_PIPES-1:0][                  2:0]                        data_state;
  logic [ LOAD_PIPES-1:0]                                               data_mispredict;

  // Re-read and WB stages
  logic [ LOAD_PIPES-1:0]                                               reread_valid_q;
  logic [ LOAD_PIPES-1:0][        SET_WIDTH-1:0]                        reread_set_q;
  logic [ LOAD_PIPES-1:0][       BANK_WIDTH-1:0]                        reread_bank_q;
  logic [ LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        reread_way_q;
  logic [ LOAD_PIPES-1:0][   LANES_PER_BANK-1:0]                        reread_lanes_q;
  logic [ LOAD_PIPES-1:0]                                               wb_data_valid;
  logic [ LOAD_PIPES-1:0][       WORD_WIDTH-1:0]                        wb_data;

  // Store write gate and merge write reservations
  logic                                                                 write_owned;
  logic                                                                 merge_allowed;
  logic                                                                 merge_held;
  logic [StorePlaces-1:0][        SET_WIDTH-1:0]                        place_set_q;
  logic [StorePlaces-1:0][        WAY_WIDTH-1:0]                        place_way_q;
  logic [StorePlaces-1:0]                                               place_owned_q;
  logic [StorePlaces-1:0]                                               place_taken_q;
  logic                                                                 reserve_next_valid_q;
  logic [ BANK_WIDTH-1:0]                                               reserve_next_bank_q;
  logic [  SET_WIDTH-1:0]                                               reserve_next_set_q;
  logic [  WAY_WIDTH-1:0]                                               reserve_next_way_q;
  logic                                                                 reserve_now_valid_q;
  logic [ BANK_WIDTH-1:0]                                               reserve_now_bank_q;
  logic [  SET_WIDTH-1:0]                                               reserve_now_set_q;
  logic [  WAY_WIDTH-1:0]                                               reserve_now_way_q;
  logic [    L1_WAYS-1:0]                                               victim_guard;
  logic [  SET_WIDTH-1:0]                                               choice_set;
  logic [  WAY_WIDTH-1:0]                                               choice_way;
  logic                                                                 choice_guard;

  // Takes and grants
  logic                                                                 merge_take;
  logic                                                                 write_take;
  logic                                                                 state_take;
  logic                                                                 victim_take;
  logic                                                                 tag_write_grant;
  logic                                                                 read_urgent;
  logic                                                                 victim_read_grant;

  // Way predictor updates
  logic                                                                 pred_read_held;
  logic [            1:0]                                               pred_insert_valid;
  logic [            1:0][        SET_WIDTH-1:0]                        pred_insert_set;
  logic [            1:0][        WAY_WIDTH-1:0]                        pred_insert_way;
  logic [            1:0][PARTIAL_TAG_WIDTH-1:0]                        pred_insert_hash;
  logic [            1:0]                                               pred_insert_full;
  logic [            1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] pred_insert_row;
  logic [ LOAD_PIPES-1:0]                                               pred_insert_dropped;

  assign state_take  = fill.state_valid && fill.state_ready;
  assign victim_take = fill.victim_valid && fill.victim_ready && fill.victim_take;
  assign write_take  = store.write_valid && store.write_ready;
  assign merge_take  = store.merge_valid && store.merge_ready;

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

  // Store write gate
  flg_dcache_write_gate #(
      .L1_WAYS(L1_WAYS)
  ) u_write_gate (
      .clk                 (clk),
      .rst                 (rst),
      .line_state          (line_state),
      .write_valid         (store.write_valid),
      .write_set           (store.write_set),
      .write_way           (store.write_way),
      .merge_valid         (store.merge_valid),
      .merge_set           (store.merge_set),
      .merge_way           (store.merge_way),
      .merge_bank          (store.merge_bank),
      .merge_take          (merge_take),
      .next_set            (store.next_set),
      .next_way            (store.next_way),
      .state_valid         (fill.state_valid),
      .state_take          (state_take),
      .state_write_state   (fill.state_write_state),
      .state_set           (fill.state_set),
      .state_way           (fill.state_way),
      .state_value         (fill.state_value),
      .probe_take          (fill.probe_valid && fill.probe_ready),
      .probe_snoop         (fill.probe_snoop),
      .probe_pair          (fill.probe_set[SET_WIDTH-2:0]),
      .victim_take         (victim_take),
      .victim_set          (fill.victim_set),
      .choice_set          (choice_set),
      .choice_way          (choice_way),
      .lock_valid          (amo_lock.valid),
      .lock_set            (amo_lock.set),
      .lock_way            (amo_lock.way),
      .write_owned         (write_owned),
      .merge_allowed       (merge_allowed),
      .victim_guard        (victim_guard),
      .choice_guard        (choice_guard),
      .place_set_q         (place_set_q),
      .place_way_q         (place_way_q),
      .place_owned_q       (place_owned_q),
      .place_taken_q       (place_taken_q),
      .reserve_next_valid_q(reserve_next_valid_q),
      .reserve_next_bank_q (reserve_next_bank_q),
      .reserve_next_set_q  (reserve_next_set_q),
      .reserve_next_way_q  (reserve_next_way_q),
      .reserve_now_valid_q (reserve_now_valid_q),
      .reserve_now_bank_q  (reserve_now_bank_q),
      .reserve_now_set_q   (reserve_now_set_q),
      .reserve_now_way_q   (reserve_now_way_q)
  );

  // Mark a merge read of the line the atomics hold
  assign merge_held = amo_lock.valid && amo_lock.set == store.merge_set &&
      amo_lock.way == store.merge_way;

  // Bank arbitration
  flg_bank_arb #(
      .L1_WAYS(L1_WAYS)
  ) u_bank_arb (
      .clk               (clk),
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
      .write_valid       (store.write_valid),
      .write_owned       (write_owned),
      .write_set         (store.write_set),
      .write_way         (store.write_way),
      .write_bank        (store.write_bank),
      .write_lanes       (store.write_lane_mask),
      .write_data        (store.write_data),
      .write_urgent      (store.write_urgent),
      .write_ready       (store.write_ready),
      .merge_valid       (store.merge_valid),
      .merge_allowed     (merge_allowed),
      .merge_held        (merge_held),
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

  // TLB and DATA stages
  logic                                                pred_train_valid;
  logic [        SET_WIDTH-1:0]                        pred_train_set;
  logic [        WAY_WIDTH-1:0]                        pred_train_way;
  logic [PARTIAL_TAG_WIDTH-1:0]                        pred_train_hash;
  logic [          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] pred_train_row;

  flg_dcache_lookup #(
      .L1_WAYS(L1_WAYS)
  ) u_lookup (
      .clk             (clk),
      .rst             (rst),
      .waypred_enable  (waypred_enable),
      .ag_grant        (ag_grant),
      .ag_set          (ag_set),
      .ag_bank         (ag_bank),
      .ag_lanes        (ag_lanes),
      .tlb_pipe_valid  (tlb_pipe_valid),
      .tlb_va          (tlb_va),
      .tlb_no_read     (tlb_no_read),
      .data_pipe_valid (data_pipe_valid),
      .data_ptag       (data_ptag),
      .line_state      (line_state),
      .tag_rdata       (tag_rdata),
      .tag_write_grant (tag_write_grant),
      .tag_write_set   (fill.state_set),
      .tag_write_way   (fill.state_way),
      .predict_valid   (predict_valid),
      .predict_way     (predict_way),
      .tlb_row         (tlb_row),
      .tlb_row_known   (tlb_row_known),
      .tlb_hash        (tlb_hash),
      .tlb_ways_valid  (tlb_ways_valid),
      .pred_train_valid(pred_train_valid),
      .pred_train_set  (pred_train_set),
      .pred_train_way  (pred_train_way),
      .pred_train_hash (pred_train_hash),
      .pred_train_row  (pred_train_row),
      .tlb_bank_cancel (tlb_bank_cancel),
      .tlb_read        (tlb_read),
      .tlb_set_q       (tlb_set_q),
      .tlb_bank_q      (tlb_bank_q),
      .tlb_lanes_q     (tlb_lanes_q),
      .tlb_live        (tlb_live),
      .tlb_wants_read  (tlb_wants_read),
      .tlb_cancel      (tlb_cancel),
      .tlb_same_line   (tlb_same_line),
      .data_set_q      (data_set_q),
      .data_bank_q     (data_bank_q),
      .data_lanes_q    (data_lanes_q),
      .data_read_q     (data_read_q),
      .data_read_way_q (data_read_way_q),
      .data_live       (data_live),
      .data_hit_ways   (data_hit_ways),
      .data_hit        (data_hit),
      .data_way        (data_way),
      .data_state      (data_state),
      .data_mispredict (data_mispredict)
  );

  // Skip predictor reads while the fill port is urgent, so that the fills' partial tags find
  // free cycles to be written. Loads that retry against urgent fill beats would read in every
  // cycle.
  assign pred_read_held = fill.fill_valid && fill.fill_urgent;

  // Way predictors, one a pipe
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    flg_way_pred #(
        .L1_WAYS(L1_WAYS)
    ) u_way_pred (
        .clk             (clk),
        .rst             (rst),
        .enable          (waypred_enable),
        .read_valid      (ag_valid[pipe] && !pred_read_held),
        .read_set        (ag_set[pipe]),
        .lookup_set      (tlb_set_q[pipe]),
        .lookup_hash     (tlb_hash[pipe]),
        .lookup_ways     (tlb_ways_valid[pipe]),
        .predict_valid   (predict_valid[pipe]),
        .predict_way     (predict_way[pipe]),
        .insert_valid    (pred_insert_valid),
        .insert_set      (pred_insert_set),
        .insert_way      (pred_insert_way),
        .insert_hash     (pred_insert_hash),
        .insert_full     (pred_insert_full),
        .insert_row      (pred_insert_row),
        .lookup_row      (tlb_row[pipe]),
        .lookup_row_known(tlb_row_known[pipe]),
        .insert_dropped  (pred_insert_dropped[pipe])
    );
  end

  // Insert fills on port 0 and train on port 1
  always_comb begin
    pred_insert_valid[0] = state_take && fill.state_write_tag;
    pred_insert_set[0]   = fill.state_set;
    pred_insert_way[0]   = fill.state_way;
    pred_insert_hash[0]  = fill.state_va_hash;
    pred_insert_full[0]  = 1'b0;
    pred_insert_row[0]   = '0;
    pred_insert_valid[1] = pred_train_valid;
    pred_insert_set[1]   = pred_train_set;
    pred_insert_way[1]   = pred_train_way;
    pred_insert_hash[1]  = pred_train_hash;
    pred_insert_full[1]  = 1'b1;
    pred_insert_row[1]   = pred_train_row;
  end

  // Re-read and WB stages, merge and line read answers
  flg_dcache_return #(
      .L1_WAYS(L1_WAYS)
  ) u_return (
      .clk               (clk),
      .rst               (rst),
      .data_rdata        (data_rdata),
      .tlb_read          (tlb_read),
      .tlb_bank_q        (tlb_bank_q),
      .predict_way       (predict_way),
      .data_live         (data_live),
      .data_hit          (data_hit),
      .data_mispredict   (data_mispredict),
      .data_read_q       (data_read_q),
      .data_set_q        (data_set_q),
      .data_bank_q       (data_bank_q),
      .data_lanes_q      (data_lanes_q),
      .data_way          (data_way),
      .data_read_way_q   (data_read_way_q),
      .reread_valid_q    (reread_valid_q),
      .reread_set_q      (reread_set_q),
      .reread_bank_q     (reread_bank_q),
      .reread_way_q      (reread_way_q),
      .reread_lanes_q    (reread_lanes_q),
      .wb_data_valid     (wb_data_valid),
      .wb_data           (wb_data),
      .merge_take        (merge_take),
      .merge_bank        (store.merge_bank),
      .merge_way         (store.merge_way),
      .merge_resp_valid  (store.merge_resp_valid),
      .merge_resp_data   (store.merge_resp_data),
      .read_valid        (fill.read_valid),
      .read_snoop        (fill.read_snoop),
      .read_ready        (fill.read_ready),
      .read_beat         (fill.read_beat),
      .read_way          (fill.read_way),
      .read_urgent       (read_urgent),
      .read_resp_valid   (fill.read_resp_valid),
      .read_resp_beat    (fill.read_resp_beat),
      .read_resp_data    (fill.read_resp_data),
      .evt_data_way_reads(evt_data_way_reads)
  );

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

  // Keep the checker's views
  logic unused_signals;
  assign unused_signals = ^{
    pred_insert_dropped,
    bank_user,
    data_hit_ways,
    place_set_q,
    place_way_q,
    place_owned_q,
    place_taken_q
  };

endmodule

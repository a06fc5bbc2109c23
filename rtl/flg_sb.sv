// Committed store buffer

module flg_sb
  import flg_pkg::*;
#(
    parameter int SB_ENTRIES = 16,
    parameter int PROBE_BOUND = 8,
    parameter int DRAIN_BOUND = 16,
    localparam int LineBits = LINE_BYTES * 8,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Committed stores from the SQ head
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [WORD_ADDR_WIDTH-1:0] push_word,
    input  logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input  logic [     WORD_WIDTH-1:0] push_data,
    input  logic                       push_va_bit,
    input  logic                       push_uncached,
    input  logic                       epoch_start,
    output logic                       empty,

    // Forwarding view
    output logic [SB_ENTRIES-1:0]                      fwd_valid,
    output logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] fwd_line,
    output logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] fwd_byte_mask,
    output logic [SB_ENTRIES-1:0][       LineBits-1:0] fwd_data,
    output logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] fwd_older,

    flg_dc_store_if.store dc,
    flg_sb_coh_if.sb      coh,

    // Uncached stores, and whether the SQ holds no committed store after this cycle
          flg_uncached_store_if.sb uncached,
    input logic                    sq_drained,

    output logic [1:0] evt_store_error,
    output logic evt_full_search
);

  logic      [     SB_ENTRIES-1:0]                      entry_valid;
  sb_state_e [     SB_ENTRIES-1:0]                      entry_state;
  logic      [     SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic      [     SB_ENTRIES-1:0][      SET_WIDTH-1:0] entry_set;
  logic      [     SB_ENTRIES-1:0][      WAY_WIDTH-1:0] entry_way;
  logic      [     SB_ENTRIES-1:0]                      entry_uncached;
  logic      [     SB_ENTRIES-1:0][     SB_ENTRIES-1:0] older;
  logic      [     SB_ENTRIES-1:0][     LINE_BYTES-1:0] entry_byte_mask;
  logic      [     SB_ENTRIES-1:0][       LineBits-1:0] entry_data;
  logic      [     SB_ENTRIES-1:0][     DATA_BANKS-1:0] entry_stored_banks;
  logic      [     SB_ENTRIES-1:0][     DATA_BANKS-1:0] pending_banks;
  logic      [     SB_ENTRIES-1:0]                      owned;
  logic      [     SB_ENTRIES-1:0]                      eligible;
  logic      [     SB_ENTRIES-1:0]                      still_waiting;
  logic      [     SB_ENTRIES-1:0]                      grant_hit;
  logic      [     SB_ENTRIES-1:0]                      lost_hit;
  logic                                                 lost_search;
  logic      [LINE_ADDR_WIDTH-1:0]                      lost_lookup;
  logic      [     SB_ENTRIES-1:0]                      filter_entry;

  logic      [LINE_ADDR_WIDTH-1:0]                      push_line;
  logic      [     BANK_WIDTH-1:0]                      push_bank;
  logic                                                 push_fire;
  // Only the bound checkers read the allocation strobe here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 push_alloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     SB_ENTRIES-1:0]                      line_enable;
  logic      [     SB_ENTRIES-1:0]                      data_enable;

  logic                                                 getm_fire;
  logic      [     SB_ENTRIES-1:0]                      getm_line_hit;

  logic                                                 probe_answer;
  logic      [   SbIndexWidth-1:0]                      probe_index;
  logic                                                 probe_owned;
  logic                                                 probe_lost;
  logic                                                 probe_line_waiting;
  logic                                                 probe_offer_load;
  logic      [     SB_ENTRIES-1:0]                      probe_choice;

  logic      [     SB_ENTRIES-1:0]                      drain_pick;
  logic      [     BANK_WIDTH-1:0]                      drain_bank;
  logic      [ BYTES_PER_WORD-1:0]                      drain_byte_mask;
  logic      [     WORD_WIDTH-1:0]                      drain_data;
  logic                                                 ahead_load;
  logic                                                 ahead_valid;
  logic      [   SbIndexWidth-1:0]                      ahead_index;
  logic      [     BANK_WIDTH-1:0]                      ahead_bank;
  logic                                                 ahead_drop;
  logic                                                 request_valid;
  logic      [   SbIndexWidth-1:0]                      request_index;
  logic      [     BANK_WIDTH-1:0]                      request_bank;
  logic                                                 request_drop;
  logic                                                 merge_read_valid;
  logic                                                 merge_write_valid;
  logic      [   SbIndexWidth-1:0]                      merge_index;

  logic      [     SB_ENTRIES-1:0]                      uncached_pick;
  logic      [     BANK_WIDTH-1:0]                      uncached_bank;
  logic      [ BYTES_PER_WORD-1:0]                      uncached_byte_mask;
  logic      [     WORD_WIDTH-1:0]                      uncached_data;

  assign push_line = push_word[WORD_ADDR_WIDTH-1:BANK_WIDTH];
  assign push_bank = push_word[BANK_WIDTH-1:0];

  // Entry state, ages and line compares
  flg_sb_entries #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_entries (
      .clk                 (clk),
      .rst                 (rst),
      .push_valid          (push_valid),
      .push_ready          (push_ready),
      .push_line           (push_line),
      .push_va_bit         (push_va_bit),
      .push_uncached       (push_uncached),
      .epoch_start         (epoch_start),
      .push_fire           (push_fire),
      .push_alloc          (push_alloc),
      .line_enable         (line_enable),
      .data_enable         (data_enable),
      .entry_valid         (entry_valid),
      .entry_state         (entry_state),
      .entry_line          (entry_line),
      .entry_set           (entry_set),
      .entry_way           (entry_way),
      .entry_uncached      (entry_uncached),
      .older               (older),
      .entry_stored_banks  (entry_stored_banks),
      .pending_banks       (pending_banks),
      .owned               (owned),
      .eligible            (eligible),
      .still_waiting       (still_waiting),
      .empty               (empty),
      .fwd_valid           (fwd_valid),
      .grant_valid         (coh.grant_valid),
      .grant_line          (coh.grant_line),
      .grant_set           (coh.grant_set),
      .grant_way           (coh.grant_way),
      .grant_error         (coh.grant_error),
      .lost_valid          (coh.lost_valid),
      .lost_snoop          (coh.lost_snoop),
      .lost_line           (coh.lost_line),
      .lost_search         (lost_search),
      .lost_lookup         (lost_lookup),
      .put_error           (coh.put_error),
      .grant_hit           (grant_hit),
      .lost_hit            (lost_hit),
      .getm_fire           (getm_fire),
      .getm_line           (coh.getm_line),
      .getm_line_hit       (getm_line_hit),
      .probe_answer        (probe_answer),
      .probe_index         (probe_index),
      .probe_owned         (probe_owned),
      .probe_lost          (probe_lost),
      .probe_line_waiting  (probe_line_waiting),
      .probe_offer_load    (probe_offer_load),
      .probe_choice        (probe_choice),
      .probe_resp_hit      (dc.probe_resp_hit),
      .probe_resp_set      (dc.probe_resp_set),
      .probe_resp_way      (dc.probe_resp_way),
      .drain_pick          (drain_pick),
      .drain_bank          (drain_bank),
      .ahead_load          (ahead_load),
      .ahead_valid         (ahead_valid),
      .ahead_index         (ahead_index),
      .ahead_bank          (ahead_bank),
      .ahead_drop          (ahead_drop),
      .request_valid       (request_valid),
      .request_index       (request_index),
      .request_bank        (request_bank),
      .request_drop        (request_drop),
      .merge_read_valid    (merge_read_valid),
      .merge_write_valid   (merge_write_valid),
      .merge_index         (merge_index),
      .uncached_accept     (uncached.accept),
      .uncached_offer_index(uncached.offer_index),
      .uncached_done_valid (uncached.done_valid),
      .uncached_done_index (uncached.done_index),
      .used_valid          (coh.used_valid),
      .used_line           (coh.used_line),
      .evt_store_error     (evt_store_error),
      .evt_full_search     (evt_full_search)
  );

  // Bytes and data
  flg_sb_data #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_data (
      .clk               (clk),
      .push_bank         (push_bank),
      .push_byte_mask    (push_byte_mask),
      .push_data         (push_data),
      .line_enable       (line_enable),
      .data_enable       (data_enable),
      .entry_byte_mask   (entry_byte_mask),
      .entry_data        (entry_data),
      .entry_stored_banks(entry_stored_banks)
  );

  // Drain and uncached words
  flg_sb_read #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_read (
      .entry_byte_mask   (entry_byte_mask),
      .entry_data        (entry_data),
      .pending_banks     (pending_banks),
      .drain_pick        (drain_pick),
      .drain_bank        (drain_bank),
      .drain_byte_mask   (drain_byte_mask),
      .drain_data        (drain_data),
      .uncached_pick     (uncached_pick),
      .uncached_bank     (uncached_bank),
      .uncached_byte_mask(uncached_byte_mask),
      .uncached_data     (uncached_data)
  );

  // Tag probes
  flg_sb_probe #(
      .SB_ENTRIES (SB_ENTRIES),
      .PROBE_BOUND(PROBE_BOUND)
  ) u_probe (
      .clk               (clk),
      .rst               (rst),
      .entry_valid       (entry_valid),
      .entry_state       (entry_state),
      .entry_line        (entry_line),
      .entry_set         (entry_set),
      .older             (older),
      .pending_banks     (pending_banks),
      .still_waiting     (still_waiting),
      .grant_hit         (grant_hit),
      .lost_hit          (lost_hit),
      .getm_fire         (getm_fire),
      .getm_line         (coh.getm_line),
      .probe_valid       (dc.probe_valid),
      .probe_set         (dc.probe_set),
      .probe_ptag        (dc.probe_ptag),
      .probe_urgent      (dc.probe_urgent),
      .probe_ready       (dc.probe_ready),
      .probe_resp_valid  (dc.probe_resp_valid),
      .probe_resp_hit    (dc.probe_resp_hit),
      .probe_resp_state  (dc.probe_resp_state),
      .probe_answer      (probe_answer),
      .probe_index       (probe_index),
      .probe_owned       (probe_owned),
      .probe_lost        (probe_lost),
      .probe_line_waiting(probe_line_waiting),
      .probe_offer_load  (probe_offer_load),
      .probe_choice      (probe_choice)
  );

  // GetM offer
  flg_sb_getm #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_getm (
      .clk          (clk),
      .rst          (rst),
      .entry_valid  (entry_valid),
      .entry_state  (entry_state),
      .entry_line   (entry_line),
      .entry_set    (entry_set),
      .older        (older),
      .eligible     (eligible),
      .grant_hit    (grant_hit),
      .getm_valid   (coh.getm_valid),
      .getm_line    (coh.getm_line),
      .getm_set     (coh.getm_set),
      .getm_oldest  (coh.getm_oldest),
      .getm_ready   (coh.getm_ready),
      .getm_fire    (getm_fire),
      .getm_line_hit(getm_line_hit)
  );

  // Lane writes to the L1
  flg_sb_drain #(
      .SB_ENTRIES (SB_ENTRIES),
      .DRAIN_BOUND(DRAIN_BOUND)
  ) u_drain (
      .clk               (clk),
      .rst               (rst),
      .eligible          (eligible),
      .owned             (owned),
      .lost_hit          (lost_hit),
      .older             (older),
      .pending_banks     (pending_banks),
      .entry_set         (entry_set),
      .entry_way         (entry_way),
      .drain_pick        (drain_pick),
      .drain_bank        (drain_bank),
      .drain_byte_mask   (drain_byte_mask),
      .drain_data        (drain_data),
      .dc_write_valid    (dc.write_valid),
      .dc_write_set      (dc.write_set),
      .dc_write_way      (dc.write_way),
      .dc_write_bank     (dc.write_bank),
      .dc_write_lane_mask(dc.write_lane_mask),
      .dc_write_data     (dc.write_data),
      .dc_write_urgent   (dc.write_urgent),
      .dc_write_ready    (dc.write_ready),
      .dc_merge_valid    (dc.merge_valid),
      .dc_merge_set      (dc.merge_set),
      .dc_merge_way      (dc.merge_way),
      .dc_merge_bank     (dc.merge_bank),
      .dc_merge_urgent   (dc.merge_urgent),
      .dc_merge_ready    (dc.merge_ready),
      .dc_merge_resp_data(dc.merge_resp_data),
      .dc_next_set       (dc.next_set),
      .dc_next_way       (dc.next_way),
      .ahead_load        (ahead_load),
      .ahead_valid       (ahead_valid),
      .ahead_index       (ahead_index),
      .ahead_bank        (ahead_bank),
      .ahead_drop        (ahead_drop),
      .request_valid     (request_valid),
      .request_index     (request_index),
      .request_bank      (request_bank),
      .request_drop      (request_drop),
      .merge_read_valid  (merge_read_valid),
      .merge_write_valid (merge_write_valid),
      .merge_index       (merge_index)
  );

  // Uncached offer
  flg_sb_uncached #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_uncached (
      .clk               (clk),
      .rst               (rst),
      .entry_valid       (entry_valid),
      .entry_state       (entry_state),
      .entry_line        (entry_line),
      .entry_uncached    (entry_uncached),
      .older             (older),
      .eligible          (eligible),
      .empty             (empty),
      .push_fire         (push_fire),
      .sq_drained        (sq_drained),
      .uncached_pick     (uncached_pick),
      .uncached_bank     (uncached_bank),
      .uncached_byte_mask(uncached_byte_mask),
      .uncached_data     (uncached_data),
      .offer_valid       (uncached.offer_valid),
      .offer_index       (uncached.offer_index),
      .offer_pa          (uncached.offer_pa),
      .offer_byte_mask   (uncached.offer_byte_mask),
      .offer_data        (uncached.offer_data),
      .accept            (uncached.accept),
      .quiet             (uncached.quiet)
  );

  // Skip the line compare when no cached entry has the lost line's tag
  // The compare sees the filter's held operand, so a skipped loss does not toggle it.
  assign filter_entry = entry_valid & ~entry_uncached;

  flg_line_tag_filter #(
      .ENTRIES       (SB_ENTRIES),
      .QUERIES       (1),
      .LINE_TAG_WIDTH(12),
      .HASH_BITS     (24)
  ) u_filter (
      .clk          (clk),
      .entry_valid  (filter_entry),
      .entry_line   (entry_line),
      .query_valid  (coh.lost_valid),
      .query_line   (coh.lost_line),
      .query_search (lost_search),
      .query_operand(lost_lookup)
  );

  assign coh.sb_empty  = empty;
  assign fwd_line      = entry_line;
  assign fwd_byte_mask = entry_byte_mask;
  assign fwd_data      = entry_data;
  assign fwd_older     = older;

endmodule

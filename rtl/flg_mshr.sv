// Miss handling and coherence

module flg_mshr
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT     = 16,
    parameter  int LQ_ENTRIES     = 72,
    // The data cache owns way selection, so way numbers pass through unchecked here
    /* verilator lint_off UNUSEDPARAM */
    parameter  int L1_WAYS        = 8,
    /* verilator lint_on UNUSEDPARAM */
    localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst,

    // Lookups from the load pipes
    flg_miss_if.mshr miss0,
    flg_miss_if.mshr miss1,

    // Load queue wakeups and hand-over
    flg_lq_wake_if.mshr  wake,
    flg_handover_if.mshr handover,

    // L1 arrays and store buffer
    flg_dc_fill_if.mshr dc,
    flg_sb_coh_if.mshr  sb,

    // Uncached requests
    flg_uncached_req_if.arb uncached,

    // Coherence request channel
    output logic                        creq_valid,
    input  logic                        creq_ready,
    output logic [REQ_OPCODE_WIDTH-1:0] creq_opcode,
    output logic [    COH_ID_WIDTH-1:0] creq_id,
    output logic [        PA_WIDTH-1:0] creq_addr,
    output logic                        creq_beat,
    output logic [      BEAT_WIDTH-1:0] creq_data,
    output logic [      BEAT_BYTES-1:0] creq_mask,

    // Coherence response channel
    input  logic                         cresp_valid,
    output logic                         cresp_ready,
    input  logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input  logic [     COH_ID_WIDTH-1:0] cresp_id,
    input  logic                         cresp_beat,
    input  logic [       BEAT_WIDTH-1:0] cresp_data,
    input  logic                         cresp_error,

    // Coherence snoop channel
    input  logic                          snp_valid,
    output logic                          snp_ready,
    input  logic [SNOOP_OPCODE_WIDTH-1:0] snp_opcode,
    // Snoops name whole lines, so the offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          PA_WIDTH-1:0] snp_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Coherence snoop response channel
    output logic                          srsp_valid,
    input  logic                          srsp_ready,
    output logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    output logic [      COH_ID_WIDTH-1:0] srsp_id,
    output logic [          PA_WIDTH-1:0] srsp_addr,
    output logic                          srsp_beat,
    output logic [        BEAT_WIDTH-1:0] srsp_data,

    // Events
    output logic [MshrCountWidth-1:0] evt_mshr_busy,
    output logic                      evt_snoop
);

  localparam int EntryIdWidth = $clog2(MSHR_COUNT);
  localparam int WbIdWidth = $clog2(WRITEBACK_ENTRIES);

  // Entry status and requests
  logic [        MSHR_COUNT-1:0]                        entry_busy;
  logic [        MSHR_COUNT-1:0]                        entry_woken;
  logic [        MSHR_COUNT-1:0]                        entry_store;
  logic [        MSHR_COUNT-1:0][  LINE_ADDR_WIDTH-1:0] entry_line;
  logic [        MSHR_COUNT-1:0][        SET_WIDTH-1:0] entry_target_set;
  logic [        MSHR_COUNT-1:0][        WAY_WIDTH-1:0] entry_target_way;
  logic [        MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] entry_va_hash;

  logic [        MSHR_COUNT-1:0]                        probe_request;
  logic [        MSHR_COUNT-1:0]                        probe_grant;
  logic [        MSHR_COUNT-1:0]                        probe_resp_mine;
  logic [        MSHR_COUNT-1:0]                        victim_request;
  logic [        MSHR_COUNT-1:0]                        victim_choose;
  logic [        MSHR_COUNT-1:0]                        victim_taken;
  logic [        MSHR_COUNT-1:0][        SET_WIDTH-1:0] victim_set;
  logic [        MSHR_COUNT-1:0]                        state_request;
  logic [        MSHR_COUNT-1:0][                  2:0] state_value;
  logic [        MSHR_COUNT-1:0]                        state_write_tag;
  logic [        MSHR_COUNT-1:0]                        state_write_state;
  logic [        MSHR_COUNT-1:0]                        state_lock_set;
  logic [        MSHR_COUNT-1:0]                        state_lock_clear;
  logic [        MSHR_COUNT-1:0]                        state_grant;
  logic [        MSHR_COUNT-1:0]                        fill_request;
  logic [        MSHR_COUNT-1:0]                        fill_beat;
  logic [        MSHR_COUNT-1:0]                        fill_second_ready;
  logic [        MSHR_COUNT-1:0]                        fill_grant;
  logic [        MSHR_COUNT-1:0]                        get_request;
  logic [        MSHR_COUNT-1:0][ REQ_OPCODE_WIDTH-1:0] get_opcode;
  logic [        MSHR_COUNT-1:0]                        get_grant;
  logic [        MSHR_COUNT-1:0]                        resp_mine;
  logic [        MSHR_COUNT-1:0]                        wake_request;
  logic [        MSHR_COUNT-1:0]                        wake_error;
  logic [        MSHR_COUNT-1:0]                        wake_alias;
  logic [        MSHR_COUNT-1:0]                        wake_grant;
  logic [        MSHR_COUNT-1:0]                        announce_request;
  logic [        MSHR_COUNT-1:0]                        announce_grant;
  logic [        MSHR_COUNT-1:0]                        done_request;
  logic [        MSHR_COUNT-1:0]                        done_present;
  logic [        MSHR_COUNT-1:0]                        done_grant;
  logic [        MSHR_COUNT-1:0]                        ack_pending;
  logic [        MSHR_COUNT-1:0]                        ack_request;
  logic [        MSHR_COUNT-1:0]                        ack_grant;
  logic [        MSHR_COUNT-1:0]                        ack_sent;
  logic [        MSHR_COUNT-1:0]                        oldest_waits;

  // Allocation inputs
  logic [        MSHR_COUNT-1:0]                        alloc_valid;
  logic [        MSHR_COUNT-1:0][  LINE_ADDR_WIDTH-1:0] alloc_line;
  logic [        MSHR_COUNT-1:0][        SET_WIDTH-1:0] alloc_set;
  logic [        MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] alloc_va_hash;
  logic [        MSHR_COUNT-1:0]                        alloc_handover;
  logic [        MSHR_COUNT-1:0]                        alloc_store;
  logic                                                 alloc_oldest;

  // Writeback entries
  logic                                                 writeback_free_any;
  logic [         WbIdWidth-1:0]                        writeback_free_id;
  logic                                                 writeback_alloc;
  logic [ WRITEBACK_ENTRIES-1:0]                        writeback_valid;
  logic [ WRITEBACK_ENTRIES-1:0]                        writeback_read_done;
  logic [ WRITEBACK_ENTRIES-1:0][  LINE_ADDR_WIDTH-1:0] writeback_line;
  logic                                                 writeback_read_request;
  logic [         SET_WIDTH-1:0]                        writeback_read_set;
  logic [         WAY_WIDTH-1:0]                        writeback_read_way;
  logic                                                 writeback_read_beat;
  logic [         WbIdWidth-1:0]                        writeback_read_id;
  logic                                                 writeback_read_grant;
  logic                                                 writeback_resp_valid;
  logic                                                 put_valid;
  logic                                                 put_ready;
  logic [      COH_ID_WIDTH-1:0]                        put_id;
  logic [          PA_WIDTH-1:0]                        put_addr;
  logic                                                 put_beat;
  logic [        BEAT_WIDTH-1:0]                        put_data;
  logic                                                 put_ack_valid;
  logic [         WbIdWidth-1:0]                        snoop_writeback_id;
  logic [    BEATS_PER_LINE-1:0][       BEAT_WIDTH-1:0] snoop_writeback_data;

  // Snoop unit
  logic                                                 snoop_probe_request;
  logic                                                 snoop_accepted;
  logic [         SET_WIDTH-1:0]                        snoop_probe_set;
  logic [         TAG_WIDTH-1:0]                        snoop_probe_ptag;
  logic                                                 snoop_probe_grant;
  logic                                                 snoop_probe_resp;
  logic                                                 snoop_state_request;
  logic [         SET_WIDTH-1:0]                        snoop_state_set;
  logic [         WAY_WIDTH-1:0]                        snoop_state_way;
  logic [                   2:0]                        snoop_state_value;
  logic                                                 snoop_state_grant;
  logic                                                 snoop_read_request;
  logic [         SET_WIDTH-1:0]                        snoop_read_set;
  logic [         WAY_WIDTH-1:0]                        snoop_read_way;
  logic                                                 snoop_read_beat;
  logic                                                 snoop_read_grant;
  logic                                                 snoop_read_resp;
  logic                                                 snoop_resp_valid;
  logic                                                 snoop_resp_ready;
  logic [SRESP_OPCODE_WIDTH-1:0]                        snoop_resp_opcode;
  logic [          PA_WIDTH-1:0]                        snoop_resp_addr;
  logic                                                 snoop_resp_beat;
  logic [        BEAT_WIDTH-1:0]                        snoop_resp_data;
  logic                                                 snoop_touch_valid;
  logic [   LINE_ADDR_WIDTH-1:0]                        snoop_touch_line;
  logic                                                 snoop_lost_valid;
  logic                                                 snoop_hold;

  // Lines lost, for the load queue
  logic                                                 load_lost_valid;
  logic                                                 load_lost_snoop;
  logic [   LINE_ADDR_WIDTH-1:0]                        load_lost_line;

  // Allocation and fill plumbing
  logic                                                 getm_ready;
  logic [      EntryIdWidth-1:0]                        fill_pick;
  logic                                                 fill_pick_beat;
  logic                                                 fill_release;
  logic [        BEAT_WIDTH-1:0]                        fill_data;
  logic [         WbIdWidth-1:0]                        writeback_resp_id;

  // Shared touch of a line whose state changed
  logic                                                 touch_valid;
  logic [   LINE_ADDR_WIDTH-1:0]                        touch_line;

  // Build the entries

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_entry
    flg_mshr_entry u_entry (
        .clk                (clk),
        .rst                (rst),
        .alloc_valid        (alloc_valid[m]),
        .alloc_line         (alloc_line[m]),
        .alloc_set          (alloc_set[m]),
        .alloc_va_hash      (alloc_va_hash[m]),
        .alloc_store        (alloc_store[m]),
        .alloc_oldest       (alloc_oldest),
        .alloc_handover     (alloc_handover[m]),
        .busy               (entry_busy[m]),
        .line               (entry_line[m]),
        .target_set         (entry_target_set[m]),
        .target_way         (entry_target_way[m]),
        .va_hash            (entry_va_hash[m]),
        .woken              (entry_woken[m]),
        .store              (entry_store[m]),
        .touch_valid        (touch_valid),
        .touch_line         (touch_line),
        .probe_request      (probe_request[m]),
        .probe_grant        (probe_grant[m]),
        .probe_resp_valid   (probe_resp_mine[m]),
        .probe_resp_hit     (dc.probe_resp_hit),
        .probe_resp_set     (dc.probe_resp_set),
        .probe_resp_way     (dc.probe_resp_way),
        .probe_resp_state   (dc.probe_resp_state),
        .victim_request     (victim_request[m]),
        .victim_choose      (victim_choose[m]),
        .victim_set         (victim_set[m]),
        .victim_taken       (victim_taken[m]),
        .victim_way         (dc.victim_way),
        .victim_dirty       (dc.victim_state == LINE_MODIFIED),
        .victim_writeback_id(writeback_free_id),
        .writeback_valid    (writeback_valid),
        .writeback_read_done(writeback_read_done),
        .writeback_line     (writeback_line),
        .state_request      (state_request[m]),
        .state_value        (state_value[m]),
        .state_write_tag    (state_write_tag[m]),
        .state_write_state  (state_write_state[m]),
        .state_lock_set     (state_lock_set[m]),
        .state_lock_clear   (state_lock_clear[m]),
        .state_grant        (state_grant[m]),
        .fill_request       (fill_request[m]),
        .fill_beat          (fill_beat[m]),
        .fill_second_ready  (fill_second_ready[m]),
        .fill_grant         (fill_grant[m]),
        .get_request        (get_request[m]),
        .get_opcode         (get_opcode[m]),
        .get_grant          (get_grant[m]),
        .resp_valid         (resp_mine[m]),
        .resp_opcode        (cresp_opcode),
        .resp_beat          (cresp_beat),
        .resp_error         (cresp_error),
        .wake_request       (wake_request[m]),
        .wake_error         (wake_error[m]),
        .wake_alias         (wake_alias[m]),
        .wake_grant         (wake_grant[m]),
        .announce_request   (announce_request[m]),
        .announce_grant     (announce_grant[m]),
        .done_request       (done_request[m]),
        .done_present       (done_present[m]),
        .done_grant         (done_grant[m]),
        .oldest_waits       (oldest_waits[m]),
        .used_valid         (sb.used_valid),
        .used_line          (sb.used_line),
        .ack_pending        (ack_pending[m]),
        .ack_request        (ack_request[m]),
        .ack_grant          (ack_grant[m]),
        .ack_sent           (ack_sent[m])
    );
  end

  // Allocate entries

  flg_mshr_alloc #(
      .MSHR_COUNT(MSHR_COUNT),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_alloc (
      .clk           (clk),
      .rst           (rst),
      .miss0         (miss0),
      .miss1         (miss1),
      .handover      (handover),
      .entry_busy    (entry_busy),
      .entry_woken   (entry_woken),
      .entry_line    (entry_line),
      .done_request  (done_request),
      .done_present  (done_present),
      .getm_valid    (sb.getm_valid),
      .getm_line     (sb.getm_line),
      .getm_set      (sb.getm_set),
      .getm_oldest   (sb.getm_oldest),
      .getm_ready    (getm_ready),
      .alloc_valid   (alloc_valid),
      .alloc_line    (alloc_line),
      .alloc_set     (alloc_set),
      .alloc_va_hash (alloc_va_hash),
      .alloc_handover(alloc_handover),
      .alloc_store   (alloc_store),
      .alloc_oldest  (alloc_oldest),
      .done_grant    (done_grant),
      .oldest_waits  (oldest_waits)
  );

  assign sb.getm_ready = getm_ready;

  // Share the L1 array ports

  flg_mshr_dc_arb #(
      .MSHR_COUNT(MSHR_COUNT)
  ) u_dc_arb (
      .clk                   (clk),
      .rst                   (rst),
      .dc                    (dc),
      .entry_line            (entry_line),
      .entry_target_set      (entry_target_set),
      .entry_target_way      (entry_target_way),
      .entry_va_hash         (entry_va_hash),
      .probe_request         (probe_request),
      .probe_grant           (probe_grant),
      .probe_resp_mine       (probe_resp_mine),
      .victim_request        (victim_request),
      .victim_choose         (victim_choose),
      .victim_set            (victim_set),
      .victim_taken          (victim_taken),
      .state_request         (state_request),
      .state_value           (state_value),
      .state_write_tag       (state_write_tag),
      .state_write_state     (state_write_state),
      .state_lock_set        (state_lock_set),
      .state_lock_clear      (state_lock_clear),
      .state_grant           (state_grant),
      .fill_request          (fill_request),
      .fill_beat             (fill_beat),
      .fill_second_ready     (fill_second_ready),
      .fill_grant            (fill_grant),
      .fill_pick             (fill_pick),
      .fill_pick_beat        (fill_pick_beat),
      .fill_release          (fill_release),
      .fill_data             (fill_data),
      .snoop_probe_request   (snoop_probe_request),
      .snoop_probe_set       (snoop_probe_set),
      .snoop_probe_ptag      (snoop_probe_ptag),
      .snoop_probe_grant     (snoop_probe_grant),
      .snoop_probe_resp      (snoop_probe_resp),
      .snoop_state_request   (snoop_state_request),
      .snoop_state_set       (snoop_state_set),
      .snoop_state_way       (snoop_state_way),
      .snoop_state_value     (snoop_state_value),
      .snoop_state_grant     (snoop_state_grant),
      .snoop_read_request    (snoop_read_request),
      .snoop_read_set        (snoop_read_set),
      .snoop_read_way        (snoop_read_way),
      .snoop_read_beat       (snoop_read_beat),
      .snoop_read_grant      (snoop_read_grant),
      .snoop_read_resp       (snoop_read_resp),
      .snoop_hold            (snoop_hold),
      .writeback_free_any    (writeback_free_any),
      .writeback_alloc       (writeback_alloc),
      .writeback_read_request(writeback_read_request),
      .writeback_read_set    (writeback_read_set),
      .writeback_read_way    (writeback_read_way),
      .writeback_read_beat   (writeback_read_beat),
      .writeback_read_id     (writeback_read_id),
      .writeback_read_grant  (writeback_read_grant),
      .writeback_resp_valid  (writeback_resp_valid),
      .writeback_resp_id     (writeback_resp_id),
      .snoop_touch_valid     (snoop_touch_valid),
      .snoop_touch_line      (snoop_touch_line),
      .snoop_lost_valid      (snoop_lost_valid),
      .touch_valid           (touch_valid),
      .touch_line            (touch_line),
      .lost_valid            (sb.lost_valid),
      .lost_snoop            (sb.lost_snoop),
      .lost_line             (sb.lost_line),
      .load_lost_valid       (load_lost_valid),
      .load_lost_snoop       (load_lost_snoop),
      .load_lost_line        (load_lost_line)
  );

  // Buffer fill beats

  flg_fill_buffer u_fill_buffer (
      .clk          (clk),
      .rst          (rst),
      .resp_valid   (cresp_valid),
      .resp_ready   (cresp_ready),
      .resp_opcode  (cresp_opcode),
      .resp_id      (cresp_id[MSHR_ID_WIDTH-1:0]),
      .resp_beat    (cresp_beat),
      .resp_data    (cresp_data),
      .resp_error   (cresp_error),
      .read_id      (MSHR_ID_WIDTH'(fill_pick)),
      .read_beat    (fill_pick_beat),
      .read_data    (fill_data),
      .release_valid(fill_release),
      .release_id   (MSHR_ID_WIDTH'(fill_pick))
  );

  // Hold dirty victims

  flg_writeback u_writeback (
      .clk            (clk),
      .rst            (rst),
      .free_any       (writeback_free_any),
      .free_id        (writeback_free_id),
      .alloc_valid    (writeback_alloc),
      .alloc_line     ({dc.victim_ptag, dc.victim_set[SET_WIDTH-2:0]}),
      .alloc_set      (dc.victim_set),
      .alloc_way      (dc.victim_way),
      .read_request   (writeback_read_request),
      .read_set       (writeback_read_set),
      .read_way       (writeback_read_way),
      .read_beat      (writeback_read_beat),
      .read_id        (writeback_read_id),
      .read_grant     (writeback_read_grant),
      .read_resp_valid(writeback_resp_valid),
      .read_resp_id   (writeback_resp_id),
      .read_resp_beat (dc.read_resp_beat),
      .read_resp_data (dc.read_resp_data),
      .put_valid      (put_valid),
      .put_ready      (put_ready),
      .put_id         (put_id),
      .put_addr       (put_addr),
      .put_beat       (put_beat),
      .put_data       (put_data),
      .ack_valid      (put_ack_valid),
      .ack_id         (cresp_id[WbIdWidth-1:0]),
      .entry_valid    (writeback_valid),
      .entry_read_done(writeback_read_done),
      .entry_line     (writeback_line),
      .snoop_id       (snoop_writeback_id),
      .snoop_data     (snoop_writeback_data)
  );

  // Process snoops

  flg_snoop u_snoop (
      .clk                (clk),
      .rst                (rst),
      .snp_valid          (snp_valid),
      .snp_ready          (snp_ready),
      .snp_opcode         (snp_opcode),
      .snp_line           (snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]),
      .accepted           (snoop_accepted),
      .probe_request      (snoop_probe_request),
      .probe_set          (snoop_probe_set),
      .probe_ptag         (snoop_probe_ptag),
      .probe_grant        (snoop_probe_grant),
      .probe_resp_valid   (snoop_probe_resp),
      .probe_resp_hit     (dc.probe_resp_hit),
      .probe_resp_set     (dc.probe_resp_set),
      .probe_resp_way     (dc.probe_resp_way),
      .probe_resp_state   (dc.probe_resp_state),
      .probe_resp_locked  (dc.probe_resp_locked),
      .state_request      (snoop_state_request),
      .state_set          (snoop_state_set),
      .state_way          (snoop_state_way),
      .state_value        (snoop_state_value),
      .state_grant        (snoop_state_grant),
      .read_request       (snoop_read_request),
      .read_set           (snoop_read_set),
      .read_way           (snoop_read_way),
      .read_beat          (snoop_read_beat),
      .read_grant         (snoop_read_grant),
      .read_resp_valid    (snoop_read_resp),
      .read_resp_beat     (dc.read_resp_beat),
      .read_resp_data     (dc.read_resp_data),
      .writeback_valid    (writeback_valid),
      .writeback_read_done(writeback_read_done),
      .writeback_line     (writeback_line),
      .writeback_id       (snoop_writeback_id),
      .writeback_data     (snoop_writeback_data),
      .resp_valid         (snoop_resp_valid),
      .resp_ready         (snoop_resp_ready),
      .resp_opcode        (snoop_resp_opcode),
      .resp_addr          (snoop_resp_addr),
      .resp_beat          (snoop_resp_beat),
      .resp_data          (snoop_resp_data),
      .touch_valid        (snoop_touch_valid),
      .touch_line         (snoop_touch_line),
      .lost_valid         (snoop_lost_valid),
      .hold               (snoop_hold),
      .waiting            (sb.snoop_waiting),
      .waiting_line       (sb.snoop_line)
  );

  // Send wakeups, store-buffer grants and events

  flg_mshr_notify #(
      .MSHR_COUNT(MSHR_COUNT)
  ) u_notify (
      .clk              (clk),
      .rst              (rst),
      .entry_busy       (entry_busy),
      .entry_store      (entry_store),
      .entry_line       (entry_line),
      .entry_target_set (entry_target_set),
      .entry_target_way (entry_target_way),
      .wake_request     (wake_request),
      .wake_error       (wake_error),
      .wake_alias       (wake_alias),
      .wake_grant       (wake_grant),
      .announce_request (announce_request),
      .announce_grant   (announce_grant),
      .load_lost_valid  (load_lost_valid),
      .load_lost_snoop  (load_lost_snoop),
      .load_lost_line   (load_lost_line),
      .wake             (wake),
      .store_grant_valid(sb.grant_valid),
      .store_grant_line (sb.grant_line),
      .store_grant_set  (sb.grant_set),
      .store_grant_way  (sb.grant_way),
      .store_grant_error(sb.grant_error),
      .snoop_accepted   (snoop_accepted),
      .evt_mshr_busy    (evt_mshr_busy),
      .evt_snoop        (evt_snoop)
  );

  // Send Gets and grant acknowledgements, and route responses

  flg_mshr_coh_port #(
      .MSHR_COUNT(MSHR_COUNT)
  ) u_coh_port (
      .clk              (clk),
      .rst              (rst),
      .entry_line       (entry_line),
      .get_request      (get_request),
      .get_opcode       (get_opcode),
      .get_grant        (get_grant),
      .ack_request      (ack_request),
      .ack_grant        (ack_grant),
      .ack_sent         (ack_sent),
      .resp_mine        (resp_mine),
      .put_ack_valid    (put_ack_valid),
      .put_error        (sb.put_error),
      .put_valid        (put_valid),
      .put_ready        (put_ready),
      .put_id           (put_id),
      .put_addr         (put_addr),
      .put_beat         (put_beat),
      .put_data         (put_data),
      .uncached         (uncached),
      .snoop_resp_valid (snoop_resp_valid),
      .snoop_resp_ready (snoop_resp_ready),
      .snoop_resp_opcode(snoop_resp_opcode),
      .snoop_resp_addr  (snoop_resp_addr),
      .snoop_resp_beat  (snoop_resp_beat),
      .snoop_resp_data  (snoop_resp_data),
      .creq_valid       (creq_valid),
      .creq_ready       (creq_ready),
      .creq_opcode      (creq_opcode),
      .creq_id          (creq_id),
      .creq_addr        (creq_addr),
      .creq_beat        (creq_beat),
      .creq_data        (creq_data),
      .creq_mask        (creq_mask),
      .cresp_valid      (cresp_valid),
      .cresp_ready      (cresp_ready),
      .cresp_opcode     (cresp_opcode),
      .cresp_id         (cresp_id),
      .cresp_error      (cresp_error),
      .srsp_valid       (srsp_valid),
      .srsp_ready       (srsp_ready),
      .srsp_opcode      (srsp_opcode),
      .srsp_id          (srsp_id),
      .srsp_addr        (srsp_addr),
      .srsp_beat        (srsp_beat),
      .srsp_data        (srsp_data)
  );

endmodule

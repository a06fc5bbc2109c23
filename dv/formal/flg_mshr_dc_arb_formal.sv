// MSHR L1 port arbiter wait bound proof

module flg_mshr_dc_arb_formal
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT   = 2,
    parameter  int LINE_BITS    = 4,
    parameter  int PORT_WAIT    = 2,
    parameter  int FILL_WAIT    = 13,
    parameter  int URGENT_LOSSES = 4,
    parameter  int PROBE_BOUND  = 4,
    parameter  int ANSWER_BOUND = 2,
    parameter  int VICTIM_BOUND = 7,
    parameter  int STATE_BOUND  = 5,
    parameter  int FILL_BOUND   = 15,
    localparam int EntryIdWidth = $clog2(MSHR_COUNT),
    localparam int WbIdWidth    = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic [       MSHR_COUNT-1:0]                        alloc_valid,
    input logic [       MSHR_COUNT-1:0][        LINE_BITS-1:0] alloc_line,
    input logic [       MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] alloc_va_hash,
    input logic [       MSHR_COUNT-1:0]                        alloc_store,
    input logic [       MSHR_COUNT-1:0]                        alloc_oldest,
    input logic [       MSHR_COUNT-1:0]                        get_grant,
    input logic [       MSHR_COUNT-1:0]                        resp_valid,
    input logic [RESP_OPCODE_WIDTH-1:0]                        resp_opcode,
    input logic                                                resp_beat,
    input logic                                                resp_error,
    input logic [       MSHR_COUNT-1:0]                        wake_grant,
    input logic [       MSHR_COUNT-1:0]                        announce_grant,
    input logic [       MSHR_COUNT-1:0]                        oldest_waits,
    input logic                                                used_valid,
    input logic [        LINE_BITS-1:0]                        used_line,
    input logic [       MSHR_COUNT-1:0]                        ack_grant,
    input logic [       MSHR_COUNT-1:0]                        ack_sent,

    input logic                  writeback_read_request,
    input logic [ SET_WIDTH-1:0] writeback_read_set,
    input logic [ WAY_WIDTH-1:0] writeback_read_way,
    input logic                  writeback_read_beat,
    input logic [ WbIdWidth-1:0] writeback_read_id,
    input logic [BEAT_WIDTH-1:0] fill_data,

    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [           1:0] probe_resp_way_low,
    input logic                  probe_resp_alias,
    input logic [           2:0] probe_resp_state,
    input logic                  probe_resp_locked,
    input logic                  victim_ready,
    input logic [ WAY_WIDTH-1:0] victim_way,
    input logic [           2:0] victim_state,
    input logic [ LINE_BITS-1:0] victim_line,
    input logic                  state_ready,
    input logic                  fill_ready,
    input logic                  read_ready,
    input logic [BEAT_WIDTH-1:0] read_resp_data
);

  // Build two entries on a small line space
  logic [MSHR_COUNT-1:0][  LINE_ADDR_WIDTH-1:0] entry_line;
  logic [MSHR_COUNT-1:0][        SET_WIDTH-1:0] entry_target_set;
  logic [MSHR_COUNT-1:0][        WAY_WIDTH-1:0] entry_target_way;
  logic [MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] entry_va_hash;
  logic [MSHR_COUNT-1:0]                        entry_busy;
  logic [MSHR_COUNT-1:0]                        entry_woken;
  logic [MSHR_COUNT-1:0]                        entry_store;
  logic [MSHR_COUNT-1:0]                        probe_request;
  logic [MSHR_COUNT-1:0]                        victim_request;
  logic [MSHR_COUNT-1:0]                        victim_choose;
  logic [MSHR_COUNT-1:0][        SET_WIDTH-1:0] victim_set;
  logic [MSHR_COUNT-1:0]                        state_request;
  logic [MSHR_COUNT-1:0][                  2:0] state_value;
  logic [MSHR_COUNT-1:0]                        state_write_tag;
  logic [MSHR_COUNT-1:0]                        state_write_state;
  logic [MSHR_COUNT-1:0]                        state_lock_set;
  logic [MSHR_COUNT-1:0]                        state_lock_clear;
  logic [MSHR_COUNT-1:0]                        fill_request;
  logic [MSHR_COUNT-1:0]                        fill_beat;
  logic [MSHR_COUNT-1:0]                        fill_second_ready;
  logic [MSHR_COUNT-1:0]                        get_request;
  logic [MSHR_COUNT-1:0][ REQ_OPCODE_WIDTH-1:0] get_opcode;
  logic [MSHR_COUNT-1:0]                        wake_request;
  logic [MSHR_COUNT-1:0]                        wake_error;
  logic [MSHR_COUNT-1:0]                        wake_alias;
  logic [MSHR_COUNT-1:0]                        announce_request;
  logic [MSHR_COUNT-1:0]                        done_request;
  logic [MSHR_COUNT-1:0]                        done_present;
  logic [MSHR_COUNT-1:0]                        ack_pending;
  logic [MSHR_COUNT-1:0]                        ack_request;

  flg_dc_fill_if dc ();

  logic [     MSHR_COUNT-1:0] probe_grant;
  logic [     MSHR_COUNT-1:0] probe_resp_mine;
  logic [     MSHR_COUNT-1:0] victim_taken;
  logic [     MSHR_COUNT-1:0] state_grant;
  logic [     MSHR_COUNT-1:0] fill_grant;
  logic [   EntryIdWidth-1:0] fill_pick;
  logic                       fill_pick_beat;
  logic                       fill_release;
  logic                       snoop_probe_grant;
  logic                       snoop_probe_resp;
  logic                       snoop_state_grant;
  logic                       snoop_read_grant;
  logic                       snoop_read_resp;
  logic                       writeback_alloc;
  logic                       writeback_read_grant;
  logic                       writeback_resp_valid;
  logic [      WbIdWidth-1:0] writeback_resp_id;
  logic                       touch_valid;
  logic [LINE_ADDR_WIDTH-1:0] touch_line;
  logic                       lost_valid;
  logic                       lost_snoop;
  logic [LINE_ADDR_WIDTH-1:0] lost_line;
  logic                       load_lost_valid;
  logic                       load_lost_snoop;
  logic [LINE_ADDR_WIDTH-1:0] load_lost_line;

  logic                       probe_taken_q;
  logic [      SET_WIDTH-1:0] probe_set_q;
  logic                       read_taken_q;
  logic                       read_beat_q;

  assign dc.probe_ready       = probe_ready;
  assign dc.probe_resp_valid  = probe_taken_q;
  assign dc.probe_resp_hit    = probe_resp_hit;
  assign dc.probe_resp_set    = {probe_resp_alias, probe_set_q[SET_WIDTH-2:0]};
  assign dc.probe_resp_way    = WAY_WIDTH'(probe_resp_way_low);
  assign dc.probe_resp_state  = probe_resp_state;
  assign dc.probe_resp_locked = probe_resp_locked;
  assign dc.victim_ready      = victim_ready;
  assign dc.victim_way        = WAY_WIDTH'(victim_way[1:0]);
  assign dc.victim_state      = victim_state;
  assign dc.victim_ptag       = TAG_WIDTH'(victim_line >> (SET_WIDTH - 1));
  assign dc.state_ready       = state_ready;
  assign dc.fill_ready        = fill_ready;
  assign dc.read_ready        = read_ready;
  assign dc.read_resp_valid   = read_taken_q;
  assign dc.read_resp_beat    = read_beat_q;
  assign dc.read_resp_data    = read_resp_data;

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_mshr
    flg_mshr_entry u_entry (
        .clk                (clk),
        .rst                (rst),
        .alloc_valid        (alloc_valid[m]),
        .alloc_line         (LINE_ADDR_WIDTH'(alloc_line[m])),
        .alloc_set          (SET_WIDTH'(alloc_line[m])),
        .alloc_va_hash      (alloc_va_hash[m]),
        .alloc_store        (alloc_store[m]),
        .alloc_oldest       (alloc_oldest[m]),
        .alloc_handover     (1'b0),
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
        .victim_writeback_id('0),
        .writeback_valid    ('0),
        .writeback_read_done('0),
        .writeback_line     ('0),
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
        .resp_valid         (resp_valid[m]),
        .resp_opcode        (resp_opcode),
        .resp_beat          (resp_beat),
        .resp_error         (resp_error),
        .wake_request       (wake_request[m]),
        .wake_error         (wake_error[m]),
        .wake_alias         (wake_alias[m]),
        .wake_grant         (wake_grant[m]),
        .announce_request   (announce_request[m]),
        .announce_grant     (announce_grant[m]),
        .done_request       (done_request[m]),
        .done_present       (done_present[m]),
        .done_grant         (1'b0),
        .oldest_waits       (oldest_waits[m]),
        .used_valid         (used_valid),
        .used_line          (LINE_ADDR_WIDTH'(used_line)),
        .ack_pending        (ack_pending[m]),
        .ack_request        (ack_request[m]),
        .ack_grant          (ack_grant[m]),
        .ack_sent           (ack_sent[m])
    );
  end

  // Snoops are left out, as at the formal size of the MSHR proofs, and a free writeback entry
  // is always found, because the wait for one is a term of the MSHR bound of its own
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
      .snoop_probe_request   (1'b0),
      .snoop_probe_set       ('0),
      .snoop_probe_ptag      ('0),
      .snoop_probe_grant     (snoop_probe_grant),
      .snoop_probe_resp      (snoop_probe_resp),
      .snoop_state_request   (1'b0),
      .snoop_state_set       ('0),
      .snoop_state_way       ('0),
      .snoop_state_value     ('0),
      .snoop_state_grant     (snoop_state_grant),
      .snoop_read_request    (1'b0),
      .snoop_read_set        ('0),
      .snoop_read_way        ('0),
      .snoop_read_beat       (1'b0),
      .snoop_read_grant      (snoop_read_grant),
      .snoop_read_resp       (snoop_read_resp),
      .snoop_hold            (1'b0),
      .writeback_free_any    (1'b1),
      .writeback_alloc       (writeback_alloc),
      .writeback_read_request(writeback_read_request),
      .writeback_read_set    (writeback_read_set),
      .writeback_read_way    (writeback_read_way),
      .writeback_read_beat   (writeback_read_beat),
      .writeback_read_id     (writeback_read_id),
      .writeback_read_grant  (writeback_read_grant),
      .writeback_resp_valid  (writeback_resp_valid),
      .writeback_resp_id     (writeback_resp_id),
      .snoop_touch_valid     (1'b0),
      .snoop_touch_line      ('0),
      .snoop_lost_valid      (1'b0),
      .touch_valid           (touch_valid),
      .touch_line            (touch_line),
      .lost_valid            (lost_valid),
      .lost_snoop            (lost_snoop),
      .lost_line             (lost_line),
      .load_lost_valid       (load_lost_valid),
      .load_lost_snoop       (load_lost_snoop),
      .load_lost_line        (load_lost_line)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Take each L1 port request within PORT_WAIT cycles, a fill beat within FILL_WAIT with at most
  // URGENT_LOSSES lost cycles while the fill port is urgent, and answer a tag probe and a line
  // read in the cycle after the L1 takes it
  localparam int Ports = 5;
  logic [Ports-1:0]      port_valid;
  logic [Ports-1:0]      port_ready;
  logic [Ports-1:0][4:0] port_wait;
  logic [      4:0]      urgent_lost;

  assign port_valid = {
    dc.probe_valid, dc.victim_valid, dc.state_valid, dc.fill_valid, dc.read_valid
  };
  assign port_ready = {probe_ready, victim_ready, state_ready, fill_ready, read_ready};

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (rst || !port_valid[port] || port_ready[port]) port_wait[port] <= '0;
      else if (port_wait[port] != 5'h1f) port_wait[port] <= port_wait[port] + 1'b1;
    end
    if (rst || !dc.fill_valid) urgent_lost <= '0;
    else if (dc.fill_urgent && !fill_ready && urgent_lost != 5'h1f)
      urgent_lost <= urgent_lost + 1'b1;
    if (rst) begin
      probe_taken_q <= 1'b0;
      read_taken_q  <= 1'b0;
    end else begin
      probe_taken_q <= dc.probe_valid && probe_ready;
      read_taken_q  <= dc.read_valid && read_ready;
    end
    if (dc.read_valid && read_ready) read_beat_q <= dc.read_beat;
    probe_set_q <= dc.probe_set;
  end

  always_comb begin
    if (!rst) begin
      for (int port = 0; port < Ports; port++)
      assume (port_wait[port] < 5'(port == 1 ? FILL_WAIT : PORT_WAIT));
      assume (urgent_lost <= 5'(URGENT_LOSSES));
    end
  end

  // Allocate only an idle entry, grant the entries' other requests only when asked, and let
  // the L2 answer a granted Get with two data beats or one upgrade grant
  logic [MSHR_COUNT-1:0] probe_open;
  logic [MSHR_COUNT-1:0] l2_busy;
  logic [MSHR_COUNT-1:0] l2_second;
  logic [MSHR_COUNT-1:0] ack_out;
  logic                  l2_data;

  assign l2_data = resp_opcode == RESP_DATA_S || resp_opcode == RESP_DATA_E ||
      resp_opcode == RESP_DATA_M;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || probe_resp_mine[m]) probe_open[m] <= 1'b0;
      else if (probe_grant[m]) probe_open[m] <= 1'b1;
      if (rst) begin
        l2_busy[m]   <= 1'b0;
        l2_second[m] <= 1'b0;
      end else if (get_request[m] && get_grant[m]) begin
        l2_busy[m]   <= 1'b1;
        l2_second[m] <= 1'b0;
      end else if (resp_valid[m]) begin
        l2_busy[m]   <= l2_data && !resp_beat;
        l2_second[m] <= 1'b1;
      end
      if (rst || ack_sent[m]) ack_out[m] <= 1'b0;
      else if (ack_grant[m]) ack_out[m] <= 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assume ($countones(resp_valid) <= 1);
      assume ((SET_WIDTH - 1)'(victim_line) == dc.victim_set[SET_WIDTH-2:0]);
      for (int m = 0; m < MSHR_COUNT; m++) begin
        assume (!alloc_valid[m] || !entry_busy[m]);
        assume (!get_grant[m] || get_request[m]);
        assume (!wake_grant[m] || wake_request[m]);
        assume (!announce_grant[m] || announce_request[m]);
        assume (!ack_grant[m] || ack_request[m]);
        assume (!ack_sent[m] || ack_out[m]);
        assume (!resp_valid[m] || l2_busy[m]);
        if (resp_valid[m] && !l2_second[m])
          assume (!resp_beat && (l2_data || resp_opcode == RESP_UPGRADE));
        if (resp_valid[m] && l2_second[m]) assume (resp_beat && l2_data);
      end
    end
  end

  // Count each entry's waits for a grant, and for a probe answer after its grant
  logic [MSHR_COUNT-1:0][5:0] probe_wait;
  logic [MSHR_COUNT-1:0][5:0] answer_wait;
  logic [MSHR_COUNT-1:0][5:0] victim_wait;
  logic [MSHR_COUNT-1:0][5:0] state_wait;
  logic [MSHR_COUNT-1:0][5:0] fill_wait;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || !probe_request[m] || probe_grant[m]) probe_wait[m] <= '0;
      else if (probe_wait[m] != 6'h3f) probe_wait[m] <= probe_wait[m] + 1'b1;
      if (rst || !probe_open[m] || probe_resp_mine[m]) answer_wait[m] <= '0;
      else if (answer_wait[m] != 6'h3f) answer_wait[m] <= answer_wait[m] + 1'b1;
      if (rst || !victim_choose[m] || victim_taken[m]) victim_wait[m] <= '0;
      else if (victim_wait[m] != 6'h3f) victim_wait[m] <= victim_wait[m] + 1'b1;
      if (rst || !state_request[m] || state_grant[m]) state_wait[m] <= '0;
      else if (state_wait[m] != 6'h3f) state_wait[m] <= state_wait[m] + 1'b1;
      if (rst || !fill_request[m] || fill_grant[m]) fill_wait[m] <= '0;
      else if (fill_wait[m] != 6'h3f) fill_wait[m] <= fill_wait[m] + 1'b1;
    end
  end

  // Grant a writeback read within PORT_WAIT cycles and route its answer to the reader
  logic [          3:0] read_wait;
  logic                 read_granted_q;
  logic [WbIdWidth-1:0] read_id_q;

  always_ff @(posedge clk) begin
    if (rst || !writeback_read_request || writeback_read_grant) read_wait <= '0;
    else if (read_wait != 4'hf) read_wait <= read_wait + 1'b1;
    if (rst) read_granted_q <= 1'b0;
    else read_granted_q <= writeback_read_grant;
    read_id_q <= writeback_read_id;
  end

  always_comb begin
    if (!rst) begin
      a_read_wait : assert (read_wait < 4'(PORT_WAIT));
      a_read_answer : assert (writeback_resp_valid == read_granted_q);
      if (writeback_resp_valid) a_read_answer_id : assert (writeback_resp_id == read_id_q);
    end
  end

  // Grant every request within its bound, answer every probe to its own entry in the cycle
  // after the L1 takes it and within its bound, and grant only requests
  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_entry
    always_comb begin
      if (!rst) begin
        a_probe_wait : assert (probe_wait[m] < 6'(PROBE_BOUND));
        a_victim_wait : assert (victim_wait[m] < 6'(VICTIM_BOUND));
        a_state_wait : assert (state_wait[m] < 6'(STATE_BOUND));
        a_fill_wait : assert (fill_wait[m] < 6'(FILL_BOUND));
        a_probe_answer : assert (probe_resp_mine[m] == (probe_open[m] && probe_taken_q));
        a_answer_wait : assert (answer_wait[m] < 6'(ANSWER_BOUND));
        a_probe_grant_request : assert (!probe_grant[m] || probe_request[m]);
        a_victim_take_request : assert (!victim_taken[m] || victim_choose[m]);
        a_state_grant_request : assert (!state_grant[m] || state_request[m]);
        a_fill_grant_request : assert (!fill_grant[m] || fill_request[m]);
      end
    end
  end

endmodule

// MSHR completion proof at two entries

module flg_mshr_formal
  import flg_pkg::*;
#(
    parameter  int                         MSHR_COUNT    = 2,
    parameter  int                         LQ_ENTRIES    = 4,
    parameter  int                         PORT_WAIT     = 2,
    parameter  int                         L2_WAIT       = 4,
    parameter  int                         ACK_WAIT      = 2,
    parameter  int                         GRANT_BOUND   = 16,
    parameter  int                         ANSWER_BOUND  = 24,
    parameter  logic [LINE_ADDR_WIDTH-1:0] LINE_MASK     = '1,
    parameter  int                         BUSY_BOUND    = 667,
    localparam int                         LqIndexWidth  = $clog2(LQ_ENTRIES),
    localparam int                         WbIdWidth     = $clog2(WRITEBACK_ENTRIES),
    localparam int                         EntryIdWidth  = $clog2(MSHR_COUNT),
    localparam int                         MshrCountBits = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst,

    // Load pipe lookups
    input logic [LOAD_PIPES-1:0]                        lookup_valid,
    input logic [LOAD_PIPES-1:0]                        lookup_miss,
    input logic [LOAD_PIPES-1:0][  LINE_ADDR_WIDTH-1:0] lookup_line,
    input logic [LOAD_PIPES-1:0][        SET_WIDTH-1:0] lookup_set,
    input logic [LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0] lookup_va_hash,

    // Load queue hand-over
    input logic                         handover_valid,
    input logic [     LqIndexWidth-1:0] handover_lq_index,
    input logic [  LINE_ADDR_WIDTH-1:0] handover_line,
    input logic [        SET_WIDTH-1:0] handover_set,
    input logic [PARTIAL_TAG_WIDTH-1:0] handover_va_hash,
    input logic                         oldest_valid,
    input logic [    MSHR_ID_WIDTH-1:0] oldest_mshr_id,

    // L1 answers
    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  probe_resp_locked,
    input logic                  victim_ready,
    input logic [ WAY_WIDTH-1:0] victim_way,
    input logic [           2:0] victim_state,
    input logic [ TAG_WIDTH-1:0] victim_ptag,
    input logic                  state_ready,
    input logic                  fill_ready,
    input logic                  read_ready,
    input logic [BEAT_WIDTH-1:0] read_resp_data,

    // Store buffer
    input logic                       getm_valid,
    input logic [LINE_ADDR_WIDTH-1:0] getm_line,
    input logic [      SET_WIDTH-1:0] getm_set,
    input logic                       getm_oldest,
    input logic                       used_valid,
    input logic [LINE_ADDR_WIDTH-1:0] used_line,
    input logic                       sb_empty,

    // L2 answers
    input logic                         creq_ready,
    input logic                         cresp_valid,
    input logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input logic [     COH_ID_WIDTH-1:0] cresp_id,
    input logic                         cresp_beat,
    input logic [       BEAT_WIDTH-1:0] cresp_data,
    input logic                         cresp_error,
    input logic                         srsp_ready
);

  flg_miss_if miss0 ();
  flg_miss_if miss1 ();
  flg_lq_wake_if wake ();
  flg_handover_if #(.LQ_ENTRIES(LQ_ENTRIES)) handover ();
  flg_dc_fill_if dc ();
  flg_sb_coh_if sb ();
  flg_uncached_req_if uncached ();

  logic                          creq_valid;
  logic [  REQ_OPCODE_WIDTH-1:0] creq_opcode;
  logic [      COH_ID_WIDTH-1:0] creq_id;
  logic [          PA_WIDTH-1:0] creq_addr;
  logic                          creq_beat;
  logic [        BEAT_WIDTH-1:0] creq_data;
  logic [        BEAT_BYTES-1:0] creq_mask;
  logic                          cresp_ready;
  logic                          snp_ready;
  logic                          srsp_valid;
  logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode;
  logic [      COH_ID_WIDTH-1:0] srsp_id;
  logic [          PA_WIDTH-1:0] srsp_addr;
  logic                          srsp_beat;
  logic [        BEAT_WIDTH-1:0] srsp_data;
  logic [     MshrCountBits-1:0] evt_mshr_busy;
  logic                          evt_snoop;

  // Clear the bits outside LINE_MASK in every line the environment names
  function automatic logic [LINE_ADDR_WIDTH-1:0] narrow(input logic [LINE_ADDR_WIDTH-1:0] value);
    return value & LINE_MASK;
  endfunction

  // Take the set's low bits from the line, as the L1 index does
  localparam int SetLowWidth = SET_WIDTH - 1;

  function automatic logic [SET_WIDTH-1:0] line_set(input logic [LINE_ADDR_WIDTH-1:0] value,
                                                    input logic [SET_WIDTH-1:0] set);
    return {set[SET_WIDTH-1], value[SetLowWidth-1:0]};
  endfunction

  // Drive the environment side of each interface
  assign miss0.lookup_valid      = lookup_valid[0];
  assign miss0.lookup_miss       = lookup_miss[0];
  assign miss0.lookup_line       = narrow(lookup_line[0]);
  assign miss0.lookup_set        = line_set(miss0.lookup_line, lookup_set[0]);
  assign miss0.lookup_va_hash    = lookup_va_hash[0];
  assign miss1.lookup_valid      = lookup_valid[1];
  assign miss1.lookup_miss       = lookup_miss[1];
  assign miss1.lookup_line       = narrow(lookup_line[1]);
  assign miss1.lookup_set        = line_set(miss1.lookup_line, lookup_set[1]);
  assign miss1.lookup_va_hash    = lookup_va_hash[1];

  assign handover.valid          = handover_valid;
  assign handover.lq_index       = handover_lq_index;
  assign handover.line           = narrow(handover_line);
  assign handover.set            = line_set(handover.line, handover_set);
  assign handover.va_hash        = handover_va_hash;
  assign handover.oldest_valid   = oldest_valid;
  assign handover.oldest_mshr_id = oldest_mshr_id;

  assign dc.probe_ready          = probe_ready;
  assign dc.probe_resp_hit       = probe_resp_hit;
  assign dc.probe_resp_set       = probe_resp_set;
  assign dc.probe_resp_way       = probe_resp_way;
  assign dc.probe_resp_state     = probe_resp_state;
  assign dc.probe_resp_locked    = probe_resp_locked;
  assign dc.victim_ready         = victim_ready;
  assign dc.victim_way           = victim_way;
  assign dc.victim_state         = victim_state;
  assign dc.victim_ptag          = narrow({victim_ptag, SetLowWidth'(0)}) >> SetLowWidth;
  assign dc.state_ready          = state_ready;
  assign dc.fill_ready           = fill_ready;
  assign dc.read_ready           = read_ready;
  assign dc.read_resp_data       = read_resp_data;

  assign sb.getm_valid           = getm_valid;
  assign sb.getm_line            = narrow(getm_line);
  assign sb.getm_set             = line_set(sb.getm_line, getm_set);
  assign sb.getm_oldest          = getm_oldest;
  assign sb.used_valid           = used_valid;
  assign sb.used_line            = narrow(used_line);
  assign sb.sb_empty             = sb_empty;

  // Uncached accesses and snoops are left to simulation
  assign uncached.valid          = 1'b0;
  assign uncached.write          = 1'b0;
  assign uncached.addr           = '0;
  assign uncached.data           = '0;
  assign uncached.mask           = '0;

  flg_mshr #(
      .MSHR_COUNT(MSHR_COUNT),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_mshr (
      .clk          (clk),
      .rst          (rst),
      .miss0        (miss0),
      .miss1        (miss1),
      .wake         (wake),
      .handover     (handover),
      .dc           (dc),
      .sb           (sb),
      .uncached     (uncached),
      .creq_valid   (creq_valid),
      .creq_ready   (creq_ready),
      .creq_opcode  (creq_opcode),
      .creq_id      (creq_id),
      .creq_addr    (creq_addr),
      .creq_beat    (creq_beat),
      .creq_data    (creq_data),
      .creq_mask    (creq_mask),
      .cresp_valid  (cresp_valid),
      .cresp_ready  (cresp_ready),
      .cresp_opcode (cresp_opcode),
      .cresp_id     (cresp_id),
      .cresp_beat   (cresp_beat),
      .cresp_data   (cresp_data),
      .cresp_error  (cresp_error),
      .snp_valid    (1'b0),
      .snp_ready    (snp_ready),
      .snp_opcode   (SNOOP_INVALIDATE),
      .snp_addr     ('0),
      .srsp_valid   (srsp_valid),
      .srsp_ready   (srsp_ready),
      .srsp_opcode  (srsp_opcode),
      .srsp_id      (srsp_id),
      .srsp_addr    (srsp_addr),
      .srsp_beat    (srsp_beat),
      .srsp_data    (srsp_data),
      .evt_mshr_busy(evt_mshr_busy),
      .evt_snoop    (evt_snoop)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Take each L1 port request within PORT_WAIT cycles
  localparam int Ports = 5;
  logic [Ports-1:0] port_valid;
  logic [Ports-1:0] port_ready;
  logic [Ports-1:0][3:0] port_wait;

  assign port_valid = {
    dc.probe_valid, dc.victim_valid, dc.state_valid, dc.fill_valid, dc.read_valid
  };
  assign port_ready = {probe_ready, victim_ready, state_ready, fill_ready, read_ready};

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (rst || !port_valid[port] || port_ready[port]) port_wait[port] <= '0;
      else if (port_wait[port] != 4'hf) port_wait[port] <= port_wait[port] + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      for (int port = 0; port < Ports; port++) assume (port_wait[port] < 4'(PORT_WAIT));
    end
  end

  // Answer a tag probe and a line read in the cycle after the L1 takes it
  logic probe_taken_q;
  logic read_taken_q;
  logic read_beat_q;

  logic read_beat;

  assign read_beat = dc.read_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      probe_taken_q <= 1'b0;
      read_taken_q  <= 1'b0;
    end else begin
      probe_taken_q <= port_valid[4] && probe_ready;
      read_taken_q  <= port_valid[0] && read_ready;
    end
    if (port_valid[0] && read_ready) read_beat_q <= read_beat;
  end

  assign dc.probe_resp_valid = probe_taken_q;
  assign dc.read_resp_valid  = read_taken_q;
  assign dc.read_resp_beat   = read_beat_q;

  // Model the L2: it holds one request at a time and answers a Get with two data beats, or a
  // GetM with one upgrade grant, and the second beat of a PutM with its acknowledgement, each
  // answer within L2_WAIT cycles
  logic                         l2_busy;
  logic                         l2_put;
  logic                         l2_getm;
  logic                         l2_second;
  logic [     COH_ID_WIDTH-1:0] l2_id;
  logic [RESP_OPCODE_WIDTH-1:0] l2_opcode;
  logic [                  3:0] l2_wait;
  logic                         creq_fire;
  logic                         cresp_fire;
  logic                         resp_data;

  assign creq_fire = creq_valid && creq_ready;
  assign cresp_fire = cresp_valid && cresp_ready;
  assign resp_data = cresp_opcode == RESP_DATA_S || cresp_opcode == RESP_DATA_E ||
      cresp_opcode == RESP_DATA_M;

  logic [3:0] creq_wait;

  always_ff @(posedge clk) begin
    if (rst || !creq_valid || creq_ready || l2_busy) creq_wait <= '0;
    else if (creq_wait != 4'hf) creq_wait <= creq_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      l2_busy <= 1'b0;
      l2_wait <= '0;
    end else if (creq_fire && (creq_opcode != REQ_PUT_M || creq_beat)) begin
      l2_busy   <= 1'b1;
      l2_put    <= creq_opcode == REQ_PUT_M;
      l2_getm   <= creq_opcode == REQ_GET_M;
      l2_second <= 1'b0;
      l2_id     <= creq_id;
      l2_wait   <= '0;
    end else if (cresp_fire) begin
      l2_busy   <= resp_data && !cresp_beat;
      l2_second <= 1'b1;
      l2_opcode <= cresp_opcode;
      l2_wait   <= '0;
    end else if (l2_busy && l2_wait != 4'hf) begin
      l2_wait <= l2_wait + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      // An idle L2 takes a request within PORT_WAIT cycles, a busy one none
      if (l2_busy) assume (!creq_ready);
      assume (creq_wait < 4'(PORT_WAIT));
      assume (!cresp_valid || l2_busy);
      assume (!l2_busy || l2_wait < 4'(L2_WAIT));
      if (cresp_valid) assume (cresp_id == l2_id);
      if (cresp_valid && l2_put) assume (cresp_opcode == RESP_PUT_ACK && !cresp_error);
      if (cresp_valid && !l2_put && !l2_second) begin
        assume (!cresp_beat);
        if (l2_getm)
          assume (cresp_opcode == RESP_DATA_M || cresp_opcode == RESP_UPGRADE);
          else assume (cresp_opcode == RESP_DATA_S || cresp_opcode == RESP_DATA_E);
      end
      if (cresp_valid && !l2_put && l2_second)
        assume (cresp_beat && cresp_opcode == l2_opcode && cresp_error == 1'b0);
      // Send a response only when the block takes it, and check below that it always can
      assume (!cresp_valid || cresp_ready);
    end
  end

  // Take a snoop response or grant acknowledgement within ACK_WAIT cycles
  logic [3:0] srsp_wait;

  always_ff @(posedge clk) begin
    if (rst || !srsp_valid || srsp_ready) srsp_wait <= '0;
    else if (srsp_wait != 4'hf) srsp_wait <= srsp_wait + 1'b1;
  end

  always_comb begin
    if (!rst) assume (srsp_wait < 4'(ACK_WAIT));
  end

  // Count each entry's cycles since its allocation
  logic [MSHR_COUNT-1:0]      entry_busy;
  logic [MSHR_COUNT-1:0]      alloc_store;
  logic                       merge_answer;
  logic                       handover_answer;
  logic [MSHR_COUNT-1:0][9:0] busy_cycles;

  assign entry_busy = u_mshr.entry_busy;
  assign alloc_store = u_mshr.alloc_store;
  assign merge_answer = miss0.result_valid && miss0.result_merged;
  assign handover_answer = handover.done_valid && handover.done_present;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (rst || !entry_busy[m]) busy_cycles[m] <= '0;
      else if (busy_cycles[m] != '1) busy_cycles[m] <= busy_cycles[m] + 1'b1;
    end
  end

  // Give each entry what the one-entry proof assumes of its surroundings: it is allocated only
  // when idle, every shared port grants it within GRANT_BOUND cycles, a granted tag probe and a
  // granted acknowledgement complete within GRANT_BOUND cycles, the L2 answers its Get within
  // ANSWER_BOUND cycles of the grant
  localparam int EntryPorts = 9;

  logic [MSHR_COUNT-1:0][EntryPorts-1:0] entry_request;
  logic [MSHR_COUNT-1:0][EntryPorts-1:0] entry_grant;
  logic [MSHR_COUNT-1:0]                 entry_alloc;
  logic [MSHR_COUNT-1:0]                 entry_probe_grant;
  logic [MSHR_COUNT-1:0]                 entry_probe_answer;
  logic [MSHR_COUNT-1:0]                 entry_ack_grant;
  logic [MSHR_COUNT-1:0]                 entry_ack_sent;
  logic [MSHR_COUNT-1:0]                 entry_get_grant;
  logic [MSHR_COUNT-1:0]                 entry_answer;

  assign entry_alloc        = u_mshr.alloc_valid;
  assign entry_probe_grant  = u_mshr.probe_grant;
  assign entry_probe_answer = u_mshr.probe_resp_mine;
  assign entry_ack_grant    = u_mshr.ack_grant;
  assign entry_ack_sent     = u_mshr.ack_sent;
  assign entry_get_grant    = u_mshr.get_grant;
  assign entry_answer       = u_mshr.resp_mine;

  // Let the L1 name a busy entry's line as a victim at most once an allocation. A victimized
  // line stays out of the L1 until that entry installs it, and an installed line is locked
  // until the entry frees.
  logic [LINE_ADDR_WIDTH-1:0] victim_line;
  logic                       victim_drop;

  assign victim_line = {dc.victim_ptag, dc.victim_set[SET_WIDTH-2:0]};
  assign victim_drop = dc.victim_take && (victim_state == LINE_SHARED ||
      victim_state == LINE_EXCLUSIVE || victim_state == LINE_MODIFIED);

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_victim
    logic named_now;
    logic named;

    assign named_now = victim_drop && (entry_busy[m] ? victim_line == u_mshr.entry_line[m] :
        entry_alloc[m] && victim_line == u_mshr.alloc_line[m]);

    always_ff @(posedge clk) begin
      if (rst) named <= 1'b0;
      else if (entry_alloc[m] && !entry_busy[m]) named <= named_now;
      else if (named_now) named <= 1'b1;
    end

    always_comb begin
      if (!rst) assume (!(named_now && named));
    end
  end

  // Bound every entry's whole busy time
  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_busy
    always_comb begin
      if (!rst && BUSY_BOUND > 0) a_busy_bound : assert (busy_cycles[m] < 10'(BUSY_BOUND));
    end
  end

  for (genvar m = 0; m < MSHR_COUNT; m++) begin : g_surround
    logic [EntryPorts-1:0][4:0] grant_wait;
    logic                       probe_open;
    logic [           4:0]      probe_wait;
    logic                       ack_open;
    logic [           4:0]      ack_wait;
    logic                       get_open;
    logic [           4:0]      get_wait;

    assign entry_request[m] = {
      u_mshr.probe_request[m],
      u_mshr.victim_choose[m],
      u_mshr.state_request[m],
      u_mshr.fill_request[m],
      u_mshr.get_request[m],
      u_mshr.wake_request[m],
      u_mshr.announce_request[m],
      u_mshr.done_request[m],
      u_mshr.ack_request[m]
    };
    assign entry_grant[m] = {
      u_mshr.probe_grant[m],
      u_mshr.victim_taken[m],
      u_mshr.state_grant[m],
      u_mshr.fill_grant[m],
      u_mshr.get_grant[m],
      u_mshr.wake_grant[m],
      u_mshr.announce_grant[m],
      u_mshr.done_grant[m],
      u_mshr.ack_grant[m]
    };

    always_ff @(posedge clk) begin
      for (int port = 0; port < EntryPorts; port++) begin
        if (rst || !entry_request[m][port] || entry_grant[m][port]) grant_wait[port] <= '0;
        else if (grant_wait[port] != 5'h1f) grant_wait[port] <= grant_wait[port] + 1'b1;
      end
      if (rst || entry_probe_answer[m]) begin
        probe_open <= 1'b0;
        probe_wait <= '0;
      end else if (entry_probe_grant[m]) begin
        probe_open <= 1'b1;
        probe_wait <= '0;
      end else if (probe_open && probe_wait != 5'h1f) begin
        probe_wait <= probe_wait + 1'b1;
      end
      if (rst || entry_ack_sent[m]) begin
        ack_open <= 1'b0;
        ack_wait <= '0;
      end else if (entry_ack_grant[m]) begin
        ack_open <= 1'b1;
        ack_wait <= '0;
      end else if (ack_open && ack_wait != 5'h1f) begin
        ack_wait <= ack_wait + 1'b1;
      end
      if (rst || entry_answer[m]) begin
        get_open <= 1'b0;
        get_wait <= '0;
      end else if (entry_get_grant[m] && entry_request[m][4]) begin
        get_open <= 1'b1;
        get_wait <= '0;
      end else if (get_open && get_wait != 5'h1f) begin
        get_wait <= get_wait + 1'b1;
      end
    end

    always_comb begin
      if (!rst) begin
        a_alloc_idle : assert (!entry_alloc[m] || !entry_busy[m]);
        a_grant_only_request : assert ((entry_grant[m] & ~entry_request[m]) == '0);
        a_grant_bound :
        assert (grant_wait[0] < 5'(GRANT_BOUND) && grant_wait[1] < 5'(GRANT_BOUND) &&
                                grant_wait[2] < 5'(GRANT_BOUND) && grant_wait[3] < 5'(GRANT_BOUND) &&
                                grant_wait[4] < 5'(GRANT_BOUND) && grant_wait[5] < 5'(GRANT_BOUND) &&
                                grant_wait[6] < 5'(GRANT_BOUND) && grant_wait[7] < 5'(GRANT_BOUND) &&
                                grant_wait[8] < 5'(GRANT_BOUND));
        a_probe_answer : assert (!probe_open || probe_wait < 5'(GRANT_BOUND));
        a_ack_sent : assert (!ack_open || ack_wait < 5'(GRANT_BOUND));
        a_response_taken : assert (!l2_busy || cresp_ready);
        a_l2_answer : assert (!get_open || get_wait < 5'(ANSWER_BOUND));
      end
    end
  end

  // Reach allocation by a miss, a secondary merge, the hand-over and a store GetM
  always_comb begin
    if (!rst) begin
      c_both_busy : cover (&entry_busy);
      c_merge : cover (merge_answer);
      c_handover : cover (handover_answer);
      c_store : cover (|alloc_store);
      c_free_after_fill : cover (busy_cycles[0] > 10'd20 && !entry_busy[0]);
    end
  end

endmodule

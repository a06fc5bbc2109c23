// L1 data cache and miss handling unit test

// The testbench updates its state in program order, and records are only
// partly read, so these two warnings are waived for the whole file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module flg_l1_tb
  import flg_pkg::*;
#(
    parameter int MSHR_COUNT = 16,
    parameter int L1_WAYS = 8,
    parameter int LQ_ENTRIES = 72,
    parameter int SEED = 5
);

  localparam int Pipes = 2;
  localparam int InFlight = 48;
  localparam int StreamLoads = 600;
  localparam int TargetMshrs = 16;
  localparam int RandomLoads = 3000;
  localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1);
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam logic [PA_WIDTH-1:0] StreamBase = 56'h40_0000;
  localparam logic [PA_WIDTH-1:0] RandomBase = 56'h80_0000;
  localparam int ResidentSets = 32;
  localparam int ResidentLines = 2 * ResidentSets;
  localparam int ResidentFirstLines = 2;
  localparam int ResidentFillLoads = 3000;
  localparam int ResidentSettleLoads = 2000;
  localparam int ResidentMeasuredLoads = 2000;
  localparam int UrgentRounds = 12;
  localparam int UrgentRoundLoads = 300;
  localparam int UrgentIdleCycles = 64;
  localparam int ReportLimit = 5;
  localparam logic [PA_WIDTH-1:0] ResidentBase = 56'hC0_0000;
  localparam logic [PA_WIDTH-1:0] MissBase = 56'h100_0000;

  typedef enum int {
    LOAD_FREE,
    LOAD_READY,
    LOAD_PIPE,
    LOAD_WAIT_FILL,
    LOAD_WAIT_MSHR
  } load_state_e;

  typedef struct {
    load_state_e state;
    logic [PA_WIDTH-1:0] addr;
    logic alias_flip;
    int mshr;
    longint issued;
    int passes;
    logic resident;
    logic measured;
    logic urgent_grant;
    logic first_urgent;
    longint granted;
  } load_t;

  typedef struct packed {
    logic valid;
    int   load;
  } stage_t;

  typedef enum int {
    STORE_IDLE,
    STORE_PROBE,
    STORE_PROBE_WAIT,
    STORE_GETM,
    STORE_GRANT_WAIT,
    STORE_WRITE,
    STORE_USED
  } store_state_e;

  longint now;

  logic   clk;
  logic   rst;

  // Units under test
  flg_dc_load_if load0 ();
  flg_dc_load_if load1 ();
  flg_dc_fill_if fill ();
  flg_dc_store_if store ();
  flg_miss_if miss0 ();
  flg_miss_if miss1 ();
  flg_lq_wake_if wake ();
  flg_handover_if #(.LQ_ENTRIES(LQ_ENTRIES)) handover ();
  flg_sb_coh_if sb ();
  flg_uncached_req_if uncached ();
  flg_amo_lock_if amo_lock ();

  // No atomic holds a line in this bench
  assign amo_lock.valid = 1'b0;
  assign amo_lock.set   = '0;
  assign amo_lock.way   = '0;

  logic [                   2:0] evt_data_way_reads;
  logic [    MshrCountWidth-1:0] evt_mshr_busy;
  logic                          evt_snoop;

  logic                          creq_valid;
  logic                          creq_ready;
  logic [  REQ_OPCODE_WIDTH-1:0] creq_opcode;
  logic [      COH_ID_WIDTH-1:0] creq_id;
  logic [          PA_WIDTH-1:0] creq_addr;
  logic                          creq_beat;
  logic [        BEAT_WIDTH-1:0] creq_data;
  logic [        BEAT_BYTES-1:0] creq_mask;
  logic                          cresp_valid;
  logic                          cresp_ready;
  logic [ RESP_OPCODE_WIDTH-1:0] cresp_opcode;
  logic [      COH_ID_WIDTH-1:0] cresp_id;
  logic                          cresp_beat;
  logic [        BEAT_WIDTH-1:0] cresp_data;
  logic                          cresp_error;
  logic                          snp_valid;
  logic                          snp_ready;
  logic [SNOOP_OPCODE_WIDTH-1:0] snp_opcode;
  logic [          PA_WIDTH-1:0] snp_addr;
  logic                          srsp_valid;
  logic                          srsp_ready;
  logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode;
  logic [      COH_ID_WIDTH-1:0] srsp_id;
  logic [          PA_WIDTH-1:0] srsp_addr;
  logic                          srsp_beat;
  logic [        BEAT_WIDTH-1:0] srsp_data;

  flg_dcache #(
      .L1_WAYS(L1_WAYS)
  ) dcache (
      .clk               (clk),
      .rst               (rst),
      .waypred_enable    (1'b1),
      .load0             (load0.dcache),
      .load1             (load1.dcache),
      .fill              (fill.dcache),
      .store             (store.dcache),
      .amo_lock          (amo_lock.dcache),
      .evt_data_way_reads(evt_data_way_reads)
  );

  flg_mshr #(
      .MSHR_COUNT(MSHR_COUNT),
      .LQ_ENTRIES(LQ_ENTRIES),
      .L1_WAYS   (L1_WAYS)
  ) mshr (
      .clk          (clk),
      .rst          (rst),
      .miss0        (miss0.mshr),
      .miss1        (miss1.mshr),
      .wake         (wake.mshr),
      .handover     (handover.mshr),
      .dc           (fill.mshr),
      .sb           (sb.mshr),
      .uncached     (uncached.arb),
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
      .snp_valid    (snp_valid),
      .snp_ready    (snp_ready),
      .snp_opcode   (snp_opcode),
      .snp_addr     (snp_addr),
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

  // Send no uncached requests
  assign uncached.valid = 1'b0;
  assign uncached.write = 1'b0;
  assign uncached.addr  = '0;
  assign uncached.data  = '0;
  assign uncached.mask  = '0;

  flg_l2_model #(
      .NUM_HARTS(1),
      .LATENCY  (40),
      .SEED     (SEED)
  ) l2 (
      .clk         (clk),
      .rst         (rst),
      .creq_valid  (creq_valid),
      .creq_ready  (creq_ready),
      .creq_opcode (creq_opcode),
      .creq_id     (creq_id),
      .creq_addr   (creq_addr),
      .creq_beat   (creq_beat),
      .creq_data   (creq_data),
      .creq_mask   (creq_mask),
      .cresp_valid (cresp_valid),
      .cresp_ready (cresp_ready),
      .cresp_opcode(cresp_opcode),
      .cresp_id    (cresp_id),
      .cresp_beat  (cresp_beat),
      .cresp_data  (cresp_data),
      .cresp_error (cresp_error),
      .snp_valid   (snp_valid),
      .snp_ready   (snp_ready),
      .snp_opcode  (snp_opcode),
      .snp_addr    (snp_addr),
      .srsp_valid  (srsp_valid),
      .srsp_ready  (srsp_ready),
      .srsp_opcode (srsp_opcode),
      .srsp_id     (srsp_id),
      .srsp_addr   (srsp_addr),
      .srsp_beat   (srsp_beat),
      .srsp_data   (srsp_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Testbench state
  load_t loads[InFlight];
  stage_t tlb_stage[Pipes];
  stage_t data_stage[Pipes];
  stage_t wb_stage[Pipes];
  stage_t late_stage[Pipes];
  logic data_hit_seen[Pipes];
  logic data_mispredict_seen[Pipes];
  int issued_total;
  int completed;
  int load_budget;
  int failures;
  longint way_reads;
  longint busy_sum;
  longint busy_cycles;
  logic [PA_WIDTH-1:0] next_stream;
  bit random_mode;
  int random_lines;
  int pipe_load[Pipes];
  int tag_writes;

  // Way predictor cases
  bit pipe_enable[Pipes];
  bit split_halves;
  bit resident_mode;
  int resident_active;
  int resident_created;
  int grow_every;
  int measure_from;
  bit inject_valid;
  logic [PA_WIDTH-1:0] inject_addr;
  bit predictor_checks;
  bit urgent_checks;
  logic urgent_last;
  bit measure_window;
  longint window_cycles;
  longint window_dual_cycles;
  int measured_lookups;
  int measured_mispredicts;
  int measured_misses;
  int settle_lookups;
  int settle_mispredicts;
  int urgent_hits;
  int urgent_mispredicts;
  int urgent_spells;
  int urgent_grants;
  int first_urgent_hits;
  int followers;
  int follower_mispredicts;
  int outside_lookups;
  int outside_mispredicts;
  logic watch_valid[L1_SETS];
  logic [PA_WIDTH-1:0] watch_line[L1_SETS];
  longint watch_granted[L1_SETS];

  // Fill wakes of the last two cycles, applied to outcomes recorded now
  logic fill_recent[2];
  logic [MSHR_ID_WIDTH-1:0] fill_recent_id[2];
  logic fill_recent_alias[2];

  // Shadow of the tag and state writes, for the one-copy check
  logic [TAG_WIDTH-1:0] shadow_tag[L1_SETS][MAX_WAYS];
  logic [2:0] shadow_state[L1_SETS][MAX_WAYS];

  function automatic void fail(input string message);
    failures++;
    $display("FAIL: %s", message);
  endfunction

  // Reference memory: the model's initial contents, agent writes and committed stores
  logic [2*BEAT_WIDTH-1:0] reference[logic [LINE_ADDR_WIDTH-1:0]];
  longint line_changed[logic [LINE_ADDR_WIDTH-1:0]];
  int agent_seen;

  function automatic logic [2*BEAT_WIDTH-1:0] reference_line(
      input logic [LINE_ADDR_WIDTH-1:0] line);
    return reference.exists(line) ? reference[line] : l2.default_line(line);
  endfunction

  function automatic logic [WORD_WIDTH-1:0] expected_word(input logic [PA_WIDTH-1:0] addr);
    logic [2*BEAT_WIDTH-1:0] contents;
    contents = reference_line(addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
    return contents[int'(addr[5:3])*WORD_WIDTH+:WORD_WIDTH];
  endfunction

  function automatic void reference_store(input logic [PA_WIDTH-1:0] addr,
                                          input logic [WORD_WIDTH-1:0] data);
    logic [2*BEAT_WIDTH-1:0] contents;
    contents = reference_line(addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
    contents[int'(addr[5:3])*WORD_WIDTH+:WORD_WIDTH] = data;
    reference[addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]] = contents;
    line_changed[addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]] = now;
  endfunction

  function automatic logic [SET_WIDTH-1:0] set_of(input int load);
    logic [SET_WIDTH-1:0] set;
    set = loads[load].addr[12:6];
    if (loads[load].alias_flip) set[6] = ~set[6];
    return set;
  endfunction

  function automatic logic [VA_WIDTH-1:0] va_of(input int load);
    logic [VA_WIDTH-1:0] va;
    va = {{(VA_WIDTH - PA_WIDTH) {1'b0}}, loads[load].addr};
    if (loads[load].alias_flip) va[12] = ~va[12];
    return va;
  endfunction

  // Split the banks between the pipes when asked, so both are granted in every cycle
  function automatic int pick_ready(input int pipe, input int skip);
    for (int load = 0; load < InFlight; load++) begin
      if (loads[load].state == LOAD_READY && load != skip &&
          (!split_halves || int'(loads[load].addr[5]) == pipe))
        return load;
    end
    return -1;
  endfunction

  function automatic logic [PA_WIDTH-1:0] resident_line(input int index);
    return ResidentBase + (PA_WIDTH'(index) << 13) + (PA_WIDTH'(index % ResidentSets) << 6);
  endfunction

  // Miss lines sit in sets that hold no resident line
  function automatic logic [PA_WIDTH-1:0] miss_line(input int round);
    return MissBase + (PA_WIDTH'(round) << 13) + (PA_WIDTH'(64 + round) << 6);
  endfunction

  // Check the hit way against the tag writes and count predictor outcomes
  function automatic void note_lookup(input int pipe, input int load, input logic hit,
                                      input logic mispredict, input logic [WAY_WIDTH-1:0] way);
    logic [SET_WIDTH-1:0] set;
    logic [ PA_WIDTH-1:0] line;
    if (!predictor_checks) return;
    set  = set_of(load);
    line = {loads[load].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], 6'd0};
    if (hit && (shadow_state[set][way] == LINE_INVALID ||
                shadow_tag[set][way] != loads[load].addr[PA_WIDTH-1:12]))
      fail($sformatf(
           "load %h on pipe %0d hit in way %0d of set %0d, which does not hold its line",
           loads[load].addr,
           pipe,
           way,
           set
           ));
    if (!loads[load].resident) return;

    if (split_halves && !urgent_checks && !loads[load].measured && hit) begin
      settle_lookups++;
      if (mispredict) settle_mispredicts++;
    end
    if (loads[load].measured) begin
      if (!hit) measured_misses++;
      else measured_lookups++;
      if (hit && mispredict) begin
        measured_mispredicts++;
        if (measured_mispredicts <= ReportLimit)
          $display(
              "phase 3: cycle %0d pipe %0d load %h of set %0d mispredicted (way %0d)",
              now,
              pipe,
              loads[load].addr,
              set,
              way
          );
      end
    end

    if (!urgent_checks || !hit) return;
    if (loads[load].first_urgent) begin
      first_urgent_hits++;
      watch_valid[set] = 1'b1;
      watch_line[set] = line;
      watch_granted[set] = loads[load].granted;
    end
    if (loads[load].urgent_grant) begin
      urgent_hits++;
      if (mispredict) urgent_mispredicts++;
    end else begin
      outside_lookups++;
      if (watch_valid[set] && watch_line[set] != line && loads[load].granted > watch_granted[set]) begin
        followers++;
        if (mispredict) follower_mispredicts++;
      end
      if (mispredict) begin
        outside_mispredicts++;
        if (outside_mispredicts <= ReportLimit)
          $display(
              "phase 4: cycle %0d pipe %0d load %h of set %0d mispredicted (way %0d)%s",
              now,
              pipe,
              loads[load].addr,
              set,
              way,
              watch_valid[set] ? $sformatf(
                  ", first urgent hit of the set granted in cycle %0d", watch_granted[set]
              ) : ""
          );
      end
    end
  endfunction

  // Drive one load pipe for the next cycle
  task automatic drive_ag(input int pipe, input int load);
    if (pipe == 0) begin
      load0.ag_valid <= load >= 0;
      if (load >= 0) begin
        load0.ag_set <= set_of(load);
        load0.ag_bank <= loads[load].addr[5:3];
        load0.ag_lane_mask <= 2'b11;
      end
    end else begin
      load1.ag_valid <= load >= 0;
      if (load >= 0) begin
        load1.ag_set <= set_of(load);
        load1.ag_bank <= loads[load].addr[5:3];
        load1.ag_lane_mask <= 2'b11;
      end
    end
  endtask

  task automatic drive_later(input int pipe);
    logic [VA_WIDTH-1:0] va;
    if (pipe == 0) begin
      load0.tlb_valid   <= tlb_stage[0].valid;
      load0.tlb_no_read <= 1'b0;
      if (tlb_stage[0].valid) load0.tlb_va <= va_of(tlb_stage[0].load);
      load0.data_valid <= data_stage[0].valid;
      if (data_stage[0].valid) load0.data_ptag <= loads[data_stage[0].load].addr[PA_WIDTH-1:12];
    end else begin
      load1.tlb_valid   <= tlb_stage[1].valid;
      load1.tlb_no_read <= 1'b0;
      if (tlb_stage[1].valid) load1.tlb_va <= va_of(tlb_stage[1].load);
      load1.data_valid <= data_stage[1].valid;
      if (data_stage[1].valid) load1.data_ptag <= loads[data_stage[1].load].addr[PA_WIDTH-1:12];
    end
  endtask

  // Look up the MSHRs in the DATA stage once the tag result is known
  always @(negedge clk) begin
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      logic hit;
      int   load;
      load = data_stage[pipe].load;
      hit  = pipe == 0 ? load0.data_hit : load1.data_hit;
      if (pipe == 0) begin
        miss0.lookup_valid = data_stage[0].valid;
        miss0.lookup_miss  = !hit;
        if (data_stage[0].valid) begin
          miss0.lookup_line = loads[load].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
          miss0.lookup_set = set_of(load);
          miss0.lookup_va_hash = waypred_hash(va_of(load));
        end
      end else begin
        miss1.lookup_valid = data_stage[1].valid;
        miss1.lookup_miss  = !hit;
        if (data_stage[1].valid) begin
          miss1.lookup_line = loads[load].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
          miss1.lookup_set = set_of(load);
          miss1.lookup_va_hash = waypred_hash(va_of(load));
        end
      end
    end
  end

  // Finish a load whose data arrived
  task automatic complete(input int load, input logic [WORD_WIDTH-1:0] data);
    logic [WORD_WIDTH-1:0] expected;
    expected = expected_word(loads[load].addr);
    if (data != expected && !agent_changed(loads[load].addr, loads[load].issued))
      fail($sformatf("load %h returned %h, memory holds %h", loads[load].addr, data, expected));
    loads[load].state = LOAD_FREE;
    completed++;
  endtask

  // A store or agent write after the load issued can explain an older value
  function automatic bit agent_changed(input logic [PA_WIDTH-1:0] addr, input longint since);
    logic [LINE_ADDR_WIDTH-1:0] line;
    line = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    return line_changed.exists(line) && line_changed[line] >= since;
  endfunction

  always @(posedge clk) begin
    int   first;
    int   second;
    logic urgent;
    now++;

    // Follow the agent's writes
    while (agent_seen < l2.agent_log_size()) begin
      reference[l2.agent_log[agent_seen].line] = l2.agent_log[agent_seen].data;
      line_changed[l2.agent_log[agent_seen].line] = now;
      agent_seen++;
    end

    urgent = fill.fill_valid && fill.fill_urgent;

    if (rst) begin
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        tlb_stage[pipe]  = '0;
        data_stage[pipe] = '0;
        wb_stage[pipe]   = '0;
        late_stage[pipe] = '0;
      end
      fill_recent[0] = 1'b0;
      fill_recent[1] = 1'b0;
    end else begin
      way_reads += longint'(evt_data_way_reads);
      busy_sum += longint'(evt_mshr_busy);
      busy_cycles++;

      // Take the WB stage and a late mispredict re-read
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        logic data_valid;
        logic [WORD_WIDTH-1:0] data;
        logic result_valid;
        logic result_allocated;
        logic result_merged;
        logic [MSHR_ID_WIDTH-1:0] result_id;
        data_valid = pipe == 0 ? load0.wb_data_valid : load1.wb_data_valid;
        data = pipe == 0 ? load0.wb_data : load1.wb_data;
        result_valid = pipe == 0 ? miss0.result_valid : miss1.result_valid;
        result_allocated = pipe == 0 ? miss0.result_allocated : miss1.result_allocated;
        result_merged = pipe == 0 ? miss0.result_merged : miss1.result_merged;
        result_id = pipe == 0 ? miss0.result_mshr_id : miss1.result_mshr_id;

        if (late_stage[pipe].valid) begin
          if (!data_valid) fail("mispredicted load got no data one cycle later");
          else complete(late_stage[pipe].load, data);
        end
        late_stage[pipe] = '0;

        if (wb_stage[pipe].valid) begin
          if (data_hit_seen[pipe] && !data_mispredict_seen[pipe]) begin
            if (!data_valid) fail("hit without data in the WB stage");
            else complete(wb_stage[pipe].load, data);
          end else if (data_hit_seen[pipe]) begin
            late_stage[pipe] = wb_stage[pipe];
          end else if (result_valid && (result_allocated || result_merged)) begin
            loads[wb_stage[pipe].load].state = LOAD_WAIT_FILL;
            loads[wb_stage[pipe].load].mshr  = int'(result_id);
            for (int age = 0; age < 2; age++) begin
              if (fill_recent[age] && fill_recent_id[age] == result_id) begin
                loads[wb_stage[pipe].load].state = LOAD_READY;
                if (fill_recent_alias[age])
                  loads[wb_stage[pipe].load].alias_flip = ~loads[wb_stage[pipe].load].alias_flip;
              end
            end
          end else begin
            loads[wb_stage[pipe].load].state =
                (fill_recent[0] || fill_recent[1]) ? LOAD_READY : LOAD_WAIT_MSHR;
          end
        end
      end

      // Wake loads whose line was filled or cancelled
      if (wake.fill_valid) begin
        for (int load = 0; load < InFlight; load++) begin
          if (loads[load].state == LOAD_WAIT_FILL && loads[load].mshr == int'(wake.fill_mshr_id)) begin
            loads[load].state = LOAD_READY;
            if (wake.fill_alias) loads[load].alias_flip = ~loads[load].alias_flip;
            if (wake.fill_error) fail("fill error without an error region");
          end
        end
        for (int load = 0; load < InFlight; load++)
        if (loads[load].state == LOAD_WAIT_MSHR) loads[load].state = LOAD_READY;
      end
      fill_recent[1] = fill_recent[0];
      fill_recent_id[1] = fill_recent_id[0];
      fill_recent_alias[1] = fill_recent_alias[0];
      fill_recent[0] = wake.fill_valid;
      fill_recent_id[0] = wake.fill_mshr_id;
      fill_recent_alias[0] = wake.fill_alias;

      // Advance the pipes, cancelling what lost its bank or was cancelled in TLB
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        logic grant;
        logic cancel;
        grant = pipe == 0 ? load0.ag_grant : load1.ag_grant;
        cancel = pipe == 0 ? load0.tlb_cancel : load1.tlb_cancel;
        data_hit_seen[pipe] = pipe == 0 ? load0.data_hit : load1.data_hit;
        data_mispredict_seen[pipe] = pipe == 0 ? load0.data_mispredict : load1.data_mispredict;
        if (data_stage[pipe].valid)
          note_lookup(pipe, data_stage[pipe].load, data_hit_seen[pipe], data_mispredict_seen[pipe],
                      pipe == 0 ? load0.data_way : load1.data_way);
        wb_stage[pipe]   = data_stage[pipe];
        data_stage[pipe] = tlb_stage[pipe];
        if (data_stage[pipe].valid && cancel) begin
          loads[data_stage[pipe].load].state = LOAD_READY;
          data_stage[pipe] = '0;
        end
        tlb_stage[pipe] = '0;
        if ((pipe == 0 ? load0.ag_valid : load1.ag_valid) && pipe_load[pipe] >= 0) begin
          if (grant) begin
            tlb_stage[pipe] = '{valid: 1'b1, load: pipe_load[pipe]};
            loads[pipe_load[pipe]].urgent_grant = urgent;
            loads[pipe_load[pipe]].first_urgent = urgent && !urgent_last;
            loads[pipe_load[pipe]].granted = now;
            if (urgent) urgent_grants++;
          end else begin
            loads[pipe_load[pipe]].state = LOAD_READY;
          end
        end
      end

      // Measure how often both pipes are granted while measured loads issue
      if (measure_window) begin
        window_cycles++;
        if (tlb_stage[0].valid && tlb_stage[1].valid) window_dual_cycles++;
        if (load_budget == 0) measure_window = 1'b0;
      end else if ((tlb_stage[0].valid && loads[tlb_stage[0].load].measured) ||
                   (tlb_stage[1].valid && loads[tlb_stage[1].load].measured)) begin
        measure_window = 1'b1;
      end
      if (urgent && !urgent_last) urgent_spells++;

      // Create new loads
      for (int load = 0; load < InFlight && load_budget > 0; load++) begin
        if (loads[load].state == LOAD_FREE) begin
          loads[load].state = LOAD_READY;
          loads[load].alias_flip = 1'b0;
          loads[load].issued = now;
          loads[load].resident = 1'b0;
          loads[load].measured = 1'b0;
          if (inject_valid) begin
            loads[load].addr = inject_addr;
            inject_valid = 1'b0;
          end else if (resident_mode) begin
            loads[load].addr = resident_line($urandom_range(resident_active - 1, 0)) +
                PA_WIDTH'({$urandom_range(7, 0), 3'd0});

            // Alternate the halves of the banks, so neither pipe runs out of loads
            if (split_halves) loads[load].addr[5] = resident_created[0];
            loads[load].resident = 1'b1;
            loads[load].measured = measure_from >= 0 && resident_created >= measure_from;
            resident_created++;
            if (grow_every > 0 && resident_active < ResidentLines && resident_created % grow_every == 0)
              resident_active++;
          end else if (random_mode) begin
            loads[load].addr = RandomBase + PA_WIDTH'({$urandom_range(random_lines - 1, 0), 6'd0}) +
                PA_WIDTH'({$urandom_range(7, 0), 3'd0});
            loads[load].alias_flip = $urandom_range(3, 0) == 0;
          end else begin
            loads[load].addr = next_stream;
            next_stream += 64;
          end
          load_budget--;
          issued_total++;
        end
      end
    end

    urgent_last = !rst && urgent;

    // Issue up to two loads for the next cycle
    first = (rst || !pipe_enable[0]) ? -1 : pick_ready(0, -1);
    second = (rst || !pipe_enable[1]) ? -1 : pick_ready(1, first);
    if (first >= 0) loads[first].state = LOAD_PIPE;
    if (second >= 0) loads[second].state = LOAD_PIPE;
    pipe_load[0] = first;
    pipe_load[1] = second;
    drive_ag(0, first);
    drive_ag(1, second);
    drive_later(0);
    drive_later(1);
  end


  // Keep the shadow tags from every state write
  always @(posedge clk) begin
    if (rst) begin
      for (int set = 0; set < L1_SETS; set++)
      for (int way = 0; way < MAX_WAYS; way++) shadow_state[set][way] = LINE_INVALID;
    end else if (fill.state_valid && fill.state_ready) begin
      shadow_state[fill.state_set][fill.state_way] = fill.state_value;
      if (fill.state_write_tag) shadow_tag[fill.state_set][fill.state_way] = fill.state_ptag;
      tag_writes++;
      check_one_copy(fill.state_set, fill.state_way);
    end
  end

  // At most one valid tag for a physical line across both alias sets
  function automatic void check_one_copy(input logic [SET_WIDTH-1:0] set,
                                         input logic [WAY_WIDTH-1:0] way);
    logic [SET_WIDTH-1:0] other;
    int copies;
    if (shadow_state[set][way] == LINE_INVALID) return;
    other = set;
    other[6] = ~other[6];
    copies = 0;
    for (int index = 0; index < L1_WAYS; index++) begin
      if (shadow_state[set][index] != LINE_INVALID && shadow_tag[set][index] == shadow_tag[set][way])
        copies++;
      if (shadow_state[other][index] != LINE_INVALID && shadow_tag[other][index] == shadow_tag[set][way])
        copies++;
    end
    if (copies > 1)
      fail($sformatf("line with tag %h held %0d times", shadow_tag[set][way], copies));
  endfunction

  // One committed store at a time: probe, ownership, whole-word write
  store_state_e store_state;
  logic [PA_WIDTH-1:0] store_addr;
  logic [WORD_WIDTH-1:0] store_data;
  logic [SET_WIDTH-1:0] store_set;
  logic [WAY_WIDTH-1:0] store_way;
  logic store_lost;
  logic store_granted;
  int stores_left;
  int stores_done;
  int store_percent;

  always @(posedge clk) begin
    logic [LINE_ADDR_WIDTH-1:0] line;
    line = store_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    if (rst) begin
      store_state = STORE_IDLE;
    end else begin
      if (sb.lost_valid && sb.lost_line == line) store_lost = 1'b1;

      case (store_state)
        STORE_IDLE: begin
          if (stores_left > 0 && $urandom_range(99, 0) < store_percent) begin
            store_addr = RandomBase + PA_WIDTH'({$urandom_range(random_lines - 1, 0), 6'd0}) +
                PA_WIDTH'({$urandom_range(7, 0), 3'd0});
            store_data = {$urandom, $urandom};
            store_set = store_addr[12:6];
            store_granted = 1'b0;
            stores_left--;
            store_state = STORE_PROBE;
          end
        end
        STORE_PROBE: begin
          if (store.probe_ready) begin
            store_lost  = 1'b0;
            store_state = STORE_PROBE_WAIT;
          end
        end
        STORE_PROBE_WAIT: begin
          if (store.probe_resp_valid) begin
            if (store_lost) begin
              store_state = STORE_PROBE;
            end else if (store.probe_resp_hit && store.probe_resp_state inside {LINE_EXCLUSIVE, LINE_MODIFIED}) begin
              store_set   = store.probe_resp_set;
              store_way   = store.probe_resp_way;
              store_state = STORE_WRITE;
            end else begin
              store_state = STORE_GETM;
            end
          end
        end
        STORE_GETM: begin
          if (sb.getm_ready) store_state = STORE_GRANT_WAIT;
        end
        STORE_GRANT_WAIT: begin
          if (sb.grant_valid && sb.grant_line == line) begin
            if (sb.grant_error) fail("store grant with an error");
            store_set = sb.grant_set;
            store_way = sb.grant_way;
            store_granted = 1'b1;
            store_lost = 1'b0;
            store_state = STORE_WRITE;
          end
        end
        STORE_WRITE: begin
          if (store.write_ready) begin
            reference_store(store_addr, store_data);
            stores_done++;
            store_state = store_granted ? STORE_USED : STORE_IDLE;
          end else if (store_lost) begin
            store_state = STORE_PROBE;
          end
        end
        default: begin
          store_state = STORE_IDLE;
        end
      endcase
    end

    // Drive the store side for the next cycle
    store.probe_valid <= store_state == STORE_PROBE;
    store.probe_set <= store_set;
    store.probe_ptag <= store_addr[PA_WIDTH-1:12];
    store.write_valid <= store_state == STORE_WRITE;
    store.write_set <= store_set;
    store.write_way <= store_way;
    store.next_set <= store_set;
    store.next_way <= store_way;
    store.write_bank <= store_addr[5:3];
    store.write_lane_mask <= 2'b11;
    store.write_data <= store_data;
    sb.getm_valid <= store_state == STORE_GETM;
    sb.getm_line <= line;
    sb.getm_set <= store_addr[12:6];
    sb.getm_oldest <= 1'b1;
    sb.used_valid <= store_state == STORE_USED;
    sb.used_line <= line;
    sb.sb_empty <= store_state == STORE_IDLE;
    if (store_state == STORE_USED) store_state = STORE_IDLE;
  end

  // Tie off the merge path and the load queue side
  initial begin
    store.merge_valid = 1'b0;
    store.probe_urgent = 1'b0;
    store.write_urgent = 1'b0;
    store.merge_urgent = 1'b0;
    handover.valid = 1'b0;
    handover.oldest_valid = 1'b0;
  end

  task automatic run_until_done(input string phase, input int limit);
    int waited;
    waited = 0;
    while ((load_budget > 0 || completed < issued_total) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (completed < issued_total)
      fail($sformatf("%s: %0d loads never completed", phase, issued_total - completed));
  endtask

  task automatic run_cache_phases();
    // Streaming misses, one 8-byte load to each new line
    $display("phase 1: streaming %0d loads at latency %0d", StreamLoads, l2.latency);
    busy_sum = 0;
    busy_cycles = 0;
    load_budget = StreamLoads;
    run_until_done("phase 1", 100000);
    $display("phase 1: average misses outstanding %0.2f (target 14), data-way reads per load %0.2f",
             real'(busy_sum) / real'(busy_cycles), real'(way_reads) / real'(completed));

    // Hold the default build to the streaming target, which a smaller MSHR count cannot reach
    if (MSHR_COUNT == TargetMshrs && busy_sum < 14 * busy_cycles)
      fail($sformatf(
           "%0d MSHR-cycles over %0d cycles, fewer than the target of 14 misses outstanding",
           busy_sum,
           busy_cycles
           ));

    // Random loads on few lines with aliases and another agent
    $display("phase 2: random loads with snoops");
    l2.latency = 12;
    l2.creq_stall_percent = 20;
    l2.resp_gap_percent = 20;
    l2.snoop_gap_percent = 20;
    l2.agent_per_mille = 30;
    l2.agent_base = RandomBase;
    l2.agent_lines = random_lines;
    random_mode = 1'b1;
    way_reads = 0;
    completed = 0;
    issued_total = 0;
    load_budget = RandomLoads;
    stores_left = RandomLoads / 8;
    run_until_done("phase 2", 200000);
    while (stores_left > 0 || store_state != STORE_IDLE) @(posedge clk);
    $display("phase 2: %0d loads, %0d stores, data-way reads per load %0.2f, %0d snoops",
             completed, stores_done, real'(way_reads) / real'(completed), l2.snoops_sent);

    // Pull every line back to memory and compare it with the reference
    l2.agent_per_mille = 0;
    repeat (100) @(posedge clk);
    for (int index = 0; index < random_lines; index++)
      l2.agent_request(RandomBase[PA_WIDTH-1:6] + LINE_ADDR_WIDTH'(index), 1'b0);
    repeat (2000) @(posedge clk);
    while (l2.agent_requests.size() > 0 || l2.transactions.num() > 0) @(posedge clk);
    for (int index = 0; index < random_lines; index++) begin
      logic [LINE_ADDR_WIDTH-1:0] line;
      line = RandomBase[PA_WIDTH-1:6] + LINE_ADDR_WIDTH'(index);
      if (l2.backdoor_read_line(line) != reference_line(line))
        fail($sformatf("memory of line %h differs", line));
    end
    $display("phase 2: final memory checked, %0d line state writes checked for a second copy",
             tag_writes);
    if (tag_writes == 0) fail("no line state write seen");
    if (l2.protocol_errors != 0)
      fail($sformatf("%0d coherence protocol errors", l2.protocol_errors));
  endtask

  task automatic run_predictor_phases();
    l2.latency = 12;

    // Fill the lines while pipe 0 loads in every cycle, so its predictor copy gets no idle cycle
    $display("phase 3: %0d resident lines in %0d sets, filled while pipe 0 loads in every cycle",
             ResidentLines, ResidentSets);
    predictor_checks = 1'b1;
    resident_mode = 1'b1;
    resident_active = ResidentFirstLines;
    grow_every = ResidentFillLoads / ResidentLines;
    pipe_enable[1] = 1'b0;
    load_budget = ResidentFillLoads;
    while (load_budget > 0) @(posedge clk);
    if (resident_active != ResidentLines)
      fail($sformatf("phase 3: only %0d resident lines reached", resident_active));

    // Load on both pipes in every cycle, each on its own half of the banks
    $display("phase 3: %0d loads on both pipes, the last %0d measured",
             ResidentSettleLoads + ResidentMeasuredLoads, ResidentMeasuredLoads);
    measure_from = resident_created + ResidentSettleLoads;
    pipe_enable[1] = 1'b1;
    split_halves = 1'b1;
    load_budget = ResidentSettleLoads + ResidentMeasuredLoads;
    run_until_done("phase 3", 100000);
    measure_from = -1;
    $display("phase 3: %0d hits on both pipes before the measured loads, %0d mispredicted",
             settle_lookups, settle_mispredicts);
    $display("phase 3: %0d measured hits, %0d mispredicted (limit 0), %0d misses",
             measured_lookups, measured_mispredicts, measured_misses);
    $display("phase 3: both pipes granted in %0d of %0d measured cycles", window_dual_cycles,
             window_cycles);

    // No line fills during the measured loads, so a read is skipped only while a buffer is half
    // taken, and only trainings fill a buffer. A converged predictor then mispredicts no load.
    if (measured_mispredicts != 0)
      fail($sformatf(
           "phase 3: %0d of %0d measured hits mispredicted", measured_mispredicts, measured_lookups
           ));
    if (measured_lookups < ResidentMeasuredLoads * 9 / 10)
      fail($sformatf(
           "phase 3: only %0d of %0d measured loads hit", measured_lookups, ResidentMeasuredLoads));
    if (window_dual_cycles * 20 < window_cycles * 19)
      fail("phase 3: both pipes were granted in fewer than 95% of the measured cycles");

    // Spell the fill port urgent among resident loads, after an idle gap that empties the buffers
    $display("phase 4: %0d urgent fill spells among loads on both pipes", UrgentRounds);
    urgent_checks = 1'b1;
    urgent_spells = 0;
    urgent_grants = 0;
    for (int round = 0; round < UrgentRounds; round++) begin
      pipe_enable[0] = 1'b0;
      pipe_enable[1] = 1'b0;
      repeat (UrgentIdleCycles) @(posedge clk);
      pipe_enable[0] = 1'b1;
      pipe_enable[1] = 1'b1;
      inject_addr = miss_line(round);
      inject_valid = 1'b1;
      load_budget = UrgentRoundLoads;
      run_until_done("phase 4", 20000);
    end
    $display("phase 4: %0d urgent spells with %0d grants, %0d hits granted in a first urgent cycle",
             urgent_spells, urgent_grants, first_urgent_hits);
    $display("phase 4: %0d hits granted in urgent cycles, %0d mispredicted", urgent_hits,
             urgent_mispredicts);
    $display("phase 4: %0d later hits to another line of those sets, %0d mispredicted", followers,
             follower_mispredicts);
    $display("phase 4: %0d hits granted outside urgent cycles, %0d mispredicted (limit 0)",
             outside_lookups, outside_mispredicts);

    // Only a load granted in an urgent cycle may lack a prediction
    if (outside_mispredicts != 0)
      fail($sformatf(
           "phase 4: %0d hits outside urgent cycles mispredicted, %0d after a first urgent hit",
           outside_mispredicts,
           follower_mispredicts
           ));
    if (first_urgent_hits == 0)
      fail("phase 4: no resident load hit after a grant in a first urgent cycle");
    if (followers == 0)
      fail("phase 4: no later load hit another line of a set hit in a first urgent cycle");
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int load = 0; load < InFlight; load++)
    loads[load] = '{LOAD_FREE, '0, 1'b0, 0, 0, 0, 1'b0, 1'b0, 1'b0, 1'b0, 0};
    for (int pipe = 0; pipe < Pipes; pipe++) pipe_load[pipe] = -1;
    issued_total = 0;
    completed = 0;
    load_budget = 0;
    failures = 0;
    way_reads = 0;
    busy_sum = 0;
    busy_cycles = 0;
    now = 0;
    agent_seen = 0;
    tag_writes = 0;
    stores_left = 0;
    stores_done = 0;
    store_percent = 30;
    store_addr = '0;
    store_set = '0;
    store_way = '0;
    store_data = '0;
    store_lost = 1'b0;
    store_granted = 1'b0;
    next_stream = StreamBase;
    random_mode = 1'b0;
    random_lines = 32;
    for (int pipe = 0; pipe < Pipes; pipe++) pipe_enable[pipe] = 1'b1;
    split_halves = 1'b0;
    resident_mode = 1'b0;
    resident_active = 0;
    resident_created = 0;
    grow_every = 0;
    measure_from = -1;
    inject_valid = 1'b0;
    inject_addr = '0;
    predictor_checks = 1'b0;
    urgent_checks = 1'b0;
    urgent_last = 1'b0;
    measure_window = 1'b0;
    window_cycles = 0;
    window_dual_cycles = 0;
    measured_lookups = 0;
    measured_mispredicts = 0;
    measured_misses = 0;
    settle_lookups = 0;
    settle_mispredicts = 0;
    urgent_hits = 0;
    urgent_mispredicts = 0;
    urgent_spells = 0;
    urgent_grants = 0;
    first_urgent_hits = 0;
    followers = 0;
    follower_mispredicts = 0;
    outside_lookups = 0;
    outside_mispredicts = 0;
    for (int set = 0; set < L1_SETS; set++) watch_valid[set] = 1'b0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst = 1'b0;

    // Run the predictor cases alone, on a cold cache
    if ($test$plusargs("predictor")) run_predictor_phases();
    else run_cache_phases();

    if (failures == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */

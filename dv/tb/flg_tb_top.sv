// Top-level testbench harness

module flg_tb_top
  import flg_pkg::*;
  import flg_tb_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int MSHR_COUNT = 16,
    parameter int L1_WAYS = 8
);

  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqIndexWidth = $clog2(SQ_ENTRIES);
  localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1);
  localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1);
  localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1);

  logic                                             clk;
  logic                                             rst;
  longint                                           cycle;

  // Dispatch
  logic                                             dispatch_ready;
  logic   [DISPATCH_WIDTH-1:0]                      dispatch_valid;
  logic   [DISPATCH_WIDTH-1:0][     KIND_WIDTH-1:0] dispatch_kind;
  logic   [DISPATCH_WIDTH-1:0][   ROB_ID_WIDTH-1:0] dispatch_rob_id;
  logic   [DISPATCH_WIDTH-1:0][     DEST_WIDTH-1:0] dispatch_dest;
  logic   [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size;
  logic   [DISPATCH_WIDTH-1:0]                      dispatch_unsigned;
  logic   [DISPATCH_WIDTH-1:0][   AMO_OP_WIDTH-1:0] dispatch_amo_op;
  logic   [DISPATCH_WIDTH-1:0]                      dispatch_aq;
  logic   [DISPATCH_WIDTH-1:0]                      dispatch_rl;
  logic   [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred;
  logic   [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ;
  logic   [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso;
  logic   [DISPATCH_WIDTH-1:0][           XLEN-1:0] dispatch_pc;

  // Instruction addresses come from the core model
  assign dispatch_pc = core.dispatch_pc_drive;

  logic [        LqIndexWidth:0]                       lq_tail;
  logic [      LqCountWidth-1:0]                       lq_free_count;
  logic [        SqIndexWidth:0]                       sq_tail;
  logic [      SqCountWidth-1:0]                       sq_free_count;

  // Issue
  logic [        LOAD_PIPES-1:0]                       ld_issue_valid;
  logic [        LOAD_PIPES-1:0]                       ld_issue_ready;
  logic [        LOAD_PIPES-1:0][    LqIndexWidth-1:0] ld_issue_lq_index;
  logic [        LOAD_PIPES-1:0][            XLEN-1:0] ld_issue_base;
  logic [        LOAD_PIPES-1:0][OFFSET_IMM_WIDTH-1:0] ld_issue_offset;
  logic                                                sta_issue_valid;
  logic                                                sta_issue_ready;
  logic [      SqIndexWidth-1:0]                       sta_issue_sq_index;
  logic [              XLEN-1:0]                       sta_issue_base;
  logic [  OFFSET_IMM_WIDTH-1:0]                       sta_issue_offset;
  logic                                                std_issue_valid;
  logic                                                std_issue_ready;
  logic [      SqIndexWidth-1:0]                       std_issue_sq_index;
  logic [              XLEN-1:0]                       std_issue_data;

  // Writeback, completion, wakeup
  logic [        LOAD_PIPES-1:0]                       wb_valid;
  logic [        LOAD_PIPES-1:0][    LqIndexWidth-1:0] wb_lq_index;
  logic [        LOAD_PIPES-1:0][    ROB_ID_WIDTH-1:0] wb_rob_id;
  logic [        LOAD_PIPES-1:0][      DEST_WIDTH-1:0] wb_dest;
  logic [        LOAD_PIPES-1:0][            XLEN-1:0] wb_data;
  logic [        LOAD_PIPES-1:0]                       wb_exception;
  logic [        LOAD_PIPES-1:0][     CAUSE_WIDTH-1:0] wb_cause;
  logic [        LOAD_PIPES-1:0][            XLEN-1:0] wb_tval;
  logic                                                st_done_valid;
  logic [      SqIndexWidth-1:0]                       st_done_sq_index;
  logic [      ROB_ID_WIDTH-1:0]                       st_done_rob_id;
  logic                                                st_done_exception;
  logic [       CAUSE_WIDTH-1:0]                       st_done_cause;
  logic [              XLEN-1:0]                       st_done_tval;
  logic [        LOAD_PIPES-1:0]                       wakeup_valid;
  logic [        LOAD_PIPES-1:0][      DEST_WIDTH-1:0] wakeup_dest;
  logic [        LOAD_PIPES-1:0]                       cancel_valid;
  logic [        LOAD_PIPES-1:0][      DEST_WIDTH-1:0] cancel_dest;

  // Commit and flush
  logic [COMMIT_COUNT_WIDTH-1:0]                       commit_lq_count;
  logic [COMMIT_COUNT_WIDTH-1:0]                       commit_sq_count;
  logic [      ROB_ID_WIDTH-1:0]                       oldest_rob_id;
  logic                                                flush_valid;
  logic [      ROB_ID_WIDTH-1:0]                       flush_rob_id;
  logic [        LqIndexWidth:0]                       flush_lq_tail;
  logic [        SqIndexWidth:0]                       flush_sq_tail;
  logic                                                flush_req_valid;
  logic [      ROB_ID_WIDTH-1:0]                       flush_req_rob_id;
  logic                                                flush_req_younger_only;
  logic                                                nonspec_busy;

  // Translation state and CSR port
  logic [        PRIV_WIDTH-1:0]                       priv;
  logic [   SATP_MODE_WIDTH-1:0]                       satp_mode;
  logic [        ASID_WIDTH-1:0]                       satp_asid;
  logic                                                status_sum;
  logic                                                status_mxr;
  logic                                                status_mprv;
  logic [        PRIV_WIDTH-1:0]                       status_mpp;
  logic                                                csr_valid;
  logic                                                csr_write;
  logic [    CSR_ADDR_WIDTH-1:0]                       csr_addr;
  logic [              XLEN-1:0]                       csr_wdata;
  logic                                                csr_resp_valid;
  logic [              XLEN-1:0]                       csr_resp_rdata;
  logic                                                csr_resp_error;

  // L2 TLB
  logic                                                ptw_req_valid;
  logic                                                ptw_req_ready;
  logic [DTLB_MISS_ID_WIDTH-1:0]                       ptw_req_id;
  logic [         VPN_WIDTH-1:0]                       ptw_req_vpn;
  logic [        ASID_WIDTH-1:0]                       ptw_req_asid;
  logic                                                ptw_resp_valid;
  logic [DTLB_MISS_ID_WIDTH-1:0]                       ptw_resp_id;
  logic [         PPN_WIDTH-1:0]                       ptw_resp_ppn;
  logic [  PAGE_LEVEL_WIDTH-1:0]                       ptw_resp_level;
  logic [   PTE_FLAGS_WIDTH-1:0]                       ptw_resp_flags;
  logic                                                ptw_resp_page_fault;
  logic                                                ptw_resp_access_fault;
  logic                                                sfence_req_valid;
  logic                                                sfence_req_ready;
  logic                                                sfence_req_has_vaddr;
  logic [         VPN_WIDTH-1:0]                       sfence_req_vpn;
  logic                                                sfence_req_has_asid;
  logic [        ASID_WIDTH-1:0]                       sfence_req_asid;
  logic                                                sfence_done;

  // Coherence channels
  logic                                                creq_valid;
  logic                                                creq_ready;
  logic [  REQ_OPCODE_WIDTH-1:0]                       creq_opcode;
  logic [      COH_ID_WIDTH-1:0]                       creq_id;
  logic [          PA_WIDTH-1:0]                       creq_addr;
  logic                                                creq_beat;
  logic [        BEAT_WIDTH-1:0]                       creq_data;
  logic [        BEAT_BYTES-1:0]                       creq_mask;
  logic                                                cresp_valid;
  logic                                                cresp_ready;
  logic [ RESP_OPCODE_WIDTH-1:0]                       cresp_opcode;
  logic [      COH_ID_WIDTH-1:0]                       cresp_id;
  logic                                                cresp_beat;
  logic [        BEAT_WIDTH-1:0]                       cresp_data;
  logic                                                cresp_error;
  logic                                                snp_valid;
  logic                                                snp_ready;
  logic [SNOOP_OPCODE_WIDTH-1:0]                       snp_opcode;
  logic [          PA_WIDTH-1:0]                       snp_addr;
  logic                                                srsp_valid;
  logic                                                srsp_ready;
  logic [SRESP_OPCODE_WIDTH-1:0]                       srsp_opcode;
  logic [      COH_ID_WIDTH-1:0]                       srsp_id;
  logic [          PA_WIDTH-1:0]                       srsp_addr;
  logic                                                srsp_beat;
  logic [        BEAT_WIDTH-1:0]                       srsp_data;
  logic                                                l2_srsp_valid;
  logic                                                l2_srsp_ready;
  logic                                                srsp_open;
  int                                                  srsp_closed_cycles;

  // Events
  logic [        LOAD_PIPES-1:0]                       evt_load_issue;
  logic [        LOAD_PIPES-1:0]                       evt_load_complete;
  logic [        LOAD_PIPES-1:0]                       evt_load_replay;
  logic [        LOAD_PIPES-1:0]                       evt_bank_conflict;
  logic [        LOAD_PIPES-1:0]                       evt_way_mispredict;
  logic [        LOAD_PIPES-1:0]                       evt_dtlb_miss;
  logic [        LOAD_PIPES-1:0]                       evt_l1_miss;
  logic [                   2:0]                       evt_data_way_reads;
  logic [    MshrCountWidth-1:0]                       evt_mshr_busy;
  logic                                                evt_snoop;
  logic                                                evt_lq_full_search;
  logic [                   1:0]                       evt_store_error;
  logic                                                evt_sb_full_search;
  logic                                                evt_lq_mark;
  logic                                                evt_atomic;
  logic                                                evt_sc_fail;
  logic                                                evt_snoop_wait;
  logic                                                evt_uncached;
  logic [                   1:0]                       evt_split;
  logic [                   1:0]                       evt_mdp_wait;

  logic                                                finished;

  flg_lsu #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHR_COUNT(MSHR_COUNT),
      .L1_WAYS(L1_WAYS)
  ) dut (
      .*
  );

  flg_tb_core #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) core (
      .*
  );

  flg_l2tlb_model l2tlb (.*);

  flg_l2_model #(
      .NUM_HARTS(1)
  ) l2 (
      .clk(clk),
      .rst(rst),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq_opcode(creq_opcode),
      .creq_id(creq_id),
      .creq_addr(creq_addr),
      .creq_beat(creq_beat),
      .creq_data(creq_data),
      .creq_mask(creq_mask),
      .cresp_valid(cresp_valid),
      .cresp_ready(cresp_ready),
      .cresp_opcode(cresp_opcode),
      .cresp_id(cresp_id),
      .cresp_beat(cresp_beat),
      .cresp_data(cresp_data),
      .cresp_error(cresp_error),
      .snp_valid(snp_valid),
      .snp_ready(snp_ready),
      .snp_opcode(snp_opcode),
      .snp_addr(snp_addr),
      .srsp_valid(l2_srsp_valid),
      .srsp_ready(l2_srsp_ready),
      .srsp_opcode(srsp_opcode),
      .srsp_id(srsp_id),
      .srsp_addr(srsp_addr),
      .srsp_beat(srsp_beat),
      .srsp_data(srsp_data)
  );

  // Close the snoop response channel now and then, for a bounded time
  assign srsp_ready = l2_srsp_ready && srsp_open;
  assign l2_srsp_valid = srsp_valid && srsp_open;

  always @(negedge clk) begin
    if (env == null || srsp_closed_cycles >= 8 || !chance(env.knobs.srsp_stall_pct)) begin
      srsp_open = 1'b1;
      srsp_closed_cycles = 0;
    end else begin
      srsp_open = 1'b0;
      srsp_closed_cycles++;
    end
    l2.srsp_stalled[0] = srsp_valid && !srsp_open;
  end

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    forever #5 clk = ~clk;
  end

  // Event totals
  longint loads_issued;
  longint loads_completed;
  longint replays;
  longint bank_conflicts;
  longint mispredicts;
  longint mispredict_conflicts;
  longint dtlb_misses;
  longint l1_misses;
  longint way_reads;
  longint snoops;
  longint full_searches;
  longint store_errors;
  longint store_error_cycles;
  longint store_error_runs;
  int store_error_peak;
  bit store_error_before;
  longint error_responses;
  longint error_response_pairs;
  longint mixed_error_pairs;
  logic [RESP_OPCODE_WIDTH-1:0] error_opcode_before;
  bit error_response_before;
  longint busy_mshr_cycles;
  longint full_mshr_cycles;
  longint misses_while_full;
  longint window_cycles;
  longint window_loads;
  longint window_busy;
  longint window_reads;
  longint window_replays;
  longint window_mispredicts;
  int peak_mshr_busy;
  bit reset_before = 1'b1;
  bit window_was_open;
  logic [MshrCountWidth-1:0] busy_before;
  longint gets_sent;
  longint conflict_gets;
  longint buffered_invalidations;
  longint invalidations;
  longint refetches;
  longint puts_sent;
  longint clean_puts;
  bit fetched_lines[logic [PA_WIDTH-1:0]];
  logic [PA_WIDTH-1:0] get_lines[int];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      full_searches <= full_searches + longint'(evt_lq_full_search);
      store_errors <= store_errors + longint'(evt_store_error);

      // Error cycles back to back, on the event and on the response channel
      store_error_before <= evt_store_error != 0;
      if (evt_store_error != 0) store_error_cycles <= store_error_cycles + 1;
      if (evt_store_error != 0 && store_error_before) store_error_runs <= store_error_runs + 1;
      if (int'(evt_store_error) > store_error_peak) store_error_peak <= int'(evt_store_error);
      error_response_before <= cresp_valid && cresp_ready && cresp_error && !cresp_beat &&
          cresp_opcode inside {RESP_PUT_ACK, RESP_UNCACHED_ACK};
      error_opcode_before <= cresp_opcode;
      if (cresp_valid && cresp_ready && cresp_error && !cresp_beat &&
          cresp_opcode inside {RESP_PUT_ACK, RESP_UNCACHED_ACK}) begin
        error_responses <= error_responses + 1;
        if (error_response_before) error_response_pairs <= error_response_pairs + 1;
        if (error_response_before && error_opcode_before != cresp_opcode)
          mixed_error_pairs <= mixed_error_pairs + 1;
      end
      busy_mshr_cycles <= busy_mshr_cycles + longint'(evt_mshr_busy);
      if (int'(evt_mshr_busy) >= MSHR_COUNT - 1) full_mshr_cycles <= full_mshr_cycles + 1;
      if (core.window_open) begin
        window_cycles <= window_cycles + 1;
        window_busy   <= window_busy + longint'(evt_mshr_busy);
        if (int'(evt_mshr_busy) > peak_mshr_busy) peak_mshr_busy <= int'(evt_mshr_busy);
      end
    end

    // Count the registered events against the reset, window and MSHR count of the cycle before
    reset_before <= rst;
    window_was_open <= core.window_open;
    busy_before <= evt_mshr_busy;
    if (!reset_before) begin
      loads_issued <= loads_issued + $countones(evt_load_issue);
      loads_completed <= loads_completed + $countones(evt_load_complete);
      replays <= replays + $countones(evt_load_replay);
      bank_conflicts <= bank_conflicts + $countones(evt_bank_conflict);
      mispredicts <= mispredicts + $countones(evt_way_mispredict);
      if (evt_way_mispredict != 0 && evt_bank_conflict != 0)
        mispredict_conflicts <= mispredict_conflicts + 1;
      dtlb_misses <= dtlb_misses + $countones(evt_dtlb_miss);
      l1_misses <= l1_misses + $countones(evt_l1_miss);
      way_reads <= way_reads + longint'(evt_data_way_reads);
      snoops <= snoops + longint'(evt_snoop);
      if (int'(busy_before) >= MSHR_COUNT - 1)
        misses_while_full <= misses_while_full + $countones(evt_l1_miss);
      if (window_was_open) begin
        window_loads <= window_loads + $countones(evt_load_complete);
        window_reads <= window_reads + longint'(evt_data_way_reads);
        window_replays <= window_replays + $countones(evt_load_replay);
        window_mispredicts <= window_mispredicts + $countones(evt_way_mispredict);
      end
    end
  end

  // Tell the L2 model which MSHRs upgrade a line they still hold in S
  for (genvar entry = 0; entry < MSHR_COUNT; entry++) begin : g_upgrade_held
    always @(negedge clk) begin
      l2.upgrade_held[0][entry] = dut.u_mshr.g_entry[entry].u_entry.busy &&
          dut.u_mshr.g_entry[entry].u_entry.upgrade;
    end
  end

  // Watch Gets and invalidations on the coherence channels
  always @(posedge clk) begin
    logic [PA_WIDTH-1:0] line;
    string message;
    bit granted;

    // Drop every mark in reset, because reset discards every line and store
    if (rst && env != null) begin
      core.written_lines.delete();
      core.undrained_lines.delete();
      fetched_lines.delete();
      get_lines.delete();
    end

    if (!rst && env != null) begin
      // Count Gets to lines fetched before as evictions
      if (creq_valid && creq_ready && creq_opcode inside {REQ_GET_S, REQ_GET_M}) begin
        get_lines[int'(creq_id)] = creq_addr;
        if (fetched_lines.exists(creq_addr)) refetches++;
        fetched_lines[creq_addr] = 1'b1;
      end

      // Check that every PutM carries a line a committed store wrote
      if (creq_valid && creq_ready && creq_opcode == REQ_PUT_M && !creq_beat) begin
        puts_sent++;
        if (!core.written_lines.exists(creq_addr)) begin
          clean_puts++;
          message = $sformatf("PutM for line %h, which no committed store wrote since its grant",
                              creq_addr);
          env.error(message);
        end
      end

      // Clear the mark when the block is granted the line with data
      granted = cresp_valid && cresp_ready && !cresp_error && !cresp_beat;
      granted &= cresp_opcode inside {RESP_DATA_S, RESP_DATA_E, RESP_DATA_M};
      if (granted && get_lines.exists(int'(cresp_id))) begin
        line = get_lines[int'(cresp_id)];
        if (!core.undrained_lines.exists(line)) core.written_lines.delete(line);
      end

      if (creq_valid && creq_ready && creq_opcode inside {REQ_GET_S, REQ_GET_M}) begin
        gets_sent++;
        core.note_miss();
        foreach (env.workload.conflict_lines[i])
        if (env.workload.conflict_lines[i] == creq_addr) conflict_gets++;
      end
      if (snp_valid && snp_ready && core.trace)
        $display(
            "[%0d] snoop %s for %h",
            core.cycle,
            snp_opcode == SNOOP_INVALIDATE ? "invalidate" : "downgrade",
            snp_addr
        );
      if (snp_valid && snp_ready && snp_opcode == SNOOP_INVALIDATE) begin
        invalidations++;
        line = {snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
        if (core.store_commit_cycle.exists(line) && core.cycle - core.store_commit_cycle[line] < 40)
          buffered_invalidations++;
      end
    end
  end

  // Watch the MSHR lines and held acknowledgements
  logic [MSHR_COUNT-1:0] mshr_ack_pending;
  logic [MSHR_COUNT-1:0][LINE_ADDR_WIDTH-1:0] mshr_line;

  for (genvar entry = 0; entry < MSHR_COUNT; entry++) begin : g_mshr_view
    assign mshr_ack_pending[entry] = dut.u_mshr.g_entry[entry].u_entry.ack_pending;
    assign mshr_line[entry] = dut.u_mshr.g_entry[entry].u_entry.line;
  end

  // Count the coherence races that the Murphi models found
  // An overtaken upgrade is an invalidation that reaches a line while its upgrade GetM is open.
  // A repeated writeback answer is a second snoop answered with data from one writeback entry.
  // A held-acknowledgement store is a store-buffer write, from an entry other than the one the
  // grant is held for, to a line whose MSHR still holds its grant acknowledgement. An id reuse
  // is a Get that takes an MSHR id within 16 cycles of that id's acknowledgement, after the
  // acknowledgement had to wait for srsp_ready.
  longint overtaken_upgrades;
  longint writeback_repeats;
  longint held_ack_stores;
  longint stalled_id_reuses;
  bit upgrade_open[logic [PA_WIDTH-1:0]];
  logic [PA_WIDTH-1:0] put_line_of_id[int];
  int put_answers[logic [PA_WIDTH-1:0]];
  bit ack_stalled[int];
  longint ack_cycle[int];
  bit ack_was_stalled[int];

  always @(posedge clk) begin
    logic [PA_WIDTH-1:0] line;
    logic [LINE_ADDR_WIDTH-1:0] written_line;
    int id;
    if (rst || env == null) begin
      upgrade_open.delete();
      put_line_of_id.delete();
      put_answers.delete();
      ack_stalled.delete();
      ack_cycle.delete();
      ack_was_stalled.delete();
    end else begin
      id = int'(creq_id);
      if (creq_valid && creq_ready && creq_opcode == REQ_GET_M) begin
        upgrade_open[creq_addr] = l2.upgrade_held[0][id];
        if (core.trace && l2.upgrade_held[0][id])
          $display("[%0d] upgrade GetM id %0d for %h", core.cycle, id, creq_addr);
      end
      if (creq_valid && creq_ready && creq_opcode inside {REQ_GET_S, REQ_GET_M} && ack_cycle.exists(
              id
          ) && ack_was_stalled[id] && cycle - ack_cycle[id] <= 16)
        stalled_id_reuses++;
      if (creq_valid && creq_ready && creq_opcode == REQ_PUT_M && !creq_beat) begin
        put_line_of_id[id] = creq_addr;
        put_answers[creq_addr] = 0;
      end
      if (cresp_valid && cresp_ready && !cresp_beat && get_lines.exists(
              int'(cresp_id)
          ) && cresp_opcode inside {RESP_DATA_S, RESP_DATA_E, RESP_DATA_M, RESP_UPGRADE}) begin
        if (core.trace && upgrade_open.exists(get_lines[int'(cresp_id)]))
          $display(
              "[%0d] grant %s id %0d for %h",
              core.cycle,
              cresp_opcode == RESP_UPGRADE ? "without data" : "with data",
              cresp_id,
              get_lines[int'(cresp_id)]
          );
        upgrade_open.delete(get_lines[int'(cresp_id)]);
      end
      if (cresp_valid && cresp_ready && cresp_opcode == RESP_PUT_ACK && put_line_of_id.exists(
              int'(cresp_id)
          )) begin
        put_answers.delete(put_line_of_id[int'(cresp_id)]);
        put_line_of_id.delete(int'(cresp_id));
      end

      line = {snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
      if (snp_valid && snp_ready && snp_opcode == SNOOP_INVALIDATE && upgrade_open.exists(
              line
          ) && upgrade_open[line]) begin
        if (core.trace)
          $display("[%0d] invalidation overtakes the upgrade of %h", core.cycle, line);
        overtaken_upgrades++;
        upgrade_open[line] = 1'b0;
      end

      line = {srsp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
      if (srsp_valid && srsp_ready && srsp_opcode == SRESP_ACK_DATA && !srsp_beat &&
          put_answers.exists(
              line
          )) begin
        put_answers[line]++;
        if (put_answers[line] == 2) writeback_repeats++;
      end

      id = int'(srsp_id);
      if (srsp_valid && srsp_opcode == SRESP_GRANT_ACK) begin
        if (!srsp_ready) ack_stalled[id] = 1'b1;
        else begin
          ack_cycle[id] = cycle;
          ack_was_stalled[id] = ack_stalled.exists(id) && ack_stalled[id];
          ack_stalled[id] = 1'b0;
        end
      end

      if ((dut.u_sq.u_sb.u_drain.write_fire || dut.u_sq.u_sb.u_drain.merge_fire) &&
          !dut.u_sq.u_sb.u_entries.entry_granted[dut.u_sq.u_sb.request_index]) begin
        written_line = dut.u_sq.u_sb.entry_line[dut.u_sq.u_sb.request_index];
        for (int entry = 0; entry < MSHR_COUNT; entry++) begin
          if (mshr_ack_pending[entry] && mshr_line[entry] == written_line) held_ack_stores++;
        end
      end
    end
  end

  // Watch the walks and the MSHR hand-overs
  logic [VPN_WIDTH-1:0] walk_vpn[DTLB_MISSES];
  longint handovers;
  longint alias_handovers;

  always @(posedge clk) begin
    if (!rst && env != null) begin
      if (ptw_req_valid && ptw_req_ready) begin
        walk_vpn[ptw_req_id] <= ptw_req_vpn;
        core.note_walk(ptw_req_vpn, 1'b0);
      end
      if (ptw_resp_valid && (ptw_resp_page_fault || ptw_resp_access_fault))
        core.note_walk(walk_vpn[ptw_resp_id], 1'b1);

      // A load taken by a freed MSHR, with the other alias set selected
      if (dut.u_lq.u_handover.offer_valid && dut.u_lq.u_handover.accept) begin
        handovers <= handovers + 1;
        if (dut.u_lq.u_handover.entry_alias_flip[dut.u_lq.u_handover.offer_index])
          alias_handovers <= alias_handovers + 1;
      end
    end
  end

  function automatic knobs_t read_knobs();
    knobs_t knobs;
    knobs = '{test: "load_random", default: 0};
    knobs.seed = 1;
    knobs.ops = 400;
    knobs.mode = 1;
    knobs.priv = 1;
    knobs.load_pct = 100;
    knobs.lines = 24;
    knobs.issue_delay = 6;
    knobs.data_delay = 6;
    knobs.dispatch_pct = 70;
    knobs.width = 3;
    knobs.ptw_ready_pct = 100;
    knobs.sfence_ready_pct = 100;
    knobs.ptw_latency_min = 2;
    knobs.ptw_latency_max = 12;
    knobs.sfence_delay_min = 1;
    knobs.sfence_delay_max = 8;
    knobs.l2_latency = 20;
    knobs.max_cycles = 200000;
    knobs.rounds = 12;
    void'($value$plusargs("test=%s", knobs.test));
    void'($value$plusargs("seed=%d", knobs.seed));
    void'($value$plusargs("ops=%d", knobs.ops));
    void'($value$plusargs("mode=%d", knobs.mode));
    void'($value$plusargs("priv=%d", knobs.priv));
    void'($value$plusargs("sum=%d", knobs.sum));
    void'($value$plusargs("mxr=%d", knobs.mxr));
    void'($value$plusargs("store_pct=%d", knobs.store_pct));
    void'($value$plusargs("fence_pct=%d", knobs.fence_pct));
    void'($value$plusargs("sfence_pct=%d", knobs.sfence_pct));
    void'($value$plusargs("fault_pct=%d", knobs.fault_pct));
    void'($value$plusargs("misalign_pct=%d", knobs.misalign_pct));
    void'($value$plusargs("lines=%d", knobs.lines));
    void'($value$plusargs("set_focus=%d", knobs.set_focus));
    void'($value$plusargs("flush_rate=%d", knobs.flush_rate));
    void'($value$plusargs("issue_delay=%d", knobs.issue_delay));
    void'($value$plusargs("data_delay=%d", knobs.data_delay));
    void'($value$plusargs("dispatch_pct=%d", knobs.dispatch_pct));
    void'($value$plusargs("width=%d", knobs.width));
    void'($value$plusargs("rob_gap=%d", knobs.rob_gap));
    void'($value$plusargs("ptw_ready_pct=%d", knobs.ptw_ready_pct));
    void'($value$plusargs("sfence_ready_pct=%d", knobs.sfence_ready_pct));
    void'($value$plusargs("ptw_latency_min=%d", knobs.ptw_latency_min));
    void'($value$plusargs("ptw_latency_max=%d", knobs.ptw_latency_max));
    void'($value$plusargs("ptw_in_order=%d", knobs.ptw_in_order));
    void'($value$plusargs("sfence_delay_min=%d", knobs.sfence_delay_min));
    void'($value$plusargs("sfence_delay_max=%d", knobs.sfence_delay_max));
    void'($value$plusargs("creq_ready_pct=%d", knobs.creq_ready_pct));
    void'($value$plusargs("resp_gap_pct=%d", knobs.resp_gap_pct));
    void'($value$plusargs("resp_batch=%d", knobs.resp_batch));
    void'($value$plusargs("srsp_stall_pct=%d", knobs.srsp_stall_pct));
    void'($value$plusargs("snoop_gap_pct=%d", knobs.snoop_gap_pct));
    void'($value$plusargs("agent_rate=%d", knobs.agent_rate));
    void'($value$plusargs("l2_latency=%d", knobs.l2_latency));
    void'($value$plusargs("reset_at=%d", knobs.reset_at));
    void'($value$plusargs("reset_count=%d", knobs.reset_count));
    void'($value$plusargs("max_cycles=%d", knobs.max_cycles));
    void'($value$plusargs("waypred_off=%d", knobs.waypred_off));
    void'($value$plusargs("distance=%d", knobs.distance));
    void'($value$plusargs("pipe=%d", knobs.pipe));
    void'($value$plusargs("data_ready=%d", knobs.data_ready));
    void'($value$plusargs("rounds=%d", knobs.rounds));
    void'($value$plusargs("miss_flush=%d", knobs.miss_flush));
    void'($value$plusargs("violation_flush=%d", knobs.violation_flush));
    void'($value$plusargs("full_issue=%d", knobs.full_issue));
    void'($value$plusargs("drain_check=%d", knobs.drain_check));
    void'($value$plusargs("put_error_pct=%d", knobs.put_error_pct));
    void'($value$plusargs("upgrade_pct=%d", knobs.upgrade_pct));
    void'($value$plusargs("agent_write_pct=%d", knobs.agent_write_pct));
    void'($value$plusargs("agent_put_pct=%d", knobs.agent_put_pct));
    void'($value$plusargs("min_overtaken=%d", knobs.min_overtaken));
    void'($value$plusargs("min_wb_repeat=%d", knobs.min_wb_repeat));
    void'($value$plusargs("min_held_store=%d", knobs.min_held_store));
    void'($value$plusargs("min_id_reuse=%d", knobs.min_id_reuse));
    void'($value$plusargs("min_error_pairs=%d", knobs.min_error_pairs));
    void'($value$plusargs("fault_flush=%d", knobs.fault_flush));
    void'($value$plusargs("warm_ops=%d", knobs.warm_ops));
    void'($value$plusargs("warm_slow=%d", knobs.warm_slow));
    void'($value$plusargs("resident_base_mib=%d", knobs.resident_base_mib));
    void'($value$plusargs("resident_regions=%d", knobs.resident_regions));
    knobs.mshrs = MSHR_COUNT;
    knobs.lq_entries = LQ_ENTRIES;
    knobs.sq_entries = SQ_ENTRIES;
    if (knobs.creq_ready_pct == 0) knobs.creq_ready_pct = 100;
    return knobs;
  endfunction

  // Copy the reference memory into the L2 for every line a workload can touch
  task automatic load_l2_memory();
    logic [2*BEAT_WIDTH-1:0] line_data;
    foreach (env.workload.touched_lines[i]) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        line_data[8*b+:8] = env.reference.read_byte(env.workload.touched_lines[i] + PA_WIDTH'(b));
      end
      l2.backdoor_write_line(env.workload.touched_lines[i][PA_WIDTH-1:LINE_OFFSET_WIDTH],
                             line_data);
    end
  endtask

  task automatic reset_cycles(int count);
    @(posedge clk);
    rst <= 1'b1;
    repeat (count) @(posedge clk);
    load_l2_memory();
    rst <= 1'b0;
  endtask

  function automatic bit l2_quiet();
    return l2.ack_pending[0] == '0 && l2.pending[0].size() == 0 && l2.responses[0].size() == 0 &&
        l2.snoops[0].size() == 0 && l2.snooped[0].size() == 0 && l2.get_open.size() == 0;
  endfunction

  task automatic wait_quiet(output int waited);
    int quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 100 && waited < 4000) begin
      @(posedge clk);
      waited++;
      if (evt_mshr_busy == 0 && l2_quiet() && l2.agent_requests.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  // Stop the other agent, then wait for the MSHRs and the L2 to empty for a while
  task automatic check_drained();
    int waited;
    logic [2*BEAT_WIDTH-1:0] line_data;
    int mismatches;
    l2.agent_per_mille = 0;
    wait_quiet(waited);
    $display("[%0d] drain took %0d cycles", cycle, waited);

    // Take every stored line back with an invalidation and compare the L2 memory
    if (env.workload.store_lines.size() > 0) begin
      foreach (env.workload.store_lines[i])
      l2.agent_request(env.workload.store_lines[i][PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b1);
      wait_quiet(waited);
      mismatches = 0;
      foreach (env.workload.store_lines[i]) begin
        line_data =
            l2.backdoor_read_line(env.workload.store_lines[i][PA_WIDTH-1:LINE_OFFSET_WIDTH]);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (line_data[8*b+:8] != env.reference.read_byte(
                  env.workload.store_lines[i] + PA_WIDTH'(b)
              )) begin
            mismatches++;
            if (mismatches <= 4)
              env.error($sformatf(
                        "final memory at %h is %h, expected %h",
                        env.workload.store_lines[i] + PA_WIDTH'(b),
                        line_data[8*b+:8],
                        env.reference.read_byte(
                            env.workload.store_lines[i] + PA_WIDTH'(b)
                        )
                        ));
          end
        end
      end
      $display("[%0d] final memory of %0d stored lines compared, %0d bytes differ", cycle,
               env.workload.store_lines.size(), mismatches);
    end
    if (evt_mshr_busy != 0)
      env.error($sformatf("%0d MSHRs still busy after the drain", evt_mshr_busy));
    if (l2.ack_pending[0] != '0)
      env.error($sformatf("grants not acknowledged at the end: ids %h", l2.ack_pending[0]));
    if (l2.pending[0].size() != 0 || l2.responses[0].size() != 0 || l2.snoops[0].size() != 0 ||
        l2.snooped[0].size() != 0)
      env.error($sformatf(
                "the L2 still holds %0d requests, %0d responses and %0d snoops for the block",
                l2.pending[0].size(),
                l2.responses[0].size(),
                l2.snoops[0].size() + l2.snooped[0].size()
                ));
    if (l2.get_open.size() != 0)
      env.error($sformatf("%0d Gets still open in the L2", l2.get_open.size()));
  endtask

  // Read the program's data region back with snoops and compare it with the trace's final memory
  task automatic check_program_memory();
    flg_tb_program_pkg::flg_program_trace trace;
    logic [2*BEAT_WIDTH-1:0] held;
    int waited;
    int mismatches;
    trace = flg_tb_program_pkg::program_trace;
    if (trace == null || !trace.loaded) return;
    env.cycle = cycle;
    l2.agent_per_mille = 0;
    foreach (trace.final_lines[line]) l2.agent_request(line[PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b0);
    wait_quiet(waited);
    if (l2.agent_requests.size() != 0 || !l2_quiet())
      env.error($sformatf("the read-back of the data region did not finish in %0d cycles", waited));
    mismatches = 0;
    foreach (trace.final_lines[line]) begin
      held = l2.backdoor_read_line(line[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (held[8*b+:8] != trace.final_lines[line][8*b+:8]) begin
          mismatches++;
          if (mismatches <= 4)
            env.error($sformatf(
                      "final memory at %h is %h, the trace has %h",
                      line + PA_WIDTH'(b),
                      held[8*b+:8],
                      trace.final_lines[line][8*b+:8]
                      ));
        end
      end
    end
    env.cycle = cycle;
    $display("[%0d] program final memory: %0d lines read back in %0d cycles, %0d bytes differ",
             cycle, trace.final_lines.size(), waited, mismatches);
  endtask

  // Fence drain checks
  typedef struct {
    logic [PA_WIDTH-1:0] line;
    logic [LINE_BYTES*8-1:0] expected;
    longint fence_cycle;
  } fence_check_t;
  fence_check_t fence_checks[$];
  int fence_rounds = 0;
  int fence_busy_rounds = 0;
  int fence_controls = 0;
  int fence_lines_checked = 0;
  int fence_mismatches = 0;

  always @(posedge clk) begin
    int slot;
    prog_op_t op;
    fence_check_t check;
    longint last_commit;
    logic [LINE_BYTES*8-1:0] held;
    if (rst) fence_checks.delete();
    else if (env != null && env.knobs.test inside {"fence_drain", "sb_drain_race"}) begin

      // Snoop every line an older committed store wrote when a draining fence completes
      if (st_done_valid) begin
        slot = core.find_rob(st_done_rob_id);
        if (slot >= 0 && core.rob[slot].op.kind == KIND_FENCE) begin
          op = core.rob[slot].op;
          if ((op.pred[0] || op.pred[2]) && (op.succ[1] || op.succ[3])) begin
            fence_rounds++;
            last_commit = -1;
            foreach (core.undrained_lines[line]) begin
              check.line = line;
              for (int b = 0; b < LINE_BYTES; b++)
              check.expected[8*b+:8] = env.reference.read_byte(line + PA_WIDTH'(b));
              check.fence_cycle = core.cycle;
              fence_checks.push_back(check);
              l2.agent_request(line[PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b0);
              if (core.store_commit_cycle.exists(
                      line
                  ) && core.store_commit_cycle[line] > last_commit)
                last_commit = core.store_commit_cycle[line];
            end
            if (last_commit >= 0 && last_commit >= core.rob[slot].dispatch_cycle)
              fence_busy_rounds++;
            $display(
                {"[%0d] fence pred %b succ %b done %0d cycles after the last older store commit, ",
                 "%0d lines snooped"}, core.cycle, op.pred, op.succ,
                  last_commit >= 0 ? core.cycle - last_commit : -1, core.undrained_lines.size());
          end else begin
            fence_controls++;
            $display("[%0d] fence pred %b succ %b done with %0d lines possibly still buffered",
                     core.cycle, op.pred, op.succ, core.undrained_lines.size());
          end
        end
      end

      // Compare each snooped line with the reference once the agent read has finished
      while (fence_checks.size() > 0 && l2.agent_requests.size() == 0 && !l2.line_txn.exists(
          fence_checks[0].line[PA_WIDTH-1:LINE_OFFSET_WIDTH]
      )) begin
        check = fence_checks.pop_front();
        held  = l2.backdoor_read_line(check.line[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
        fence_lines_checked++;
        if (held != check.expected) begin
          fence_mismatches++;
          env.error($sformatf(
                    "line %h after the fence of cycle %0d holds %h in the L2, expected %h",
                    check.line,
                    check.fence_cycle,
                    held,
                    check.expected
                    ));
        end
      end
    end
  end

  function automatic string per_load(longint count, longint loads);
    return loads > 0 ? $sformatf("%0.3f", real'(count) / real'(loads)) : "not measured";
  endfunction

  // Check that the directed scenario ran, then print figures and check them against their targets
  function automatic void print_figures();
    string test;
    test = env.knobs.test;
    if (test == "mshr_handover") begin
      $display("mshr: %0d cycles with the load MSHRs full, %0d misses in them", full_mshr_cycles,
               misses_while_full);
      if (full_mshr_cycles == 0 || misses_while_full == 0)
        env.error("the MSHRs never filled under misses, so the scenario was not exercised");
    end
    if (test == "alias_handover") begin
      $display("mshr: %0d hand-overs, %0d of a load with its alias flip set", handovers,
               alias_handovers);
      $display("mshr: %0d cycles with the load MSHRs full, %0d misses in them", full_mshr_cycles,
               misses_while_full);
      if (alias_handovers == 0)
        env.error(
            "no hand-over took a load with its alias flip set, so the scenario was not exercised");
    end
    if (test == "sb_snoop") begin
      $display("snoops: %0d invalidations, %0d within 40 cycles of a store to the line",
               invalidations, buffered_invalidations);
      $display("fills: %0d Gets, %0d for conflicting lines of the store sets", gets_sent,
               conflict_gets);
      if (buffered_invalidations < 10)
        env.error(
            "too few invalidations met recently stored lines, so the scenario was not exercised");
      if (conflict_gets < 10)
        env.error("too few conflicting fills, so the scenario was not exercised");
    end
    if (test == "fence_drain") begin
      $display("fences: %0d draining, %0d with a store committed after dispatch, %0d w,w controls",
               fence_rounds, fence_busy_rounds, fence_controls);
      $display("fences: %0d lines compared after a snoop, %0d differ, %0d still waiting",
               fence_lines_checked, fence_mismatches, fence_checks.size());
      if (fence_busy_rounds < 10)
        env.error({
                  "fewer than 10 fences met a store still being drained, ",
                  "so the scenario was not exercised"
                  });
      if (fence_checks.size() > 0) env.error("some snooped lines were never compared");
    end
    if (test == "mispredict_bank") begin
      $display("events: %0d cycles with a way mispredict and a bank conflict",
               mispredict_conflicts);
      if (mispredict_conflicts < longint'(env.knobs.rounds / 4))
        env.error(
            "too few way mispredicts met a bank conflict in one cycle, so the scenario was not exercised");
    end
    if (test == "way_reads" && loads_completed == 0) env.error("no load completed");
    if (test inside {"resident", "streaming", "store_streaming", "slow_producer"} &&
        window_cycles == 0)
      env.error("the timed part never ran");
    case (test)
      "way_reads": begin
        $display(
            "TARGET data-way reads per load, directed sizes and resident mix: %s (target at most 1.15)",
            per_load(way_reads, loads_completed));
        if (way_reads * 100 > loads_completed * 115)
          env.error($sformatf(
                    "%0d data-way reads for %0d loads, more than the target of 1.15 per load",
                    way_reads,
                    loads_completed
                    ));
      end
      "resident": begin
        string warm_up;
        string layout;
        warm_up = $sformatf("the first %0d operations of the mix", env.knobs.warm_ops);
        if (env.knobs.warm_slow != 0)
          warm_up = $sformatf(
              "one load of each line, then %0d operations of the mix", env.knobs.warm_ops
          );
        layout = "in whole data pages";
        if (env.knobs.resident_base_mib > 0)
          layout = $sformatf(
              "packed from %0d MiB, line i moved up by (i mod %0d) MiB",
              env.knobs.resident_base_mib,
              env.knobs.resident_regions > 0 ? env.knobs.resident_regions : 1
          );
        $display(
            "resident: %0d lines (%0d KiB) %s, warmed by %s, %0d timed operations, 8-byte loads, an 8-byte store every fifth operation, %0d dispatches a cycle, commits of up to three loads and three stores a cycle, %s",
            env.knobs.lines, env.knobs.lines / 16, layout, warm_up, env.knobs.ops, env.knobs.width,
            env.knobs.full_issue != 0 ? "oldest ready load first" : "random ready load first");
        $display(
            "TARGET loads per cycle, L1-resident trace of %0d KiB: %s over %0d cycles, dispatch held by a full SQ in %0d, issue ready low in %0d and no load offered in %0d pipe cycles (target at least 1.8)",
            env.knobs.lines / 16, per_load(window_loads, window_cycles), window_cycles,
            core.window_sq_full, core.window_ready_low, core.window_no_load);
        $display(
            "TARGET way mispredicts per load, L1-resident trace: %s, %0d for %0d loads (no separate target)",
            per_load(window_mispredicts, window_loads), window_mispredicts, window_loads);
        $display("TARGET data-way reads per load, L1-resident trace: %s (target at most 1.15)",
                 per_load(window_reads, window_loads));
        if (window_loads * 10 < window_cycles * 18)
          env.error($sformatf(
                    "%0d loads in %0d cycles, fewer than the target of 1.8 per cycle",
                    window_loads,
                    window_cycles
                    ));
        if (window_reads * 100 > window_loads * 115)
          env.error($sformatf(
                    "%0d data-way reads for %0d loads, more than the target of 1.15 per load",
                    window_reads,
                    window_loads
                    ));

        // Check the timed part ran without mispredicts or SQ stalls
        if (window_mispredicts != 0)
          env.error(
              $sformatf(
              "%0d way mispredicts in the timed part of the L1-resident trace", window_mispredicts
              ));
        if (core.window_sq_full != 0)
          env.error($sformatf(
                    "dispatch held by a full SQ in %0d cycles of the timed part of the L1-resident trace",
                    core.window_sq_full
                    ));
      end
      "streaming": begin
        $display(
            "TARGET misses outstanding, one load per new line, clean victims, L2 latency %0d: %s over %0d cycles, peak %0d (target at least 14)",
            env.knobs.l2_latency, per_load(window_busy, window_cycles), window_cycles,
            peak_mshr_busy);
        if (window_busy < window_cycles * 14)
          env.error($sformatf(
                    "%0d MSHR-cycles over %0d cycles, fewer than the target of 14 misses outstanding",
                    window_busy,
                    window_cycles
                    ));
      end
      "store_streaming": begin
        $display(
            "TARGET store misses outstanding, memset of %0d lines with eight doubleword stores each, L2 latency %0d: %s over %0d cycles, peak %0d (no target, commit passes one store a cycle)",
            env.knobs.ops, env.knobs.l2_latency, per_load(window_busy, window_cycles),
            window_cycles, peak_mshr_busy);
        if (peak_mshr_busy < 2)
          env.error(
              "the store buffer never had two GetMs in flight, so the scenario was not exercised");
      end
      "slow_producer": begin
        $display("TARGET replays per load, slow store data: %s (no target)", per_load(
                 window_replays, window_loads));
        $display("TARGET data-way reads per load, slow store data: %s (target at most 1.15)",
                 per_load(window_reads, window_loads));
        if (window_reads * 100 > window_loads * 115)
          env.error($sformatf(
                    "%0d data-way reads for %0d loads, more than the target of 1.15 per load",
                    window_reads,
                    window_loads
                    ));
      end
      default: ;
    endcase
  endfunction

  `include "flg_tb_coh_top.svh"
  `include "flg_tb_top_sh.svh"
  `include "flg_tb_race_top.svh"
  `include "flg_tb_sweep_top.svh"
  `include "flg_tb_flush_top.svh"
  `include "flg_tb_corner_top.svh"

  function automatic void finish_run(string reason);
    longint clean_evictions;
    core.summarize();
    if (flg_tb_program_pkg::program_trace != null) flg_tb_program_pkg::program_trace.summarize(env);
    print_figures();
    print_singlehart_figures();
    print_corner_figures();
    summarize_coherence();
    summarize_flush_acks();
    $display(
        "events: %0d load passes, %0d completions, %0d replays, %0d bank conflicts, %0d way mispredicts",
        loads_issued, loads_completed, replays, bank_conflicts, mispredicts);
    $display(
        "events: %0d DTLB misses, %0d L1 misses, %0d snoops, %0d full LQ searches, %0d store errors",
        dtlb_misses, l1_misses, snoops, full_searches, store_errors);
    if (loads_completed > 0) begin
      $display("data-way reads per completed load: %0.3f",
               real'(way_reads) / real'(loads_completed));
    end
    $display("l2tlb: %0d requests, %0d answers, %0d stale, %0d across a fence, %0d fences",
             l2tlb.requests, l2tlb.answers, l2tlb.stale_answers, l2tlb.answers_across_fence,
             l2tlb.fences);
    $display("l2: %0d gets, %0d puts, %0d snoops", l2.gets_served, l2.puts_served, l2.snoops_sent);
    $display("evictions: %0d refetched lines, %0d PutMs, %0d PutMs of unwritten lines", refetches,
             puts_sent, clean_puts);
    if (env.workload.expect_evictions) begin
      clean_evictions = refetches - puts_sent;
      if (clean_evictions < 20) env.error($sformatf("only %0d clean evictions", clean_evictions));
      if (puts_sent < 5) env.error($sformatf("only %0d dirty evictions", puts_sent));
    end
    if (l2tlb.errors > 0) env.error($sformatf("%0d L2 TLB port errors", l2tlb.errors));
    if (l2.protocol_errors > 0)
      env.error($sformatf("%0d coherence protocol errors", l2.protocol_errors));
    $display("l2: %0d upgrades without data, %0d PutM errors, %0d GetM errors", l2.upgrades_sent,
             l2.put_errors_sent, l2.getm_errors_sent);
    if (env.knobs.upgrade_pct > 0 && l2.upgrades_sent < 2)
      env.error($sformatf(
                "only %0d upgrades without data, so the knob was not exercised", l2.upgrades_sent));
    if (env.knobs.put_error_pct > 0 && l2.put_errors_sent < 3)
      env.error($sformatf("only %0d PutM errors, so the knob was not exercised", l2.put_errors_sent
                ));

    $display(
        "races: %0d overtaken upgrades, %0d repeated writeback answers, %0d stores to lines with a held acknowledgement, %0d id reuses after a stalled acknowledgement",
        overtaken_upgrades, writeback_repeats, held_ack_stores, stalled_id_reuses);
    if (overtaken_upgrades < longint'(env.knobs.min_overtaken))
      env.error(
          $sformatf(
          "only %0d overtaken upgrades, %0d asked for", overtaken_upgrades, env.knobs.min_overtaken
          ));
    if (writeback_repeats < longint'(env.knobs.min_wb_repeat))
      env.error($sformatf(
                "only %0d repeated writeback answers, %0d asked for",
                writeback_repeats,
                env.knobs.min_wb_repeat
                ));
    if (held_ack_stores < longint'(env.knobs.min_held_store))
      env.error($sformatf(
                "only %0d stores to lines with a held acknowledgement, %0d asked for",
                held_ack_stores,
                env.knobs.min_held_store
                ));
    if (stalled_id_reuses < longint'(env.knobs.min_id_reuse))
      env.error($sformatf(
                "only %0d id reuses after a stalled acknowledgement, %0d asked for",
                stalled_id_reuses,
                env.knobs.min_id_reuse
                ));

    if (store_errors > 0 || env.knobs.min_error_pairs > 0)
      $display(
          "store errors: %0d counted in %0d cycles, %0d of them right after another, at most %0d in one cycle; %0d PutM and uncached write errors answered, %0d right after another, %0d of those after the other kind",
          store_errors,
          store_error_cycles,
          store_error_runs,
          store_error_peak,
          error_responses,
          error_response_pairs,
          mixed_error_pairs
      );
    if (mixed_error_pairs < longint'(env.knobs.min_error_pairs))
      env.error($sformatf(
                "only %0d PutM and uncached write errors came right after one of the other kind, %0d asked for",
                mixed_error_pairs,
                env.knobs.min_error_pairs
                ));

    // Every PutM, store GetM or uncached write that met an error is reported once, unless a
    // reset dropped it. An atomic's GetM error faults the atomic and is no store error.
    if (env.knobs.reset_count == 0 && store_errors != longint'(
            l2.put_errors_sent + l2.getm_errors_sent + l2.uncached_write_errors_sent
        ) - atomic_getm_errors)
      env.error($sformatf(
                "%0d store error events for %0d PutM, %0d store GetM and %0d uncached write errors",
                store_errors,
                l2.put_errors_sent,
                longint'(l2.getm_errors_sent) - atomic_getm_errors,
                l2.uncached_write_errors_sent
                ));
    // Allow at most one full LQ search per accepted snoop
    if (full_searches > snoops)
      env.error($sformatf(
                "%0d full LQ searches counted for %0d accepted snoops", full_searches, snoops));
    if (env.workload.expect_miss_across && l2tlb.answers_across_fence == 0) begin
      env.error(
          "no L2 TLB answer was outstanding across a fence, so the scenario was not exercised");
    end
    if (env.workload.expect_stale_answer && l2tlb.stale_answers == 0) begin
      env.error("the L2 TLB never gave a stale answer, so the scenario was not exercised");
    end
    env.cycle = cycle;
    if (reason != "") env.error(reason);
    if (env.errors == 0) $display("RESULT PASS %s after %0d cycles", env.knobs.test, cycle);
    else
      $display(
          "RESULT FAIL %s with %0d errors after %0d cycles", env.knobs.test, env.errors, cycle
      );
    $finish;
  endfunction

  // Run one test
  initial begin
    knobs_t knobs;
    longint idle_since;
    int last_committed;
    knobs = read_knobs();
    void'($urandom(knobs.seed));
    $display("test %s seed %0d, LQ %0d SQ %0d MSHR %0d ways %0d", knobs.test, knobs.seed,
             LQ_ENTRIES, SQ_ENTRIES, MSHR_COUNT, L1_WAYS);
    env = new(knobs);
    if (knobs.test == "program") begin
      flg_tb_program_pkg::program_trace = new();
      if (flg_tb_program_pkg::program_trace.load(env)) flg_tb_program_pkg::program_trace.apply(env);
    end
    $display("workload of %0d operations over %0d lines", env.workload.ops.size(),
             env.workload.touched_lines.size());

    // Configure the models
    l2tlb.bind_tables(env.tables);
    l2tlb.ready_pct = knobs.ptw_ready_pct;
    l2tlb.sfence_ready_pct = knobs.sfence_ready_pct;
    l2tlb.latency_min = knobs.ptw_latency_min;
    l2tlb.latency_max = knobs.ptw_latency_max;
    l2tlb.in_order = knobs.ptw_in_order != 0;
    l2tlb.sfence_delay_min = knobs.sfence_delay_min;
    l2tlb.sfence_delay_max = knobs.sfence_delay_max;
    l2.latency = knobs.l2_latency;
    l2.creq_stall_percent = 100 - knobs.creq_ready_pct;
    l2.resp_gap_percent = knobs.resp_gap_pct;
    l2.resp_batch = knobs.resp_batch;
    l2.snoop_gap_percent = knobs.snoop_gap_pct;

    // Other-agent traffic changes no byte, so memory stays what the reference model holds
    l2.agent_per_mille = knobs.agent_rate;
    l2.agent_write_percent = 0;
    l2.agent_target = 0;
    l2.agent_base = DATA_BASE;
    l2.agent_lines = DATA_PAGES * 64;
    if (knobs.agent_write_pct > 0) begin
      l2.agent_write_percent  = knobs.agent_write_pct;
      l2.agent_change_percent = 0;
    end
    if (env.workload.agent_lines > 0) begin
      l2.agent_write_percent = knobs.agent_write_pct > 0 ? knobs.agent_write_pct : 70;
      l2.agent_change_percent = 0;
      l2.agent_target = 0;
      l2.agent_base = env.workload.agent_base;
      l2.agent_lines = env.workload.agent_lines;
    end
    l2.error_base = env.reference.error_base;
    l2.error_limit = env.reference.error_limit;
    l2.put_error_percent = knobs.put_error_pct;
    l2.upgrade_percent = knobs.upgrade_pct;
    l2.agent_put_percent = knobs.agent_put_pct;
    configure_coherence();

    // Keep every byte of a directed invalidation too, so memory stays what the reference model holds
    if (knobs.test inside {"inval_window", "flush_race", "sb_drain_race", "lq_sweep", "sq_sweep",
                           "fence_expose", "epoch_error"})
      l2.agent_change_percent = 0;
    load_l2_memory();

    reset_cycles(6);

    // Prime the L2 TLB after its reset, which empties it
    foreach (env.workload.prime_vpns[i])
    l2tlb.prime(env.workload.prime_vpns[i][63:12], env.workload.ctx.asid);

    // Reset again in the middle of traffic
    fork
      begin
        for (int i = 0; i < knobs.reset_count; i++) begin
          repeat (knobs.reset_at + urange(0, knobs.reset_at)) @(posedge clk);
          if (finished) break;
          $display("[%0d] reset in mid-traffic", cycle);
          reset_cycles(urange(1, 5));
        end
      end
    join_none

    // Watchdogs
    idle_since = 0;
    last_committed = 0;
    forever begin
      @(posedge clk);
      if (finished) begin
        repeat (40) @(posedge clk);
        if (wb_valid != 0 || st_done_valid || flush_req_valid)
          env.error("output activity after the workload ended");
        if (knobs.drain_check != 0) check_drained();
        if (knobs.test == "program") check_program_memory();
        finish_run("");
      end
      if (core.committed_ops != last_committed) begin
        last_committed = core.committed_ops;
        idle_since = cycle;
      end
      if (cycle > longint'(knobs.max_cycles)) finish_run("watchdog: cycle limit reached");
      if (cycle - idle_since > 10000) begin
        if (core.rob.size() > 0)
          $display("oldest in flight: %s done %0d", core.describe(0), core.rob[0].done);
        finish_run("watchdog: nothing committed for 10000 cycles");
      end
    end
  end

endmodule

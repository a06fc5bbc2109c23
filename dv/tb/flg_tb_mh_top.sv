// Multi-hart testbench harness

module flg_tb_mh_top
  import flg_pkg::*;
  import flg_tb_pkg::*;
  import flg_tb_mh_pkg::*;
#(
    parameter int NUM_HARTS  = 4,
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int MSHR_COUNT = 16,
    parameter int L1_WAYS    = 8
);

  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqIndexWidth = $clog2(SQ_ENTRIES);
  localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1);
  localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1);
  localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1);
  localparam int AtomicHoldLimit = 8;
  localparam int SbEntries = 16;
  localparam int ProgressLimit = 2000;

  // Figures of the contention bound: grant beats, the grant window, the extra snoop wait on the line
  // of an atomic beyond the lock-out window, and a slack for the final fence and the start
  localparam int GrantBeats = 2;
  localparam int GrantWindow = 64;
  localparam int AtomicSnoopExtra = 24;
  localparam int ContentionSlack = 256;
  localparam int AtomicWord = 1;

  // Set by a litmus test that checks the snoop wait of atomics
  bit check_snoop_bound;

  logic clk;
  logic rst;
  longint cycle;
  bit setup_done;

  // Knobs of a multi-hart run
  typedef struct {
    string test;
    string case_file;
    int seed;
    int harts;
    int iterations;
    int ops;
    int lines;
    int rounds;
    int issue_delay;
    int l2_latency_min;
    int l2_latency_max;
    int creq_ready_pct;
    int resp_gap_pct;
    int snoop_gap_pct;
    int srsp_stall_pct;
    int ptw_latency_max;
    int store_pct;
    int fence_pct;
    int atomic_pct;
    int max_cycles;
    string contention;
    int atomic_ops;
    int min_handovers;
    int grant_self_test;
    int dirty_check;
  } mh_knobs_t;

  mh_knobs_t                                         knobs;

  // Coherence channels of every hart, as the L2 model takes them
  logic      [NUM_HARTS-1:0]                         l2_rst;
  logic      [NUM_HARTS-1:0]                         l2_creq_valid;
  logic      [NUM_HARTS-1:0]                         l2_creq_ready;
  logic      [NUM_HARTS-1:0][  REQ_OPCODE_WIDTH-1:0] l2_creq_opcode;
  logic      [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] l2_creq_id;
  logic      [NUM_HARTS-1:0][          PA_WIDTH-1:0] l2_creq_addr;
  logic      [NUM_HARTS-1:0]                         l2_creq_beat;
  logic      [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] l2_creq_data;
  logic      [NUM_HARTS-1:0][        BEAT_BYTES-1:0] l2_creq_mask;
  logic      [NUM_HARTS-1:0]                         l2_cresp_valid;
  logic      [NUM_HARTS-1:0]                         l2_cresp_ready;
  logic      [NUM_HARTS-1:0][ RESP_OPCODE_WIDTH-1:0] l2_cresp_opcode;
  logic      [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] l2_cresp_id;
  logic      [NUM_HARTS-1:0]                         l2_cresp_beat;
  logic      [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] l2_cresp_data;
  logic      [NUM_HARTS-1:0]                         l2_cresp_error;
  logic      [NUM_HARTS-1:0]                         l2_snp_valid;
  logic      [NUM_HARTS-1:0]                         l2_snp_ready;
  logic      [NUM_HARTS-1:0][SNOOP_OPCODE_WIDTH-1:0] l2_snp_opcode;
  logic      [NUM_HARTS-1:0][          PA_WIDTH-1:0] l2_snp_addr;
  logic      [NUM_HARTS-1:0]                         l2_srsp_valid;
  logic      [NUM_HARTS-1:0]                         l2_srsp_ready;
  logic      [NUM_HARTS-1:0][SRESP_OPCODE_WIDTH-1:0] l2_srsp_opcode;
  logic      [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] l2_srsp_id;
  logic      [NUM_HARTS-1:0][          PA_WIDTH-1:0] l2_srsp_addr;
  logic      [NUM_HARTS-1:0]                         l2_srsp_beat;
  logic      [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] l2_srsp_data;

  // Snoop channel figures per hart
  int                                                snoop_accept_worst[NUM_HARTS];
  int                                                snoop_answer_worst[NUM_HARTS];
  int                                                atomic_snoop_worst[NUM_HARTS];
  int                                                atomic_snoops     [NUM_HARTS];
  int                                                snoops_seen       [NUM_HARTS];
  int                                                l2tlb_errors      [NUM_HARTS];

  // GetM grants and requests of hart 0, for the ordering checks of directed tests
  longint                                            grant_cycle       [logic       [PA_WIDTH-1:0]];
  longint                                            get_m_cycle       [logic       [PA_WIDTH-1:0]];
  int                                                puts_of_hart0     [logic       [PA_WIDTH-1:0]];

  assign l2_rst = {NUM_HARTS{rst}};

  // Grants in E or M and snoops of hart 0 by line, each in cycle order
  longint owned_grants[logic [PA_WIDTH-1:0]][$];
  longint snoops_of_hart0[logic [PA_WIDTH-1:0]][$];

  // Grants of the contended line to every hart and the line each hart gave up, in cycle order
  typedef struct {
    longint cycle;
    logic [2*BEAT_WIDTH-1:0] data;
  } line_take_t;
  bit contended_watch;
  logic [PA_WIDTH-1:0] contended_line;
  longint contended_grants[NUM_HARTS][$];
  int contended_ack_delays[NUM_HARTS][$];
  line_take_t contended_takes[NUM_HARTS][$];
  int contended_place[MAX_HARTS][logic [XLEN-1:0]];

  for (genvar h = 0; h < NUM_HARTS; h++) begin : hart
    logic                                                dispatch_ready;
    logic [    DISPATCH_WIDTH-1:0]                       dispatch_valid;
    logic [    DISPATCH_WIDTH-1:0][      KIND_WIDTH-1:0] dispatch_kind;
    logic [    DISPATCH_WIDTH-1:0][    ROB_ID_WIDTH-1:0] dispatch_rob_id;
    logic [    DISPATCH_WIDTH-1:0][      DEST_WIDTH-1:0] dispatch_dest;
    logic [    DISPATCH_WIDTH-1:0][      SIZE_WIDTH-1:0] dispatch_size;
    logic [    DISPATCH_WIDTH-1:0]                       dispatch_unsigned;
    logic [    DISPATCH_WIDTH-1:0][    AMO_OP_WIDTH-1:0] dispatch_amo_op;
    logic [    DISPATCH_WIDTH-1:0]                       dispatch_aq;
    logic [    DISPATCH_WIDTH-1:0]                       dispatch_rl;
    logic [    DISPATCH_WIDTH-1:0][ FENCE_SET_WIDTH-1:0] dispatch_fence_pred;
    logic [    DISPATCH_WIDTH-1:0][ FENCE_SET_WIDTH-1:0] dispatch_fence_succ;
    logic [    DISPATCH_WIDTH-1:0]                       dispatch_fence_tso;
    logic [    DISPATCH_WIDTH-1:0][            XLEN-1:0] dispatch_pc;
    logic [        LqIndexWidth:0]                       lq_tail;
    logic [      LqCountWidth-1:0]                       lq_free_count;
    logic [        SqIndexWidth:0]                       sq_tail;
    logic [      SqCountWidth-1:0]                       sq_free_count;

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
    logic                                                srsp_open;
    int                                                  srsp_closed_cycles;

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

    assign dispatch_pc = '0;

    flg_lsu #(
        .LQ_ENTRIES(LQ_ENTRIES),
        .SQ_ENTRIES(SQ_ENTRIES),
        .MSHR_COUNT(MSHR_COUNT),
        .L1_WAYS(L1_WAYS)
    ) dut (
        .*
    );

    flg_tb_mh_core #(
        .HART(h),
        .LQ_ENTRIES(LQ_ENTRIES),
        .SQ_ENTRIES(SQ_ENTRIES)
    ) core (
        .*
    );

    flg_l2tlb_model l2tlb (.*);

    // Join the shared L2, closing the snoop response channel now and then for a bounded time
    assign l2_creq_valid[h] = creq_valid;
    assign creq_ready = l2_creq_ready[h];
    assign l2_creq_opcode[h] = creq_opcode;
    assign l2_creq_id[h] = creq_id;
    assign l2_creq_addr[h] = creq_addr;
    assign l2_creq_beat[h] = creq_beat;
    assign l2_creq_data[h] = creq_data;
    assign l2_creq_mask[h] = creq_mask;
    assign cresp_valid = l2_cresp_valid[h];
    assign l2_cresp_ready[h] = cresp_ready;
    assign cresp_opcode = l2_cresp_opcode[h];
    assign cresp_id = l2_cresp_id[h];
    assign cresp_beat = l2_cresp_beat[h];
    assign cresp_data = l2_cresp_data[h];
    assign cresp_error = l2_cresp_error[h];
    assign snp_valid = l2_snp_valid[h];
    assign l2_snp_ready[h] = snp_ready;
    assign snp_opcode = l2_snp_opcode[h];
    assign snp_addr = l2_snp_addr[h];
    assign l2_srsp_valid[h] = srsp_valid && srsp_open;
    assign srsp_ready = l2_srsp_ready[h] && srsp_open;
    assign l2_srsp_opcode[h] = srsp_opcode;
    assign l2_srsp_id[h] = srsp_id;
    assign l2_srsp_addr[h] = srsp_addr;
    assign l2_srsp_beat[h] = srsp_beat;
    assign l2_srsp_data[h] = srsp_data;

    always @(negedge clk) begin
      if (!setup_done || srsp_closed_cycles >= 8 || !chance(knobs.srsp_stall_pct)) begin
        srsp_open = 1'b1;
        srsp_closed_cycles = 0;
      end else begin
        srsp_open = 1'b0;
        srsp_closed_cycles++;
      end
      l2.srsp_stalled[h] = srsp_valid && !srsp_open;
    end

    // Configure this hart's L2 TLB model
    initial begin
      wait (setup_done);
      l2tlb.bind_tables(env.tables);
      l2tlb.latency_min = 2;
      l2tlb.latency_max = knobs.ptw_latency_max;
      l2tlb.ready_pct   = 80;
    end

    // Measure how long each snoop waits for acceptance and for its answer
    // Snoops to lines that atomics use are counted apart from ordinary ones
    longint snoop_offered;
    longint snoop_taken[$];
    logic [PA_WIDTH-1:0] snoop_line[$];
    always @(posedge clk) begin
      int waited;
      if (rst) begin
        snoop_offered = 0;
        snoop_taken.delete();
        snoop_line.delete();
      end else begin
        if (snp_valid && snoop_offered == 0) snoop_offered = cycle;
        if (snp_valid && snp_ready) begin
          if (int'(cycle - snoop_offered) > snoop_accept_worst[h])
            snoop_accept_worst[h] = int'(cycle - snoop_offered);
          snoop_offered = 0;
          snoop_taken.push_back(cycle);
          snoop_line.push_back({snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}});
          snoops_seen[h]++;
        end
        if (srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat &&
            snoop_taken.size() > 0) begin
          waited = int'(cycle - snoop_taken[0]);
          if (mh != null && mh.atomic_lines.exists(snoop_line[0])) begin
            atomic_snoops[h]++;
            if (waited > atomic_snoop_worst[h]) atomic_snoop_worst[h] = waited;
          end else if (waited > snoop_answer_worst[h]) snoop_answer_worst[h] = waited;
          void'(snoop_taken.pop_front());
          void'(snoop_line.pop_front());
        end
      end
    end

    // Record grants of the contended line, their acknowledgements and the data given up
    logic [PA_WIDTH-1:0] contended_request[int];
    longint contended_grant_end[int];
    logic [BEAT_WIDTH-1:0] contended_low_beat;
    logic [BEAT_WIDTH-1:0] contended_put_beat;
    always @(posedge clk) begin
      if (!rst && contended_watch) begin
        if (creq_valid && creq_ready && (creq_opcode == REQ_GET_M || creq_opcode == REQ_GET_S))
          contended_request[int'(creq_id)] = line_of(creq_addr);
        if (cresp_valid && cresp_ready && !cresp_error && contended_request.exists(
                int'(cresp_id)
            ) && contended_request[int'(cresp_id)] == contended_line &&
                ((cresp_opcode == RESP_DATA_E || cresp_opcode == RESP_DATA_M) && cresp_beat ||
                 cresp_opcode == RESP_UPGRADE)) begin
          contended_grants[h].push_back(cycle);
          contended_grant_end[int'(cresp_id)] = cycle;
        end
        if (srsp_valid && srsp_ready && srsp_opcode == SRESP_GRANT_ACK &&
            contended_grant_end.exists(
                int'(srsp_id)
            )) begin
          contended_ack_delays[h].push_back(int'(cycle - contended_grant_end[int'(srsp_id)]));
          contended_grant_end.delete(int'(srsp_id));
        end
        if (srsp_valid && srsp_ready && srsp_opcode == SRESP_ACK_DATA && line_of(
                srsp_addr
            ) == contended_line) begin
          if (!srsp_beat) contended_low_beat = srsp_data;
          else
            contended_takes[h].push_back('{cycle: cycle, data: {srsp_data, contended_low_beat}});
        end
        if (creq_valid && creq_ready && creq_opcode == REQ_PUT_M && line_of(
                creq_addr
            ) == contended_line) begin
          if (!creq_beat) contended_put_beat = creq_data;
          else
            contended_takes[h].push_back('{cycle: cycle, data: {creq_data, contended_put_beat}});
        end
      end
    end

    // Record GetM traffic of hart 0
    if (h == 0) begin : watch
      logic [PA_WIDTH-1:0] get_line[int];
      always @(posedge clk) begin
        if (!rst && creq_valid && creq_ready) begin
          if (creq_opcode == REQ_GET_M) begin
            get_line[int'(creq_id)] = creq_addr;
            get_m_cycle[creq_addr]  = cycle;
          end
          if (creq_opcode == REQ_GET_S) get_line[int'(creq_id)] = creq_addr;
          if (creq_opcode == REQ_PUT_M && !creq_beat) begin
            puts_of_hart0[creq_addr]++;
            if (mh != null) mh.lost_lines[creq_addr] = 1'b1;
          end
        end
        if (!rst && cresp_valid && cresp_ready && !cresp_beat &&
            cresp_opcode == RESP_DATA_M && get_line.exists(
                int'(cresp_id)
            ))
          grant_cycle[get_line[int'(cresp_id)]] = cycle;
        if (!rst && cresp_valid && cresp_ready && !cresp_beat && get_line.exists(
                int'(cresp_id)
            ) && (cresp_opcode == RESP_DATA_E || cresp_opcode == RESP_DATA_M ||
                  cresp_opcode == RESP_UPGRADE))
          owned_grants[get_line[int'(cresp_id)]].push_back(cycle);
        if (!rst && snp_valid && snp_ready) snoops_of_hart0[line_of(snp_addr)].push_back(cycle);
        if (!rst && snp_valid && snp_ready && mh != null)
          mh.lost_lines[{snp_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}}] = 1'b1;
      end
    end

    always @(posedge clk) l2tlb_errors[h] = l2tlb.errors;

    // Tell the L2 model whether the line of a snoop answer may be dirty. A line counts as written
    // from the dispatch of the hart's first store, SC or AMO to it and never again as clean, which
    // holds because no litmus iteration or coherence round reuses a line of an earlier one.
    bit written_lines[logic [PA_WIDTH-1:0]];
    bit written_vas  [logic [VA_WIDTH-1:0]];
    always @(negedge clk) begin
      if (knobs.dirty_check != 0 && setup_done && mh != null) begin
        foreach (core.rob[i]) begin
          if (core.rob[i].op.is_branch || written_vas.exists(core.rob[i].va)) continue;
          if (!(core.rob[i].op.kind inside {KIND_STORE, KIND_SC, KIND_AMO})) continue;
          written_vas[core.rob[i].va] = 1'b1;
          written_lines[line_of(physical(core.rob[i].va))] = 1'b1;
        end
        l2.line_may_be_written[h] = srsp_valid && written_lines.exists(line_of(srsp_addr));
      end
    end
  end

  flg_l2_model #(
      .NUM_HARTS(NUM_HARTS)
  ) l2 (
      .clk(clk),
      .rst(l2_rst),
      .creq_valid(l2_creq_valid),
      .creq_ready(l2_creq_ready),
      .creq_opcode(l2_creq_opcode),
      .creq_id(l2_creq_id),
      .creq_addr(l2_creq_addr),
      .creq_beat(l2_creq_beat),
      .creq_data(l2_creq_data),
      .creq_mask(l2_creq_mask),
      .cresp_valid(l2_cresp_valid),
      .cresp_ready(l2_cresp_ready),
      .cresp_opcode(l2_cresp_opcode),
      .cresp_id(l2_cresp_id),
      .cresp_beat(l2_cresp_beat),
      .cresp_data(l2_cresp_data),
      .cresp_error(l2_cresp_error),
      .snp_valid(l2_snp_valid),
      .snp_ready(l2_snp_ready),
      .snp_opcode(l2_snp_opcode),
      .snp_addr(l2_snp_addr),
      .srsp_valid(l2_srsp_valid),
      .srsp_ready(l2_srsp_ready),
      .srsp_opcode(l2_srsp_opcode),
      .srsp_id(l2_srsp_id),
      .srsp_addr(l2_srsp_addr),
      .srsp_beat(l2_srsp_beat),
      .srsp_data(l2_srsp_data)
  );

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic mh_knobs_t read_knobs();
    mh_knobs_t values;
    values = '{test: "litmus", case_file: "", contention: "same", default: 0};
    values.seed = 1;
    values.harts = NUM_HARTS;
    values.iterations = -1;
    values.ops = 300;
    values.lines = 4;
    values.rounds = 8;
    values.issue_delay = 4;
    values.l2_latency_min = 4;
    values.l2_latency_max = 24;
    values.creq_ready_pct = 80;
    values.resp_gap_pct = 20;
    values.snoop_gap_pct = 20;
    values.srsp_stall_pct = 10;
    values.ptw_latency_max = 12;
    values.store_pct = 40;
    values.fence_pct = 5;
    values.max_cycles = 400000;
    values.atomic_ops = 16;
    void'($value$plusargs("test=%s", values.test));
    void'($value$plusargs("case=%s", values.case_file));
    void'($value$plusargs("seed=%d", values.seed));
    void'($value$plusargs("harts=%d", values.harts));
    void'($value$plusargs("iterations=%d", values.iterations));
    void'($value$plusargs("ops=%d", values.ops));
    void'($value$plusargs("lines=%d", values.lines));
    void'($value$plusargs("rounds=%d", values.rounds));
    void'($value$plusargs("issue_delay=%d", values.issue_delay));
    void'($value$plusargs("l2_latency_min=%d", values.l2_latency_min));
    void'($value$plusargs("l2_latency_max=%d", values.l2_latency_max));
    void'($value$plusargs("creq_ready_pct=%d", values.creq_ready_pct));
    void'($value$plusargs("resp_gap_pct=%d", values.resp_gap_pct));
    void'($value$plusargs("snoop_gap_pct=%d", values.snoop_gap_pct));
    void'($value$plusargs("srsp_stall_pct=%d", values.srsp_stall_pct));
    void'($value$plusargs("ptw_latency_max=%d", values.ptw_latency_max));
    void'($value$plusargs("store_pct=%d", values.store_pct));
    void'($value$plusargs("fence_pct=%d", values.fence_pct));
    void'($value$plusargs("atomic_pct=%d", values.atomic_pct));
    void'($value$plusargs("max_cycles=%d", values.max_cycles));
    void'($value$plusargs("contention=%s", values.contention));
    void'($value$plusargs("atomic_ops=%d", values.atomic_ops));
    void'($value$plusargs("min_handovers=%d", values.min_handovers));
    void'($value$plusargs("grant_self_test=%d", values.grant_self_test));
    void'($value$plusargs("dirty_check=%d", values.dirty_check));
    if (values.harts < 1 || values.harts > NUM_HARTS)
      $fatal(1, "+harts=%0d outside 1 to %0d", values.harts, NUM_HARTS);
    return values;
  endfunction

  // Build the address space: the shared region and the pages of the atomic fault cases
  function automatic void build_address_space();
    knobs_t base;
    base = '{test: "multi_hart", default: 0};
    base.seed = knobs.seed;
    base.mode = 1;
    base.priv = 1;
    base.lines = 1;
    base.width = 3;
    env = new(base);
    for (int page = 0; page < SHARED_PAGES; page++) begin
      env.tables.map(SHARED_VA + VA_WIDTH'(page * 4096), SHARED_BASE + PA_WIDTH'(page * 4096), 0,
                     FLAGS_RW);
    end
    env.tables.map(READ_ONLY_VA, READ_ONLY_PA, 0, FLAGS_RW & ~8'h04);
    env.tables.map(CLEAN_VA, CLEAN_PA, 0, FLAGS_RW & ~8'h80);
    env.tables.map(UNCACHED_VA, UNCACHED_PA, 0, FLAGS_RW);
    env.tables.map(IO_VA, IO_PA, 0, FLAGS_RW);
    env.tables.map(ERROR_VA, ERROR_BASE + 56'h800, 0, FLAGS_RW);
    l2.error_base  = ERROR_BASE;
    l2.error_limit = ERROR_LIMIT;
    foreach (env.tables.ptes[pa]) begin
      for (int i = 0; i < 8; i++)
      env.reference.write_byte(pa + PA_WIDTH'(i), env.tables.ptes[pa][8*i+:8]);
    end
    mh = new();
  endfunction

  // Copy the page tables into the L2, which the walker never reads but keeps the image whole
  task automatic load_tables();
    logic [2*BEAT_WIDTH-1:0] line_data;
    for (logic [PA_WIDTH-1:0] pa = TABLE_BASE; pa < env.tables.next_table; pa += 64) begin
      for (int b = 0; b < LINE_BYTES; b++)
      line_data[8*b+:8] = env.reference.read_byte(pa + PA_WIDTH'(b));
      l2.backdoor_write_line(pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], line_data);
    end
  endtask

  function automatic logic [PA_WIDTH-1:0] physical(logic [VA_WIDTH-1:0] va);
    access_result_t result;
    result = env.reference.check(va, SIZE_BYTE, 1'b0);
    return result.pa;
  endfunction

  function automatic bit all_idle(int harts);
    for (int h = 0; h < harts; h++) if (mh.harts[h].busy) return 1'b0;
    return 1'b1;
  endfunction

  // Wait for the given harts to finish their programs, with a cycle watchdog
  task automatic wait_idle(int harts, int limit, string what, output bit expired);
    int waited;
    int still;
    int committed;
    int last_committed;
    waited = 0;
    still = 0;
    last_committed = -1;
    expired = 1'b0;
    @(posedge clk);
    while (!all_idle(
        harts
    )) begin
      @(posedge clk);
      waited++;

      // Stop early when no hart commits anything for a long time
      committed = 0;
      for (int h = 0; h < harts; h++) committed += mh.harts[h].committed;
      still = committed == last_committed ? still + 1 : 0;
      last_committed = committed;
      if (waited >= limit || still >= ProgressLimit) begin
        mh.cycle = cycle;
        if (still >= ProgressLimit)
          mh.error($sformatf("watchdog: %s committed nothing for %0d cycles", what, ProgressLimit));
        else mh.error($sformatf("watchdog: %s not finished after %0d cycles", what, limit));
        for (int h = 0; h < harts; h++) begin
          if (mh.harts[h].busy)
            $display(
                "hart %0d busy: %0d committed, %0d flushes, %0d traps",
                h,
                mh.harts[h].committed,
                mh.harts[h].flushes,
                mh.harts[h].traps
            );
        end
        expired = 1'b1;
        return;
      end
    end
  endtask

  // Take a line from every L1 through the L2 and wait until the L2 is done with it
  task automatic reclaim_lines(logic [PA_WIDTH-1:0] pas[$]);
    int waited;
    bit busy;
    l2.agent_change_percent = 0;
    foreach (pas[i]) l2.agent_request(pas[i][PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b1);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = l2.agent_requests.size() > 0;
      foreach (pas[i]) busy |= l2.line_txn.exists(pas[i][PA_WIDTH-1:LINE_OFFSET_WIDTH]);
    end while (busy && waited < 5000);
    if (busy) mh.error($sformatf("%0d lines were not reclaimed in 5000 cycles", pas.size()));
  endtask

  task automatic reclaim_line(logic [PA_WIDTH-1:0] pa);
    logic [PA_WIDTH-1:0] pas[$];
    pas.push_back(pa);
    reclaim_lines(pas);
  endtask

  function automatic mh_op_t load_op(int location, int dest);
    mh_op_t op;
    op = '{kind: KIND_LOAD, size: SIZE_DOUBLE, amo_op: AMO_SWAP, default: '0};
    op.location = location;
    op.dest = dest;
    op.source = NO_REGISTER;
    op.address_dependence = NO_REGISTER;
    op.data_dependence = NO_REGISTER;
    op.target = -1;
    op.pipe = -1;
    return op;
  endfunction

  function automatic mh_op_t fence_op(logic [FENCE_SET_WIDTH-1:0] pred,
                                      logic [FENCE_SET_WIDTH-1:0] succ);
    mh_op_t op;
    op = load_op(-1, NO_REGISTER);
    op.kind = KIND_FENCE;
    op.pred = pred;
    op.succ = succ;
    return op;
  endfunction

  // Randomize the L2 timing for one iteration
  function automatic void shake_l2();
    l2.latency = urange(knobs.l2_latency_min, knobs.l2_latency_max);
    l2.creq_stall_percent = 100 - knobs.creq_ready_pct;
    l2.resp_gap_percent = urange(0, knobs.resp_gap_pct);
    l2.snoop_gap_percent = urange(0, knobs.snoop_gap_pct);
  endfunction

  // Run a litmus test from its case file many times
  task automatic run_litmus();
    flg_litmus test;
    int iterations;
    int next_line;
    int first_line;
    int counts[string];
    string order[$];
    int forbidden;
    bit expired;
    test = new();
    test.read(knobs.case_file);
    if (test.harts > knobs.harts)
      $fatal(1, "%s needs %0d harts, the run has %0d", test.name, test.harts, knobs.harts);
    iterations = knobs.iterations > 0 ? knobs.iterations : test.iterations;
    check_snoop_bound = test.snoop_bound;
    $display("litmus %s: %0d harts, %0d iterations, %0d allowed outcome patterns", test.name,
             test.harts, iterations, test.patterns);
    next_line = urange(0, SHARED_LINES - 1);
    forbidden = 0;

    for (int iteration = 0; iteration < iterations; iteration++) begin
      logic [VA_WIDTH-1:0] vas[$];
      logic [PA_WIDTH-1:0] pas[$];
      logic [XLEN-1:0] values[$];
      logic [XLEN-1:0] saved[MAX_HARTS][REGISTERS];
      mh_op_t code[$];
      string key;

      // Fresh lines for the locations, re-initialized through the L2
      mh.atomic_lines.delete();
      pas.delete();
      foreach (test.locations[i]) begin
        next_line = (next_line + 37) % SHARED_LINES;

        // Keep adjacent locations in consecutive lines of one page
        if (test.adjacent) begin
          if (i == 0)
            first_line = next_line - next_line % 64 + next_line % (65 - test.locations.size());
          next_line = first_line + i;
        end
        vas.push_back(SHARED_VA + VA_WIDTH'(next_line * 64));
        pas.push_back(physical(vas[i]));
        if (test.atomic_location[i]) mh.atomic_lines[line_of(pas[i])] = 1'b1;
      end
      reclaim_lines(pas);

      // Clear the whole line of an adjacent location, because a split access reads past its word
      if (test.adjacent)
        foreach (pas[i]) l2.backdoor_write_line(pas[i][PA_WIDTH-1:LINE_OFFSET_WIDTH], '0);
      foreach (pas[i]) l2.backdoor_write_word(pas[i], test.initial_values[i], '1);
      shake_l2();
      if (test.latency_min >= 0) l2.latency = urange(test.latency_min, test.latency_max);

      // Warm some locations in some harts
      for (int h = 0; h < test.harts; h++) begin
        code.delete();
        foreach (vas[i]) if (chance(test.warm_percent)) code.push_back(load_op(i, 15));
        mh.harts[h].launch(code, vas, 0);
      end
      wait_idle(test.harts, test.watchdog, "warm-up", expired);
      if (expired) break;

      // Run the programs with a random start skew, or a swept one for one hart
      for (int h = 0; h < test.harts; h++) begin
        int delay;
        code = test.programs[h];
        code.push_back(fence_op(4'b0011, 4'b0011));
        delay = urange(0, test.skew);
        if (test.sweep_hart >= 0) begin
          delay = h == test.sweep_hart ? test.sweep_min + iteration % (test.sweep_max - test.sweep_min + 1) : 0;
        end
        mh.harts[h].launch(code, vas, delay);
      end
      wait_idle(test.harts, test.watchdog, $sformatf("iteration %0d", iteration), expired);
      if (expired) break;
      for (int h = 0; h < test.harts; h++) saved[h] = mh.harts[h].registers;

      // Take the lines back from every L1, which leaves the final values in the L2
      reclaim_lines(pas);

      // Classify the outcome
      foreach (test.observables[o]) begin
        if (test.observe_location[o] >= 0)
          values.push_back(l2.backdoor_read_word(pas[test.observe_location[o]]));
        else values.push_back(saved[test.observe_hart[o]][test.observe_register[o]]);
      end
      key = test.describe(values);
      if (!counts.exists(key)) begin
        counts[key] = 0;
        order.push_back(key);
      end
      counts[key]++;
      if (!test.allowed(values)) begin
        forbidden++;
        mh.cycle = cycle;
        mh.error($sformatf("%s iteration %0d: forbidden outcome %s", test.name, iteration, key));
      end
    end

    foreach (order[i]) $display("outcome %-40s %0d", order[i], counts[order[i]]);
    $display("litmus %s: %0d outcomes seen, %0d forbidden", test.name, order.size(), forbidden);
  endtask

  // Random traffic on shared lines, checked for per-location coherence
  task automatic run_coherence();
    int serial;
    int errors;
    int loads;
    int pairs;
    int foreign;
    serial  = 0;
    errors  = 0;
    loads   = 0;
    pairs   = 0;
    foreign = 0;
    if (knobs.rounds > 4) $fatal(1, "the coherence test has pages for 4 rounds");
    for (int round = 0; round < knobs.rounds; round++) begin
      logic [VA_WIDTH-1:0] vas[$];
      logic [PA_WIDTH-1:0] lines[$];
      memory_write_t log[$];
      int locations;
      bit expired;
      mh.coherence = new();
      void'($value$plusargs("corrupt_load=%d", mh.corrupt_mode));
      locations = knobs.lines * 8;

      // Lines spread over a few sets, every doubleword a location
      for (int line = 0; line < knobs.lines; line++) begin
        logic [VA_WIDTH-1:0] line_va;
        // Give each round its own pages, so that no line carries another round's values
        line_va = SHARED_VA + VA_WIDTH
            '(8192 * ((line % 2) * urange(1, 2)) + 64 * (line / 2) + 4096 * (40 + 6 * round));
        foreach (lines[i]) if (lines[i] == physical(line_va)) line_va += 64'h40;
        lines.push_back(physical(line_va));
        for (int word = 0; word < 8; word++) begin
          vas.push_back(line_va + VA_WIDTH'(8 * word));
          mh.coherence.add_location(physical(vas[$]), {8'hF0, 24'(round), 32'(vas.size())});
          reclaim_line(physical(vas[$]));
          l2.backdoor_write_word(physical(vas[$]), {8'hF0, 24'(round), 32'(vas.size())}, '1);
        end
      end
      shake_l2();

      // Give every hart its own random program over all locations
      for (int h = 0; h < knobs.harts; h++) begin
        mh_op_t code[$];
        for (int i = 0; i < knobs.ops; i++) begin
          mh_op_t op;
          int roll;
          roll = urange(0, 99);
          op   = load_op(urange(0, locations - 1), urange(0, 7));
          if (roll < knobs.store_pct) begin
            op.kind = KIND_STORE;
            op.dest = NO_REGISTER;
            op.immediate = {8'(h + 1), 24'(serial++), 32'(op.location)};
          end else if (roll < knobs.store_pct + knobs.fence_pct) begin
            op = fence_op(FENCE_SET_WIDTH'(urange(1, 3)), FENCE_SET_WIDTH'(urange(1, 3)));
            op.tso = chance(20);
          end else if (roll < knobs.store_pct + knobs.fence_pct + knobs.atomic_pct) begin
            op.kind = KIND_AMO;
            op.amo_op = AMO_SWAP;
            op.immediate = {8'(h + 1), 24'(serial++), 32'(op.location)};
          end
          if (chance(10)) op.delay = urange(5, 30);
          code.push_back(op);
        end
        code.push_back(fence_op(4'b0011, 4'b0011));
        mh.harts[h].launch(code, vas, urange(0, 20));
      end
      wait_idle(knobs.harts, knobs.max_cycles, "random traffic", expired);
      if (expired) break;

      // Take every line back, then check the loads against the L2's order
      reclaim_lines(lines);
      foreach (l2.owner_log[i]) begin
        memory_write_t entry;
        entry.cycle = longint'(l2.owner_log[i].cycle);
        entry.hart  = int'(l2.owner_log[i].hart);
        entry.line  = l2.owner_log[i].line;
        entry.data  = l2.owner_log[i].data;
        log.push_back(entry);
      end
      mh.coherence.check(log);
      $display("coherence round %0d: %0d loads checked, %0d errors", round,
               mh.coherence.checked_loads, mh.coherence.errors);
      errors += mh.coherence.errors;
      loads += mh.coherence.checked_loads;
      pairs += mh.coherence.checked_pairs;
      foreign += mh.coherence.foreign_reads;
    end
    $display("coherence: %0d loads checked, %0d same-location pairs, %0d read another hart's store",
             loads, pairs, foreign);
    if (foreign == 0) mh.error("no load read another hart's store, so the traffic did not share");
    if (errors > 0) mh.error($sformatf("%0d coherence errors", errors));
  endtask

  function automatic mh_op_t make_op(mem_kind_e kind, mem_size_e size, int location, int offset,
                                     int dest, logic [XLEN-1:0] value);
    mh_op_t op;
    op = load_op(location, dest);
    op.kind = kind;
    op.size = size;
    op.offset = offset;
    op.immediate = value;
    return op;
  endfunction

  function automatic mh_op_t atomic_op(mem_kind_e kind, mem_size_e size, int location, int offset,
                                       int dest, logic [XLEN-1:0] value, amo_op_e amo_op);
    mh_op_t op;
    op = make_op(kind, size, location, offset, dest, value);
    op.amo_op = amo_op;
    op.aq = chance(40);
    op.rl = chance(40);
    return op;
  endfunction

  // Load a line into the L2 from the reference model, taking it from every L1 first
  task automatic init_from_reference(logic [PA_WIDTH-1:0] pa);
    logic [2*BEAT_WIDTH-1:0] line_data;
    reclaim_line(pa);
    for (int b = 0; b < LINE_BYTES; b++)
      line_data[8*b+:8] = mh.reference.read_byte(line_of(pa) + PA_WIDTH'(b));
    l2.backdoor_write_line(pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], line_data);
  endtask

  // Take lines back and compare the L2 memory with the reference model
  task automatic compare_memory(logic [PA_WIDTH-1:0] lines[$]);
    logic [2*BEAT_WIDTH-1:0] line_data;
    int differ;
    differ = 0;
    foreach (lines[i]) begin
      reclaim_line(lines[i]);
      line_data = l2.backdoor_read_line(lines[i][PA_WIDTH-1:LINE_OFFSET_WIDTH]);
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (line_data[8*b+:8] != mh.reference.read_byte(line_of(lines[i]) + PA_WIDTH'(b))) begin
          differ++;
          if (differ <= 4)
            mh.error($sformatf(
                     "final memory at %h is %h, expected %h",
                     line_of(
                         lines[i]
                     ) + PA_WIDTH'(b),
                     line_data[8*b+:8],
                     mh.reference.read_byte(
                         line_of(lines[i]) + PA_WIDTH'(b)
                     )
                     ));
        end
      end
    end
    $display("memory: %0d lines compared with the reference model, %0d bytes differ", lines.size(),
             differ);
  endtask

  function automatic amo_op_e random_amo();
    return amo_op_e'(urange(0, 8));
  endfunction

  // Random single-hart atomics, loads and stores, each checked against the reference model
  task automatic run_atomics_random();
    logic [VA_WIDTH-1:0] vas[$];
    logic [PA_WIDTH-1:0] lines[$];
    mh_op_t code[$];
    bit expired;
    int locations;
    mh.reference = new(env.tables, env.workload.ctx);
    for (int line = 0; line < knobs.lines; line++) begin
      lines.push_back(physical(SHARED_VA + VA_WIDTH'(64 * 9 * line + 4096 * 5)));
      for (int word = 0; word < 8; word++)
      vas.push_back(SHARED_VA + VA_WIDTH'(64 * 9 * line + 4096 * 5 + 8 * word));
      init_from_reference(lines[$]);
    end
    locations = vas.size();
    shake_l2();

    for (int i = 0; i < knobs.ops; i++) begin
      int roll;
      int location;
      mem_size_e size;
      int offset;
      roll = urange(0, 99);
      location = urange(0, locations - 1);
      size = chance(50) ? SIZE_WORD : SIZE_DOUBLE;
      offset = size == SIZE_WORD ? 4 * urange(0, 1) : 0;
      if (roll < 20) begin
        code.push_back(make_op(KIND_LOAD, size, location, offset, urange(1, 7), '0));
        code[$].is_unsigned = size == SIZE_WORD && chance(50);
      end else if (roll < 35) begin
        code.push_back(make_op(KIND_STORE, size, location, offset, NO_REGISTER, {$urandom, $urandom}
                       ));
      end else if (roll < 55) begin
        // LR, sometimes a store to the line, then SC to the same address
        code.push_back(atomic_op(KIND_LR, size, location, offset, urange(1, 7), '0, AMO_SWAP));
        if (chance(15)) begin
          code.push_back(make_op(
                         KIND_STORE,
                         SIZE_DOUBLE,
                         location / 8 * 8 + urange(
                             0, 7
                         ),
                         0,
                         NO_REGISTER,
                         {
                           $urandom, $urandom
                         }
                         ));
        end
        if (chance(85))
          code.push_back(
              atomic_op(
              KIND_SC, size, location, offset, urange(1, 7), {$urandom, $urandom}, AMO_SWAP));
        // A younger load of the address must see memory, never the SC operand
        if (chance(30)) code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, location, 0, 6, '0));
      end else if (roll < 62) begin
        // SC with no reservation
        code.push_back(atomic_op(
                       KIND_SC, size, location, offset, urange(1, 7), {$urandom, $urandom}, AMO_SWAP
                       ));
      end else if (roll < 95) begin
        code.push_back(atomic_op(
                       KIND_AMO,
                       size,
                       location,
                       offset,
                       urange(
                           1, 7
                       ),
                       chance(
                           20
                       ) ? {{32{1'b1}}, $urandom} : {$urandom, $urandom},
                       random_amo()
                       ));
        if (chance(30)) code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, location, 0, 6, '0));
      end else begin
        code.push_back(fence_op(FENCE_SET_WIDTH'(urange(1, 3)), FENCE_SET_WIDTH'(urange(1, 3))));
      end
    end
    code.push_back(fence_op(4'b0011, 4'b0011));
    mh.harts[0].launch(code, vas, 0);
    wait_idle(1, knobs.max_cycles, "atomics", expired);
    compare_memory(lines);
    $display("atomics: %0d operations checked, %0d of them atomics", mh.reference_checks,
             mh.atomics_checked);
    if (mh.atomics_checked < knobs.ops / 4) mh.error("too few atomics committed");
  endtask

  // Misaligned atomics, atomics to pages that forbid them, and an error answer to the GetM
  task automatic run_atomic_faults();
    logic [VA_WIDTH-1:0] vas[$];
    logic [VA_WIDTH-1:0] targets[$];
    logic [PA_WIDTH-1:0] lines[$];
    mh_op_t code[$];
    mh_op_t op;
    bit expired;
    mh.reference = new(env.tables, env.workload.ctx);
    vas.push_back(SHARED_VA + 64'h4040);
    lines.push_back(physical(vas[0]));
    init_from_reference(lines[0]);
    init_from_reference(READ_ONLY_PA + 56'h40);
    init_from_reference(CLEAN_PA + 56'h40);
    targets = '{
        SHARED_VA + 64'h4044,
        SHARED_VA + 64'h4042,
        SHARED_VA + 64'h4041,
        READ_ONLY_VA + 64'h40,
        CLEAN_VA + 64'h40,
        UNCACHED_VA + 64'h40,
        IO_VA + 64'h40,
        ERROR_VA + 64'h40,
        UNMAPPED_VA + 64'h40
    };

    for (int round = 0; round < knobs.rounds; round++) begin
      foreach (targets[t]) begin
        for (int k = 0; k < 3; k++) begin
          mem_kind_e kind;
          kind = k == 0 ? KIND_LR : (k == 1 ? KIND_SC : KIND_AMO);
          for (int width = 0; width < 2; width++) begin
            // Put an LR ahead of the SC so that its failure is not the expected result
            if (kind == KIND_SC && targets[t][2:0] == 0) begin
              op = atomic_op(KIND_LR, SIZE_DOUBLE, -1, 0, 2, '0, AMO_SWAP);
              op.va = targets[t];
              code.push_back(op);
            end
            op = atomic_op(
                kind,
                width == 0 ? SIZE_WORD : SIZE_DOUBLE,
                -1,
                0,
                1,
                {
                  $urandom, $urandom
                },
                random_amo()
            );
            op.va = targets[t];
            code.push_back(op);

            // Check the hart goes on with a good access and a good LR/SC pair
            code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, 0, 0, 3, '0));
            code.push_back(atomic_op(KIND_LR, SIZE_DOUBLE, 0, 0, 4, '0, AMO_SWAP));
            code.push_back(atomic_op(KIND_SC, SIZE_DOUBLE, 0, 0, 5, {$urandom, $urandom}, AMO_SWAP
                           ));
          end
        end
      end
    end
    code.push_back(fence_op(4'b0011, 4'b0011));
    mh.harts[0].launch(code, vas, 0);
    wait_idle(1, knobs.max_cycles, "atomic faults", expired);
    lines.push_back(READ_ONLY_PA + 56'h40);
    lines.push_back(CLEAN_PA + 56'h40);
    compare_memory(lines);
    $display("atomic faults: %0d traps, %0d operations checked", mh.harts[0].traps,
             mh.reference_checks);
    if (mh.harts[0].traps < knobs.rounds * 30) mh.error("fewer traps than faulting atomics");
  endtask

  // An SC whose reserved, dirty line is evicted by conflicting fills after the lock-out window
  task automatic run_sc_evict();
    logic [VA_WIDTH-1:0] vas[$];
    logic [PA_WIDTH-1:0] lines[$];
    mh_op_t code[$];
    mh_op_t op;
    bit expired;
    mh.reference = new(env.tables, env.workload.ctx);
    shake_l2();
    for (int round = 0; round < knobs.rounds; round++) begin
      int set;
      int base;
      set  = (7 * round + 3) % 64;
      base = vas.size();
      for (int k = 0; k <= 16; k++) begin
        vas.push_back(SHARED_VA + VA_WIDTH'(64 * set + 8192 * k + 8 * urange(0, 7)));
        lines.push_back(physical(vas[$]));
        init_from_reference(lines[$]);
      end
      code.push_back(make_op(KIND_STORE, SIZE_DOUBLE, base, 0, NO_REGISTER, {$urandom, $urandom}));
      code.push_back(fence_op(4'b0011, 4'b0011));
      code.push_back(atomic_op(KIND_LR, SIZE_DOUBLE, base, 0, 1, '0, AMO_SWAP));
      for (int k = 1; k <= 16; k++) begin
        op = make_op(KIND_LOAD, SIZE_DOUBLE, base + k, 0, 2, '0);
        op.delay = 100;
        code.push_back(op);
      end
      code.push_back(atomic_op(KIND_SC, SIZE_DOUBLE, base, 0, 3, {$urandom, $urandom}, AMO_SWAP));
      code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, base, 0, 4, '0));
    end
    code.push_back(fence_op(4'b0011, 4'b0011));
    mh.harts[0].launch(code, vas, 0);
    wait_idle(1, knobs.max_cycles, "SC after eviction", expired);
    compare_memory(lines);
    $display("sc evict: %0d of %0d SCs found their reserved line written back before them",
             mh.lines_lost_before_sc, knobs.rounds);
    if (mh.lines_lost_before_sc == 0)
      mh.error("the reserved line was never evicted, so the scenario was not exercised");
  endtask

  // An aq/rl AMO behind more committed stores to missing lines than the store buffer holds
  task automatic run_amo_full_sb();
    logic [VA_WIDTH-1:0] vas[$];
    logic [PA_WIDTH-1:0] lines[$];
    logic [PA_WIDTH-1:0] store_lines[$][$];
    logic [PA_WIDTH-1:0] amo_lines[$];
    mh_op_t code[$];
    mh_op_t op;
    bit expired;
    int late;
    int full;
    int waiting;
    longint oldest;
    mh.reference = new(env.tables, env.workload.ctx);
    shake_l2();
    l2.latency = 60;
    for (int round = 0; round < knobs.rounds; round++) begin
      logic [PA_WIDTH-1:0] round_lines[$];
      int base;
      base = vas.size();
      for (int k = 0; k < 22; k++) begin
        vas.push_back(SHARED_VA + VA_WIDTH'(64 * (23 * round + k) + 4096 * 40));
        lines.push_back(physical(vas[$]));
        init_from_reference(lines[$]);
        if (k < 20) round_lines.push_back(lines[$]);
      end
      store_lines.push_back(round_lines);
      amo_lines.push_back(lines[base+20]);
      for (int k = 0; k < 20; k++) begin
        op = make_op(KIND_STORE, SIZE_DOUBLE, base + k, 0, NO_REGISTER, {$urandom, $urandom});
        op.delay = 0;
        code.push_back(op);
      end
      op = atomic_op(KIND_AMO, round % 2 == 0 ? SIZE_DOUBLE : SIZE_WORD, base + 20, 0, 1, 5,
                     random_amo());
      op.aq = 1'b1;
      op.rl = round % 3 != 0;
      code.push_back(op);
      code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, base + 21, 0, 2, '0));
      code.push_back(make_op(KIND_LOAD, SIZE_DOUBLE, base + 20, 0, 3, '0));
      code.push_back(fence_op(4'b0011, 4'b0011));
    end
    mh.harts[0].issue_delay = 0;
    mh.harts[0].launch(code, vas, 0);
    wait_idle(1, knobs.max_cycles, "AMO behind a full store buffer", expired);

    // The AMO runs only after every older store has drained, which needs an M grant of each
    // store's line, and it writes its line while holding it in E or M. A younger load of the
    // AMO's line may bring the line in E first, so no GetM is required.
    late = 0;
    full = 0;
    if (mh.harts[0].store_commits.size() != 20 * amo_lines.size())
      mh.error($sformatf(
               "%0d stores committed for %0d rounds of 20",
               mh.harts[0].store_commits.size(),
               amo_lines.size()
               ));
    if (mh.harts[0].atomic_writebacks.size() != amo_lines.size())
      mh.error(
          $sformatf(
          "%0d AMO writebacks for %0d AMOs", mh.harts[0].atomic_writebacks.size(), amo_lines.size()
          ));
    foreach (amo_lines[round]) begin
      longint done;
      longint owned;
      if (round >= mh.harts[0].atomic_writebacks.size()) break;
      done = mh.harts[0].atomic_writebacks[round];

      // Count the committed stores still without their line in E or M a few cycles after the
      // AMO became the oldest. Each has its own line and cannot drain, so as many as the store
      // buffer has entries mean that the buffer was full.
      if (20 * round + 19 < mh.harts[0].store_commits.size()) begin
        oldest  = mh.harts[0].store_commits[20*round+19] + 4;
        waiting = 0;
        foreach (store_lines[round][k]) begin
          bit granted;
          granted = 1'b0;
          if (owned_grants.exists(store_lines[round][k]))
            foreach (owned_grants[store_lines[round][k]][g])
            if (owned_grants[store_lines[round][k]][g] <= oldest) granted = 1'b1;
          waiting += !granted;
        end
        if (waiting >= SbEntries && oldest < done) full++;
        $display("amo full sb: round %0d, %0d committed stores without an owned line in cycle %0d",
                 round, waiting, oldest);
      end
      foreach (store_lines[round][k]) begin
        bit granted;
        granted = 1'b0;
        if (owned_grants.exists(store_lines[round][k])) begin
          foreach (owned_grants[store_lines[round][k]][g]) begin
            if (owned_grants[store_lines[round][k]][g] < done) granted = 1'b1;
          end
        end
        if (!granted) begin
          late++;
          mh.error($sformatf(
                   "round %0d: AMO wrote back in cycle %0d before the older store to %h had its line in E or M",
                   round,
                   done,
                   store_lines[round][k]
                   ));
        end
      end
      owned = -1;
      if (owned_grants.exists(amo_lines[round])) begin
        foreach (owned_grants[amo_lines[round]][g]) begin
          if (owned_grants[amo_lines[round]][g] < done) owned = owned_grants[amo_lines[round]][g];
        end
      end
      if (owned < 0) begin
        mh.error($sformatf(
                 "round %0d: the AMO line %h was never granted in E or M before cycle %0d",
                 round,
                 amo_lines[round],
                 done
                 ));
        continue;
      end
      if (snoops_of_hart0.exists(amo_lines[round])) begin
        foreach (snoops_of_hart0[amo_lines[round]][n]) begin
          if (snoops_of_hart0[amo_lines[round]][n] > owned &&
              snoops_of_hart0[amo_lines[round]][n] < done)
            mh.error($sformatf(
                     "round %0d: a snoop took the AMO line %h in cycle %0d, after its grant in %0d and before the AMO wrote back in %0d",
                     round,
                     amo_lines[round],
                     snoops_of_hart0[amo_lines[round]][n],
                     owned,
                     done
                     ));
        end
      end
      $display(
          "amo full sb: round %0d, AMO line granted in E or M in cycle %0d, GetM %s, writeback in cycle %0d",
          round, owned, get_m_cycle.exists(amo_lines[round]) ? "sent" : "not sent", done);
    end
    compare_memory(lines);
    $display(
        "amo full sb: %0d rounds, %0d older stores without a grant before their AMO, %0d AMOs oldest behind a full store buffer",
        knobs.rounds, late, full);
    if (full != knobs.rounds)
      mh.error($sformatf(
               "only %0d of %0d AMOs were the oldest behind a full store buffer", full, knobs.rounds
               ));
  endtask

  // Cycle bound of one hart's program on a line that the other hart keeps taking away
  //
  // Each operation needs the line at most once, and when it asks the other hart can be ahead with
  // at most one transaction of its own, because an L1 has one Get per line open. The wait is at
  // most the sum of these figures:
  //   - the GetM after commit, for which the specification gives no figure, budgeted at the L2
  //     model's stall limit (256)
  //   - the L2 answer, l2_latency_max
  //   - the other hart's transaction: a snoop of this hart, two grant beats and the other hart's
  //     acknowledgement
  //   - this hart's transaction: a snoop of the other hart, two grant beats and the write, which
  //     comes before this hart's acknowledgement
  // The specification bounds a snoop answer without a figure, so each snoop is budgeted at the
  // stall limit. The acknowledgement comes at the latest 64 cycles after the fill is written,
  // which the L2 model checks as its grant acknowledgement limit (128) from the last beat. A
  // snoop to the line of an atomic waits up to LOCKOUT + 24 cycles longer. An LR/SC increment is
  // allowed one failed attempt. Issue takes issue_delay + 2 cycles per instruction on the one
  // store-address pipe, and the final fence and its commit take part of a fixed slack.
  function automatic int contention_bound(int operations, int instructions, int attempts,
                                          bit atomic_line);
    int per_operation;
    per_operation = l2.stall_limit + knobs.l2_latency_max +
        2 * (l2.stall_limit + GrantBeats + l2.grant_ack_limit);
    if (atomic_line) per_operation += int'(CTRL_LOCKOUT_RESET) + AtomicSnoopExtra;
    return operations * attempts * per_operation + instructions * (knobs.issue_delay + 2) +
        ContentionSlack;
  endfunction

  // Latest own store (its place plus one) or atomic result that a line given up by a hart shows
  function automatic logic [XLEN-1:0] written_mark(int hart, logic [2*BEAT_WIDTH-1:0] data);
    logic [XLEN-1:0] mark;
    mark = '0;
    if (knobs.contention == "amo" && hart == 0) return data[64*AtomicWord+:64];
    for (int word = 0; word < 8; word++) begin
      logic [XLEN-1:0] value;
      value = data[64*word+:64];
      if (contended_place[hart].exists(value) && XLEN'(contended_place[hart][value] + 1) > mark)
        mark = XLEN'(contended_place[hart][value] + 1);
    end
    return mark;
  endfunction

  // Two harts on one line, stores against stores or against AMOs or LR/SC
  task automatic run_sb_contention();
    bit atomic;
    int total_handovers;
    if (knobs.harts != 2) $fatal(1, "the contention test runs on two harts");
    if (!(knobs.contention inside {"same", "words", "amo", "lrsc"}))
      $fatal(1, "+contention=%s is not same, words, amo or lrsc", knobs.contention);
    if (knobs.rounds > 8) $fatal(1, "the contention test has pages for 8 rounds");
    atomic = knobs.contention inside {"amo", "lrsc"};
    if (knobs.contention == "amo") mh.reference = new(env.tables, env.workload.ctx);
    total_handovers = 0;

    for (int round = 0; round < knobs.rounds; round++) begin
      logic [VA_WIDTH-1:0] line_va;
      logic [VA_WIDTH-1:0] vas[$];
      logic [PA_WIDTH-1:0] word_pa[8];
      logic [XLEN-1:0] initial_value[8];
      logic [XLEN-1:0] last_value[MAX_HARTS][8];
      bit stored[MAX_HARTS][8];
      int bound[MAX_HARTS];
      int log_start;
      memory_write_t log[$];
      longint reclaim_cycle;
      int unused;
      bit expired;

      // Fresh line with a known value in every doubleword
      line_va = SHARED_VA + VA_WIDTH'(4096 * (20 + round) + 64 * (5 + 3 * round));
      contended_line = physical(line_va);
      mh.coherence = new();
      reclaim_line(contended_line);
      for (int word = 0; word < 8; word++) begin
        vas.push_back(line_va + VA_WIDTH'(8 * word));
        word_pa[word] = physical(vas[word]);
        initial_value[word] = {8'hE0, 8'(round), 16'h0, 32'(word)};
        l2.backdoor_write_word(word_pa[word], initial_value[word], '1);
        if (mh.reference != null)
          mh.reference.write_sized(word_pa[word], SIZE_DOUBLE, initial_value[word]);
        if (!(atomic && word == AtomicWord))
          mh.coherence.add_location(word_pa[word], initial_value[word]);
      end
      for (int h = 0; h < 2; h++) begin
        contended_grants[h].delete();
        contended_ack_delays[h].delete();
        contended_takes[h].delete();
        contended_place[h].delete();
        for (int word = 0; word < 8; word++) stored[h][word] = 1'b0;
      end
      log_start = l2.owner_log.size();
      contended_watch = 1'b1;
      shake_l2();

      // Build a tight loop for each hart, stores unrolled with a value unique to each
      for (int h = 0; h < 2; h++) begin
        mh_op_t code[$];
        if (atomic && h == 0) begin
          for (int i = 0; i < knobs.atomic_ops; i++) begin
            if (knobs.contention == "amo") begin
              code.push_back(
                  atomic_op(
                  KIND_AMO, SIZE_DOUBLE, AtomicWord, 0, i % 4, XLEN'(urange(1, 9)), AMO_ADD));
            end else begin
              mh_op_t op;
              int retry;
              retry = code.size();
              code.push_back(make_op(KIND_LR, SIZE_DOUBLE, AtomicWord, 0, 2, '0));
              op = make_op(KIND_SC, SIZE_DOUBLE, AtomicWord, 0, 3, 1);
              op.source = 2;
              code.push_back(op);
              op = load_op(-1, NO_REGISTER);
              op.is_branch = 1'b1;
              op.source = 3;
              op.predict_taken = 1'b0;
              op.target = retry;
              code.push_back(op);
            end
          end
        end else begin
          for (int i = 0; i < knobs.ops; i++) begin
            int word;
            logic [XLEN-1:0] value;
            word = knobs.contention == "words" ? h + 2 * (i % 4) : 0;
            value = {8'(h + 1), 8'(round), 8'(word), 8'hA5, 32'(i)};
            contended_place[h][value] = i;
            last_value[h][word] = value;
            stored[h][word] = 1'b1;
            code.push_back(make_op(KIND_STORE, SIZE_DOUBLE, word, 0, NO_REGISTER, value));
          end
        end
        code.push_back(fence_op(4'b0011, 4'b0011));
        if (atomic && h == 0)
          bound[h] = contention_bound(
              knobs.atomic_ops, code.size(), knobs.contention == "lrsc" ? 2 : 1, 1'b1
          );
        else bound[h] = contention_bound(knobs.ops, code.size(), 1, atomic);
        mh.harts[h].launch(code, vas, urange(0, 20));
      end
      $display(
          "contention round %0d: %s on line %h, bounds of %0d cycles for hart 0 and %0d for hart 1",
          round, knobs.contention, contended_line, bound[0], bound[1]);

      // A bound past the run's cycle limit could never be reached, so the run must allow it
      if (cycle + longint'(knobs.rounds - round) * longint'(bound[0] > bound[1] ? bound[0] : bound[1]) >
          longint'(knobs.max_cycles))
        $fatal(
            1,
            "+max_cycles=%0d is below the contention bounds of the remaining rounds",
            knobs.max_cycles
        );

      // Run both harts under the cycle watchdog, then check each hart against its own bound
      wait_idle(2, bound[0] > bound[1] ? bound[0] : bound[1], $sformatf(
                "contention round %0d", round), expired);
      if (expired) break;
      for (int h = 0; h < 2; h++) begin
        longint elapsed;
        elapsed = mh.harts[h].finish_cycle - mh.harts[h].start_cycle;
        $display("contention round %0d: hart %0d finished in %0d cycles, bound %0d", round, h,
                 elapsed, bound[h]);
        if (elapsed > longint'(bound[h]))
          mh.error($sformatf(
                   "round %0d: hart %0d took %0d cycles, over its bound of %0d",
                   round,
                   h,
                   elapsed,
                   bound[h]
                   ));
      end

      // Take the line back, which leaves the final values in the L2
      reclaim_cycle = cycle;
      reclaim_line(contended_line);
      contended_watch = 1'b0;

      // Every store reached the L2, each hart's in program order
      for (int i = log_start; i < l2.owner_log.size(); i++) begin
        memory_write_t entry;
        entry.cycle = longint'(l2.owner_log[i].cycle);
        entry.hart  = int'(l2.owner_log[i].hart);
        entry.line  = l2.owner_log[i].line;
        entry.data  = l2.owner_log[i].data;
        log.push_back(entry);
      end
      mh.coherence.check(log);
      if (mh.coherence.errors > 0)
        mh.error($sformatf("round %0d: %0d coherence errors", round, mh.coherence.errors));

      // Final memory: the last store of a hart that alone wrote a doubleword, one of the two last
      // stores where both did, the atomic result, or the initial value
      for (int word = 0; word < 8; word++) begin
        logic [XLEN-1:0] final_value;
        logic [XLEN-1:0] expected;
        final_value = l2.backdoor_read_word(word_pa[word]);
        if (atomic && word == AtomicWord) begin
          expected = knobs.contention == "amo" ? mh.reference.read_sized(
              word_pa[word], SIZE_DOUBLE) : initial_value[word] + XLEN'(knobs.atomic_ops);
          if (final_value != expected)
            mh.error($sformatf(
                     "round %0d: atomic doubleword %h is %h, expected %h",
                     round,
                     word_pa[word],
                     final_value,
                     expected
                     ));
        end else if (stored[0][word] && stored[1][word]) begin
          if (final_value != last_value[0][word] && final_value != last_value[1][word])
            mh.error($sformatf(
                     "round %0d: doubleword %h is %h, neither last store (%h, %h)",
                     round,
                     word_pa[word],
                     final_value,
                     last_value[0][word],
                     last_value[1][word]
                     ));
        end else begin
          expected = stored[0][word] ? last_value[0][word] :
              (stored[1][word] ? last_value[1][word] : initial_value[word]);
          if (final_value != expected)
            mh.error($sformatf(
                     "round %0d: doubleword %h is %h, expected %h",
                     round,
                     word_pa[word],
                     final_value,
                     expected
                     ));
        end
      end

      // Every grant to a storing hart, or to the AMO hart, is used before the line is given up.
      // The self-test replaces what hart 1 gave up after its second grant with what it gave up
      // before, and the check must find exactly that grant.
      unused = 0;
      for (int h = 0; h < 2; h++) begin
        logic [XLEN-1:0] previous;
        int taken;
        int window_limited;
        int take;
        previous = knobs.contention == "amo" && h == 0 ? initial_value[AtomicWord] : '0;
        taken = 0;
        window_limited = 0;
        take = 0;
        foreach (contended_takes[h][t]) if (contended_takes[h][t].cycle < reclaim_cycle) taken++;
        foreach (contended_grants[h][g]) begin
          int delay;
          string problem;
          logic [2*BEAT_WIDTH-1:0] shown;
          delay = g < contended_ack_delays[h].size() ? contended_ack_delays[h][g] : -1;
          if (delay >= GrantWindow) window_limited++;
          while (take < contended_takes[h].size() && contended_takes[h][take].cycle <= contended_grants[h][g])
          begin
            previous = written_mark(h, contended_takes[h][take].data);
            take++;
          end
          if (knobs.contention == "lrsc" && h == 0) continue;
          problem = "";
          if (take >= contended_takes[h].size()) begin
            problem = $sformatf(
                "round %0d: hart %0d never gave up the line granted in cycle %0d",
                round,
                h,
                contended_grants[h][g]
            );
          end else if (g + 1 < contended_grants[h].size() &&
                       contended_takes[h][take].cycle > contended_grants[h][g+1]) begin
            problem = $sformatf(
                "round %0d: hart %0d gave up the line granted in cycle %0d (acknowledged after %0d cycles) without data before its next grant in cycle %0d",
                round,
                h,
                contended_grants[h][g],
                delay,
                contended_grants[h][g+1]
            );
          end else begin
            shown = contended_takes[h][take].data;
            if (knobs.grant_self_test && h == 1 && g == 1 && take > 0)
              shown = contended_takes[h][take-1].data;
            if (written_mark(h, shown) <= previous)
              problem = $sformatf(
                  "round %0d: hart %0d gave up the line granted in cycle %0d (acknowledged after %0d cycles) in cycle %0d with nothing new written",
                  round,
                  h,
                  contended_grants[h][g],
                  delay,
                  contended_takes[h][take].cycle
              );
          end
          if (problem != "") begin
            unused++;
            if (knobs.grant_self_test) $display("grant check self-test: %s", problem);
            else mh.error(problem);
          end
        end
        $display(
            "contention round %0d: hart %0d had %0d grants, %0d acknowledged %0d or more cycles after the grant, and gave up the line %0d times during the run",
            round, h, contended_grants[h].size(), window_limited, GrantWindow, taken);
        if (taken < knobs.min_handovers)
          mh.error($sformatf(
                   "round %0d: hart %0d gave up the line %0d times, fewer than %0d",
                   round,
                   h,
                   taken,
                   knobs.min_handovers
                   ));
        total_handovers += taken;
      end
      if (knobs.grant_self_test && unused != 1)
        mh.error(
            $sformatf(
            "round %0d: the grant check found %0d unused grants, not the one planted", round, unused
            ));
    end
    $display("contention: %0d rounds, %0d handovers of the line", knobs.rounds, total_handovers);
    if (knobs.contention == "amo" && mh.atomics_checked != knobs.rounds * knobs.atomic_ops)
      mh.error($sformatf(
               "%0d AMOs checked against the reference model, expected %0d",
               mh.atomics_checked,
               knobs.rounds * knobs.atomic_ops
               ));
  endtask

  function automatic void summarize();
    for (int h = 0; h < knobs.harts; h++) begin
      $display(
          "hart %0d: %0d committed, %0d flushes, %0d flush requests, %0d branch mispredicts, %0d traps",
          h, mh.harts[h].committed, mh.harts[h].flushes, mh.harts[h].flush_requests,
          mh.harts[h].mispredicts, mh.harts[h].traps);
      $display("hart %0d: %0d snoops, worst wait %0d cycles to accept and %0d cycles to answer", h,
               snoops_seen[h], snoop_accept_worst[h], snoop_answer_worst[h]);
      if (atomic_snoops[h] > 0)
        $display(
            "hart %0d: %0d snoops to lines of atomics, worst %0d cycles to answer",
            h,
            atomic_snoops[h],
            atomic_snoop_worst[h]
        );
    end

    // The specification lets a snoop to the line of an atomic wait the lock-out window plus the
    // AMO or SC hold longer than an ordinary snoop
    if (check_snoop_bound) begin
      int ordinary;
      int limit;
      ordinary = 0;
      for (int h = 0; h < knobs.harts; h++)
      if (snoop_answer_worst[h] > ordinary) ordinary = snoop_answer_worst[h];
      limit = ordinary + int'(CTRL_LOCKOUT_RESET) + AtomicHoldLimit;
      $display("snoop bound: worst ordinary answer %0d cycles, limit for lines of atomics %0d",
               ordinary, limit);
      if (ordinary == 0) mh.error("no ordinary snoop was answered, so the bound was not checked");
      if (atomic_snoops.sum() == 0)
        mh.error("no snoop reached a line of an atomic, so the bound was not checked");
      for (int h = 0; h < knobs.harts; h++) begin
        if (atomic_snoop_worst[h] > limit)
          mh.error($sformatf(
                   "hart %0d held a snoop to a line of an atomic for %0d cycles",
                   h,
                   atomic_snoop_worst[h]
                   ));
      end
    end
    $display("l2: %0d gets, %0d puts, %0d snoops, %0d protocol errors", l2.gets_served,
             l2.puts_served, l2.snoops_sent, l2.protocol_errors);

    // Show that the dirtiness check met both kinds of owned line
    if (knobs.dirty_check != 0) begin
      $display("l2: %0d snoops of owned lines checked as clean, %0d as dirty",
               l2.clean_owner_snoops, l2.dirty_owner_snoops);
      if (l2.clean_owner_snoops == 0 || l2.dirty_owner_snoops == 0)
        mh.error("the dirtiness check met no clean or no dirty owned line");
    end
  endfunction

  task automatic finish_run();
    int tlb_errors;
    summarize();
    tlb_errors = 0;
    for (int h = 0; h < NUM_HARTS; h++) tlb_errors += l2tlb_errors[h];
    mh.cycle = cycle;
    if (tlb_errors > 0) mh.error($sformatf("%0d L2 TLB port errors", tlb_errors));
    if (l2.protocol_errors > 0)
      mh.error($sformatf("%0d coherence protocol errors", l2.protocol_errors));
    if (mh.errors == 0) $display("RESULT PASS %s after %0d cycles", knobs.test, cycle);
    else $display("RESULT FAIL %s with %0d errors after %0d cycles", knobs.test, mh.errors, cycle);
    $finish;
  endtask

  // Run one test
  initial begin
    knobs = read_knobs();
    void'($urandom(knobs.seed));
    $display("test %s seed %0d, %0d of %0d harts, LQ %0d SQ %0d MSHR %0d ways %0d", knobs.test,
             knobs.seed, knobs.harts, NUM_HARTS, LQ_ENTRIES, SQ_ENTRIES, MSHR_COUNT, L1_WAYS);
    build_address_space();
    for (int h = 0; h < NUM_HARTS; h++) mh.harts[h].issue_delay = knobs.issue_delay;
    for (int h = 0; h < NUM_HARTS; h++) l2.dirty_check[h] = knobs.dirty_check != 0;
    setup_done = 1'b1;
    load_tables();
    repeat (6) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // Stop a run that goes on too long
    fork
      begin
        wait (cycle > longint'(knobs.max_cycles));
        mh.error("watchdog: cycle limit reached");
        finish_run();
      end
    join_none

    case (knobs.test)
      "litmus": run_litmus();
      "coherence": run_coherence();
      "atomics": run_atomics_random();
      "atomic_faults": run_atomic_faults();
      "sc_evict": run_sc_evict();
      "amo_full_sb": run_amo_full_sb();
      "sb_contention": run_sb_contention();
      default: $fatal(1, "unknown test %s", knobs.test);
    endcase
    finish_run();
  end

endmodule

// Load value proof over the load pipe and forwarding

module flg_load_value_formal
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 16,
    parameter  int SB_USED      = 4,
    parameter  bit SPLIT        = 1'b0,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int SbRankWidth  = $clog2(SB_ENTRIES),
    localparam int LineBits     = LINE_BYTES * 8
) (
    input logic clk,
    input logic rst,

    // Core issue and flush
    input logic                        issue_valid,
    input logic [    LqIndexWidth-1:0] issue_lq_index,
    input logic [            XLEN-1:0] issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] issue_offset,
    input logic [     XLATE_WIDTH-1:0] xlate_mode,
    input logic                        flush_valid,
    input logic [      LqIndexWidth:0] flush_lq_tail,

    // Load queue fields and replays
    input logic                    ag_lq_wrap,
    input logic [  SIZE_WIDTH-1:0] ag_size,
    input logic                    ag_unsigned,
    input logic [  DEST_WIDTH-1:0] ag_dest,
    input logic [ROB_ID_WIDTH-1:0] ag_rob_id,
    input logic [  SqPosWidth-1:0] ag_sq_tail,
    input logic                    replay_claim,
    input logic                    replay_valid,
    input logic [LqIndexWidth-1:0] replay_lq_index,
    input logic [    VA_WIDTH-1:0] replay_va,
    input logic                    replay_alias_flip,
    input logic                    replay_fault,
    input logic                    replay_alias_flip2,
    input logic                    replay_split_clean,
    input logic                    replay_fault_second,
    input logic                    replay_split_slow,
    input logic                    ag_dependence,

    // DTLB and miss handling answers
    input logic                          tlb_hit,
    input logic                          tlb_miss,
    input logic                          tlb_miss_id_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] tlb_miss_id,
    input logic                          tlb_page_fault,
    input logic                          tlb_access_fault,
    input logic [         PPN_WIDTH-1:0] tlb_ppn,
    input logic                          miss_result_valid,
    input logic                          miss_result_allocated,
    input logic                          miss_result_merged,
    input logic                          miss_result_full,
    input logic [     MSHR_ID_WIDTH-1:0] miss_result_mshr_id,

    // L1 answers, apart from the tracked byte
    input logic                  dc_ag_grant,
    input logic                  dc_predict_ok,
    input logic                  dc_bank_cancel,
    input logic                  dc_hit,
    input logic                  dc_way_ok,
    input logic [ WAY_WIDTH-1:0] dc_way,
    input logic [           2:0] dc_state,
    input logic [WORD_WIDTH-1:0] dc_word,

    // Tracked byte and its memory value
    input logic       memory_write,
    input logic [7:0] memory_value,

    // Store queue and store buffer views
    input logic [     SQ_ENTRIES-1:0]                      sq_valid,
    input logic [     SQ_ENTRIES-1:0]                      sq_wrap,
    input logic [     SQ_ENTRIES-1:0]                      sq_addr_valid,
    input logic [     SQ_ENTRIES-1:0]                      sq_data_ready,
    input logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word,
    input logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask,
    input logic [     SQ_ENTRIES-1:0][     WORD_WIDTH-1:0] sq_data,
    input logic [     SqPosWidth-1:0]                      sq_head,
    input logic [     SqPosWidth-1:0]                      sq_tail,
    input logic [     SQ_ENTRIES-1:0]                      sq_addr2_valid,
    input logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2,
    input logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2,
    input logic                                            resolve_valid,
    input logic                                            resolve_forwards,
    input logic                                            resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0]                      resolve_word,
    input logic [ BYTES_PER_WORD-1:0]                      resolve_byte_mask,
    input logic [     SqPosWidth-1:0]                      resolve_pos,
    input logic                                            ahead_valid,
    input logic [PAGE_WORD_WIDTH-1:0]                      ahead_page_word,
    input logic [ BYTES_PER_WORD-1:0]                      ahead_byte_mask,
    input logic [     SqPosWidth-1:0]                      ahead_pos,
    input logic [     SB_ENTRIES-1:0]                      sb_offer,
    input logic [     SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input logic [     SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input logic [     SB_ENTRIES-1:0][       LineBits-1:0] sb_data,
    input logic [     SB_ENTRIES-1:0][    SbRankWidth-1:0] sb_rank
);

  localparam int StageData = 1;

  flg_tlb_lookup_if tlb ();
  flg_dc_load_if dc ();
  flg_miss_if miss ();
  flg_lq_pipe_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) lq ();
  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) stlf ();
  flg_pmp_if pmp ();
  flg_uncached_load_if #(.LQ_ENTRIES(LQ_ENTRIES)) uncached ();
  flg_atomic_wb_if #(.LQ_ENTRIES(LQ_ENTRIES)) atomic_wb ();

  logic                                    issue_ready;
  logic                                    wb_valid;
  logic [LqIndexWidth-1:0]                 wb_lq_index;
  logic [ROB_ID_WIDTH-1:0]                 wb_rob_id;
  logic [  DEST_WIDTH-1:0]                 wb_dest;
  logic [        XLEN-1:0]                 wb_data;
  logic                                    wb_exception;
  logic [ CAUSE_WIDTH-1:0]                 wb_cause;
  logic [        XLEN-1:0]                 wb_tval;
  logic                                    wakeup_valid;
  logic [  DEST_WIDTH-1:0]                 wakeup_dest;
  logic                                    cancel_valid;
  logic [  DEST_WIDTH-1:0]                 cancel_dest;
  logic [             7:0]                 events;
  logic [  SB_ENTRIES-1:0][SB_ENTRIES-1:0] sb_older;

  // Answer the DTLB, the MSHRs and the LQ from free inputs
  assign tlb.hit                = tlb_hit;
  assign tlb.miss               = tlb_miss;
  assign tlb.miss_id_valid      = tlb_miss_id_valid;
  assign tlb.miss_id            = tlb_miss_id;
  assign tlb.page_fault         = tlb_page_fault;
  assign tlb.access_fault       = tlb_access_fault;
  assign tlb.ppn                = tlb_ppn;

  assign miss.result_valid      = miss_result_valid;
  assign miss.result_allocated  = miss_result_allocated;
  assign miss.result_merged     = miss_result_merged;
  assign miss.result_full       = miss_result_full;
  assign miss.result_mshr_id    = miss_result_mshr_id;

  assign lq.ag_lq_wrap          = ag_lq_wrap;
  assign lq.ag_size             = ag_size;
  assign lq.ag_unsigned         = ag_unsigned;
  assign lq.ag_dest             = ag_dest;
  assign lq.ag_rob_id           = ag_rob_id;
  assign lq.ag_sq_tail          = ag_sq_tail;
  assign lq.replay_claim        = replay_claim;
  assign lq.replay_valid        = replay_valid;
  assign lq.replay_lq_index     = replay_lq_index;
  assign lq.replay_va           = replay_va;
  assign lq.replay_alias_flip   = replay_alias_flip;
  assign lq.replay_fault        = replay_fault;
  assign lq.ag_dependence       = ag_dependence;

  // Leave atomics, uncached data and PMP rules to their own tests, and split loads to the split
  // proof
  assign lq.ag_atomic           = 1'b0;
  assign lq.replay_alias_flip2  = SPLIT && replay_alias_flip2;
  assign lq.replay_split_clean  = SPLIT && replay_split_clean;
  assign lq.replay_fault_second = SPLIT && replay_fault_second;
  assign lq.replay_split_slow   = SPLIT && replay_split_slow;

  assign pmp.machine_mode       = 1'b1;
  assign pmp.rule_on            = '0;
  assign pmp.rule_low           = '0;
  assign pmp.rule_high          = '0;
  assign pmp.rule_read          = '0;
  assign pmp.rule_write         = '0;
  assign pmp.rule_locked        = '0;

  assign uncached.data_valid    = 1'b0;
  assign uncached.data_lq_index = '0;
  assign uncached.data_word     = '0;

  assign atomic_wb.valid        = 1'b0;
  assign atomic_wb.pos          = '0;
  assign atomic_wb.rob_id       = '0;
  assign atomic_wb.dest         = '0;
  assign atomic_wb.data         = '0;
  assign atomic_wb.exception    = 1'b0;
  assign atomic_wb.cause        = '0;
  assign atomic_wb.tval         = '0;

  flg_load_pipe #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_pipe (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (issue_valid),
      .issue_ready       (issue_ready),
      .issue_lq_index    (issue_lq_index),
      .issue_base        (issue_base),
      .issue_offset      (issue_offset),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_lq_tail     (flush_lq_tail),
      .tlb               (tlb),
      .dc                (dc),
      .miss              (miss),
      .lq                (lq),
      .stlf              (stlf),
      .pmp               (pmp),
      .uncached          (uncached),
      .atomic_wb         (atomic_wb),
      .wb_valid          (wb_valid),
      .wb_lq_index       (wb_lq_index),
      .wb_rob_id         (wb_rob_id),
      .wb_dest           (wb_dest),
      .wb_data           (wb_data),
      .wb_exception      (wb_exception),
      .wb_cause          (wb_cause),
      .wb_tval           (wb_tval),
      .wakeup_valid      (wakeup_valid),
      .wakeup_dest       (wakeup_dest),
      .cancel_valid      (cancel_valid),
      .cancel_dest       (cancel_dest),
      .evt_issue         (events[0]),
      .evt_complete      (events[1]),
      .evt_replay        (events[2]),
      .evt_bank_conflict (events[3]),
      .evt_way_mispredict(events[4]),
      .evt_dtlb_miss     (events[5]),
      .evt_l1_miss       (events[6]),
      .evt_split         (events[7]),
      .train_valid       (),
      .train_lq_index    (),
      .train_sq_index    ()
  );

  // Use the first SB_USED store-buffer entries, as many as the SQ holds
  logic [SB_ENTRIES-1:0] sb_valid;

  assign sb_valid = {{(SB_ENTRIES - SB_USED) {1'b0}}, sb_offer[SB_USED-1:0]};

  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (sq_valid),
      .sq_wrap          (sq_wrap),
      .sq_addr_valid    (sq_addr_valid),
      .sq_data_ready    (sq_data_ready),
      .sq_word          (sq_word),
      .sq_byte_mask     (sq_byte_mask),
      .sq_data          (sq_data),
      .sq_head          (sq_head),
      .sq_addr2_valid   (sq_addr2_valid),
      .sq_word2         (sq_word2),
      .sq_byte_mask2    (sq_byte_mask2),
      .resolve_valid    (resolve_valid),
      .resolve_forwards (resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (ahead_valid),
      .ahead_page_word  (ahead_page_word),
      .ahead_byte_mask  (ahead_byte_mask),
      .ahead_pos        (ahead_pos),
      .sb_valid         (sb_valid),
      .sb_line          (sb_line),
      .sb_byte_mask     (sb_byte_mask),
      .sb_data          (sb_data),
      .sb_older         (sb_older),
      .port             (stlf)
  );

  // Read the pipe's port outputs through plain copies
  logic                                               dc_ag_valid;
  logic [         TAG_WIDTH-1:0]                      dc_data_ptag;
  logic                                               dc_data_valid;
  logic                                               dc_tlb_no_read;
  logic [          VA_WIDTH-1:0]                      dc_tlb_va;
  logic                                               dc_tlb_valid;
  logic [PIPE_SEARCH_STAGES-1:0][ BYTES_PER_WORD-1:0] lq_stage_byte_mask;
  logic [PIPE_SEARCH_STAGES-1:0]                      lq_stage_valid;
  logic [PIPE_SEARCH_STAGES-1:0][WORD_ADDR_WIDTH-1:0] lq_stage_word;
  logic                                               lq_wb_valid;
  logic [          PA_WIDTH-1:0]                      stlf_data_pa;
  logic                                               stlf_data_valid;
  logic [    BYTES_PER_WORD-1:0]                      stlf_tlb_byte_mask;
  logic [ PAGE_OFFSET_WIDTH-1:0]                      stlf_tlb_page_offset;
  logic [        SqPosWidth-1:0]                      stlf_tlb_sq_tail;
  logic                                               stlf_tlb_valid;
  logic [    BYTES_PER_WORD-1:0]                      stlf_wb_fwd_mask;
  logic                                               stlf_wb_wait;

  assign dc_ag_valid = dc.ag_valid;
  assign dc_data_ptag = dc.data_ptag;
  assign dc_data_valid = dc.data_valid;
  assign dc_tlb_no_read = dc.tlb_no_read;
  assign dc_tlb_va = dc.tlb_va;
  assign dc_tlb_valid = dc.tlb_valid;
  assign lq_stage_byte_mask = lq.stage_byte_mask;
  assign lq_stage_valid = lq.stage_valid;
  assign lq_stage_word = lq.stage_word;
  assign lq_wb_valid = lq.wb_valid;
  assign stlf_data_pa = stlf.data_pa;
  assign stlf_data_valid = stlf.data_valid;
  assign stlf_tlb_byte_mask = stlf.tlb_byte_mask;
  assign stlf_tlb_page_offset = stlf.tlb_page_offset;
  assign stlf_tlb_sq_tail = stlf.tlb_sq_tail;
  assign stlf_tlb_valid = stlf.tlb_valid;
  assign stlf_wb_fwd_mask = stlf.wb_fwd_mask;
  assign stlf_wb_wait = stlf.wb_wait;

  // Name the pass in the pipe's AG and DATA stages
  logic                      pipe_ag_take;
  logic                      pipe_ag_crosses;
  logic [  LqIndexWidth-1:0] pipe_data_index;
  logic [    SIZE_WIDTH-1:0] pipe_data_size;
  logic                      pipe_data_unsigned;
  logic [BYTES_PER_WORD-1:0] pipe_reread_fwd_mask;

  assign pipe_ag_take = u_pipe.ag_take;
  assign pipe_ag_crosses = u_pipe.ag_crosses;
  assign pipe_data_index = u_pipe.data_info_q.pos[LqIndexWidth-1:0];
  assign pipe_data_size = u_pipe.data_info_q.size;
  assign pipe_data_unsigned = u_pipe.data_info_q.is_unsigned;
  assign pipe_reread_fwd_mask = u_pipe.u_writeback.reread_fwd_mask_q;

  // Hold every stage free of split parts, which the proof leaves out. Stating this for each
  // stage lets the induction close.
  logic split_free;

  assign split_free = !u_pipe.second_pending_q && !u_pipe.second_gap_q &&
      !(u_pipe.tlb_valid_q && (u_pipe.tlb_info_q.split || u_pipe.tlb_info_q.second)) &&
      !(u_pipe.data_valid_q && (u_pipe.data_info_q.split || u_pipe.data_info_q.second)) &&
      !(u_pipe.u_writeback.wb_stage_valid_q &&
        (u_pipe.u_writeback.wb_split_q || u_pipe.u_writeback.wb_second_q)) &&
      !(u_pipe.u_writeback.reread_valid_q &&
        (u_pipe.u_writeback.reread_first_q || u_pipe.u_writeback.reread_second_q));

  always_comb begin
    if (!SPLIT && !rst) a_split_free : assert (split_free);
  end

  // Start in reset
  logic started;

  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  // Keep every pass inside one word, apart from the split proof
  always_comb begin
    if (!SPLIT && !rst && pipe_ag_take) assume (!pipe_ag_crosses);
  end

  // Pick the tracked byte and hold its memory value
  logic [PA_WIDTH-1:0] tracked_pa;
  logic [         7:0] memory;

  always_ff @(posedge clk) begin
    tracked_pa <= tracked_pa;
    if (memory_write) memory <= memory_value;
  end

  // Model the L1 load port with the timing of the data cache: the tag and data read launch in
  // the TLB stage, the tags compare in DATA, the word returns in WB, and a way mispredict
  // re-reads the hit way in the cycle after DATA and returns it a cycle later. A read returns
  // the tracked byte's memory value of its read cycle.
  logic                         l1_tlb_q;
  logic                         l1_tlb_cancel;
  logic                         l1_data_hit;
  logic                         l1_mispredict;
  logic                         l1_tlb_live;
  logic                         l1_tlb_read;
  logic                         l1_data_q;
  logic                         l1_data_read_q;
  logic                         l1_data_no_read_q;
  logic [PAGE_OFFSET_WIDTH-1:0] l1_data_offset_q;
  logic [                  7:0] l1_data_memory_q;
  logic                         l1_data_live;
  logic                         l1_data_match;
  logic                         l1_wb_q;
  logic                         l1_wb_match_q;
  logic [                  7:0] l1_wb_memory_q;
  logic                         l1_reread_q;
  logic                         l1_reread_match_q;
  logic                         l1_reread_out_q;
  logic                         l1_reread_out_match_q;
  logic [                  7:0] l1_reread_memory_q;
  logic                         l1_returns_tracked;
  logic [                  7:0] l1_tracked_value;

  assign dc.ag_grant = dc_ag_grant;
  assign l1_tlb_live = l1_tlb_q && dc_tlb_valid;
  assign l1_tlb_read = l1_tlb_live && dc_predict_ok && !dc_tlb_no_read;
  assign l1_tlb_cancel = l1_tlb_q && (dc_bank_cancel || l1_mispredict);
  assign dc.tlb_cancel = l1_tlb_cancel;

  assign l1_data_live = l1_data_q && dc_data_valid;
  assign l1_data_hit = l1_data_live && dc_hit;
  assign l1_mispredict = l1_data_hit && !l1_data_no_read_q && !(l1_data_read_q && dc_way_ok);
  assign dc.data_hit = l1_data_hit;
  assign dc.data_way = dc_way;
  assign dc.data_state = dc_state;
  assign dc.data_mispredict = l1_mispredict;
  assign l1_data_match = {dc_data_ptag, l1_data_offset_q[PAGE_OFFSET_WIDTH-1:3]} ==
      tracked_pa[PA_WIDTH-1:3];

  always_ff @(posedge clk) begin
    if (rst) begin
      l1_tlb_q        <= 1'b0;
      l1_data_q       <= 1'b0;
      l1_wb_q         <= 1'b0;
      l1_reread_q     <= 1'b0;
      l1_reread_out_q <= 1'b0;
    end else begin
      l1_tlb_q        <= dc_ag_valid && dc_ag_grant;
      l1_data_q       <= l1_tlb_live && !l1_tlb_cancel;
      l1_wb_q         <= l1_data_hit && !l1_mispredict && l1_data_read_q;
      l1_reread_q     <= l1_mispredict;
      l1_reread_out_q <= l1_reread_q;
    end
    if (l1_tlb_live) begin
      l1_data_read_q    <= l1_tlb_read;
      l1_data_no_read_q <= dc_tlb_no_read;
      l1_data_offset_q  <= dc_tlb_va[PAGE_OFFSET_WIDTH-1:0];
      l1_data_memory_q  <= memory;
    end
    l1_wb_match_q  <= l1_data_match;
    l1_wb_memory_q <= l1_data_memory_q;
    if (l1_mispredict) l1_reread_match_q <= l1_data_match;
    if (l1_reread_q) begin
      l1_reread_out_match_q <= l1_reread_match_q;
      l1_reread_memory_q    <= memory;
    end
  end

  assign dc.wb_data_valid   = l1_wb_q || l1_reread_out_q;
  assign l1_returns_tracked = l1_reread_out_q ? l1_reread_out_match_q : (l1_wb_q && l1_wb_match_q);
  assign l1_tracked_value   = l1_reread_out_q ? l1_reread_memory_q : l1_wb_memory_q;

  logic [WORD_WIDTH-1:0] l1_word;

  always_comb begin
    l1_word = dc_word;
    if (l1_returns_tracked) l1_word[8*tracked_pa[2:0]+:8] = l1_tracked_value;
  end

  assign dc.wb_data = l1_word;

  // Constrain the SQ and store buffer views and find the youngest older store to the tracked
  // byte, in the SQ by either part of a store, else in the store buffer
  logic                         tlb_valid_q;
  logic [PAGE_OFFSET_WIDTH-1:0] load_offset_q;
  logic [   BYTES_PER_WORD-1:0] load_mask_q;
  logic [       SQ_ENTRIES-1:0] late_resolve;
  logic                         ref_sq_hit;
  logic                         ref_sq_ready;
  logic                         ref_sq_second;
  logic                         ref_sq_announced;
  logic [                  7:0] ref_sq_byte;
  logic                         ref_sb_hit;
  logic [                  7:0] ref_sb_byte;
  logic                         load_tracked;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sq_view_env #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_env (
      .tlb_valid(stlf_tlb_valid),
      .tlb_page_offset(stlf_tlb_page_offset),
      .tlb_byte_mask(stlf_tlb_byte_mask),
      .tlb_sq_tail(stlf_tlb_sq_tail),
      .tracked_word(tracked_pa[PA_WIDTH-1:3]),
      .tracked_lane(tracked_pa[2:0]),
      .load_tail_q(),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign load_tracked = stlf_data_pa[PA_WIDTH-1:3] == tracked_pa[PA_WIDTH-1:3] &&
      load_mask_q[tracked_pa[2:0]];

  // Carry each DATA-stage pass's expectation to WB, and a cycle further for a re-read
  typedef struct packed {
    logic                    valid;
    logic                    tracked;
    logic                    from_sq;
    logic                    from_sb;
    logic                    from_second;
    logic                    from_resolving;
    logic                    second;
    logic [2:0]              offset;
    logic                    wait_data;
    logic [7:0]              store_byte;
    logic [LqIndexWidth-1:0] lq_index;
    logic [2:0]              position;
    logic [SIZE_WIDTH-1:0]   size;
    logic                    is_unsigned;
  } expect_t;

  expect_t expect_data;
  expect_t expect_wb_q;
  expect_t expect_reread_q;
  expect_t expect_now;

  always_comb begin
    expect_data.valid = stlf_data_valid && tlb_valid_q;
    expect_data.tracked = load_tracked;
    expect_data.from_sq = ref_sq_hit;
    expect_data.from_sb = !ref_sq_hit && ref_sb_hit;
    expect_data.from_second = ref_sq_hit && ref_sq_second;
    expect_data.from_resolving = ref_sq_hit && ref_sq_announced;
    expect_data.second = u_pipe.data_info_q.second;
    expect_data.offset = u_pipe.data_info_q.va[2:0];
    expect_data.wait_data = ref_sq_hit && !ref_sq_ready;
    expect_data.store_byte = ref_sq_hit ? ref_sq_byte : ref_sb_byte;
    expect_data.lq_index = pipe_data_index;
    expect_data.position = tracked_pa[2:0] - stlf_data_pa[2:0];
    expect_data.size = pipe_data_size;
    expect_data.is_unsigned = pipe_data_unsigned;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_wb_q.valid     <= 1'b0;
      expect_reread_q.valid <= 1'b0;
    end else begin
      expect_wb_q     <= expect_data;
      expect_reread_q <= expect_wb_q;
    end
  end

  assign expect_now = l1_reread_out_q ? expect_reread_q : expect_wb_q;

  // Follow the pass into the writeback register
  expect_t       expect_out_q;
  logic          l1_returns_out_q;
  logic    [7:0] l1_value_out_q;

  always_ff @(posedge clk) begin
    if (rst) expect_out_q.valid <= 1'b0;
    else expect_out_q <= expect_now;
    l1_returns_out_q <= l1_returns_tracked;
    l1_value_out_q   <= l1_tracked_value;
  end

  // Hold the first part of a split load from its WB stage, and its word again from its re-read.
  // A re-read of another load can return in the cycle of a first part's WB stage, so each
  // capture takes its own stage's expectation and L1 answer.
  expect_t       first_q;
  logic          first_returns_q;
  logic    [7:0] first_value_q;
  logic          first_from_wb;
  logic          first_from_reread;

  assign first_from_wb = u_pipe.u_writeback.wb_report && u_pipe.u_writeback.wb_first;
  assign first_from_reread = u_pipe.u_writeback.reread_live && u_pipe.u_writeback.reread_first_q;

  always_ff @(posedge clk) begin
    if (rst) first_q.valid <= 1'b0;
    else if (first_from_reread) first_q <= expect_reread_q;
    else if (first_from_wb) first_q <= expect_wb_q;
    if (first_from_reread) begin
      first_returns_q <= l1_reread_out_match_q;
      first_value_q   <= l1_reread_memory_q;
    end else if (first_from_wb) begin
      first_returns_q <= l1_wb_q && l1_wb_match_q;
      first_value_q   <= l1_wb_memory_q;
    end
  end

  // Tie the held first part to the design's, so that the induction closes: the same load and
  // offset, and once its word is final and the part done, the tracked byte's expected value
  logic held_valid;
  logic held_word_final;
  logic [7:0] held_byte;
  logic [7:0] first_expect_byte;

  assign held_valid = u_pipe.u_writeback.u_split_load.held_valid_q;
  assign held_word_final = u_pipe.u_writeback.u_split_load.held_done &&
      !(u_pipe.u_writeback.reread_valid_q && u_pipe.u_writeback.reread_first_q);
  assign held_byte = u_pipe.u_writeback.u_split_load.held_word_q[8*tracked_pa[2:0]+:8];
  assign first_expect_byte = (first_q.from_sq || first_q.from_sb) ? first_q.store_byte :
      first_value_q;

  always_comb begin
    if (SPLIT && !rst && held_valid) begin
      a_held_first :
      assert (!first_q.second && first_q.lq_index == u_pipe.u_writeback.held_pos_q[LqIndexWidth-1:0] &&
              first_q.offset == u_pipe.u_writeback.u_split_load.held_va_q[2:0]);
      if (held_word_final && first_q.valid && first_q.tracked)
        a_held_value :
        assert (!first_q.wait_data && (first_q.from_sq || first_q.from_sb || first_returns_q) &&
                held_byte == first_expect_byte);
    end
  end

  // Follow the held first part into the writeback register, because the part that writes back
  // reads the held one in its own cycle, in which a new first part may take its place
  expect_t       first_out_q;
  logic          first_returns_out_q;
  logic    [7:0] first_value_out_q;

  always_ff @(posedge clk) begin
    first_out_q         <= first_q;
    first_returns_out_q <= first_returns_q;
    first_value_out_q   <= first_value_q;
  end

  // Take the tracked byte of a split load from the part that holds it, placed above the first
  // part's bytes when the second part holds it
  expect_t       expect_final;
  logic          final_returns;
  logic    [7:0] final_value;

  always_comb begin
    expect_final  = expect_out_q;
    final_returns = l1_returns_out_q;
    final_value   = l1_value_out_q;
    if (expect_out_q.second && first_out_q.tracked) begin
      expect_final  = first_out_q;
      final_returns = first_returns_out_q;
      final_value   = first_value_out_q;
    end else if (expect_out_q.second) begin
      expect_final.position = tracked_pa[2:0] - first_out_q.offset;
    end
  end

  // Compare the written-back register with the youngest older store's byte, or with the
  // memory value that the L1 read, including the sign or zero extension above it
  logic [7:0] result_byte;
  logic [7:0] expect_byte;
  logic       result_top;
  logic       fill_ok;

  assign result_byte = wb_data[8*expect_final.position+:8];
  assign expect_byte = (expect_final.from_sq || expect_final.from_sb) ?
      expect_final.store_byte : final_value;
  assign result_top = expect_final.position == 3'((1 << expect_final.size) - 1);

  always_comb begin
    fill_ok = 1'b1;
    for (int bit_index = 8; bit_index < XLEN; bit_index++) begin
      if (bit_index >= 8 * (int'(expect_final.position) + 1) &&
          wb_data[bit_index] != (!expect_final.is_unsigned && expect_byte[7]))
        fill_ok = 1'b0;
    end
  end

  always_comb begin
    if (!rst && wb_valid && !wb_exception) begin
      a_value_pass : assert (expect_out_q.valid && wb_lq_index == expect_out_q.lq_index);
      if (expect_out_q.second)
        a_split_pair :
        assert (first_out_q.valid && !first_out_q.second &&
                first_out_q.lq_index == expect_out_q.lq_index);
      if (expect_final.valid && expect_final.tracked) begin
        a_no_stale_store : assert (!expect_final.wait_data);
        a_value_source : assert (expect_final.from_sq || expect_final.from_sb || final_returns);
        a_load_value : assert (result_byte == expect_byte);
        a_load_extend : assert (!result_top || fill_ok);
      end
    end
  end

  // Show a load whose older store resolved after its TLB stage to the ordering search
  logic late_match;

  always_comb begin
    late_match = 1'b0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (late_resolve[entry] && sq_word[entry] == stlf_data_pa[PA_WIDTH-1:3] &&
          |(sq_byte_mask[entry] & load_mask_q))
        late_match = 1'b1;
    end
    if (!rst && stlf_data_valid && tlb_valid_q && late_match) begin
      a_late_store_searched :
      assert (lq_stage_valid[StageData] &&
          lq_stage_word[StageData] == stlf_data_pa[PA_WIDTH-1:3] &&
          lq_stage_byte_mask[StageData] == load_mask_q);
    end
  end

  // Reach forwarding from either queue, from a split store's second part and from a store
  // resolving beside the TLB stage, a merge with the L1, a partial overlap that waits, and an
  // older store that resolves between the TLB and DATA stages
  logic wb_tracked;
  logic merged_forward_q;
  logic reread_out_q;

  always_ff @(posedge clk) begin
    merged_forward_q <= (l1_reread_out_q ? pipe_reread_fwd_mask : stlf_wb_fwd_mask) != '0;
    reread_out_q <= l1_reread_out_q;
  end

  assign wb_tracked = !rst && wb_valid && !wb_exception && expect_final.valid &&
      expect_final.tracked;

  always_comb begin
    c_forward_sq :
    cover (wb_tracked && expect_final.from_sq && result_top && expect_final.size != '0);
    c_forward_sb : cover (wb_tracked && expect_final.from_sb);
    c_forward_second : cover (wb_tracked && expect_final.from_second);
    c_forward_resolving : cover (wb_tracked && expect_final.from_resolving);
    c_value_l1 :
    cover (wb_tracked && !expect_final.from_sq && !expect_final.from_sb && merged_forward_q);
    c_value_reread : cover (wb_tracked && reread_out_q && merged_forward_q);
    c_partial_replay :
    cover (!rst && stlf_wb_wait && stlf_wb_fwd_mask != '0 && lq_wb_valid && !wb_valid);
    c_late_store :
    cover (!rst && stlf_data_valid && tlb_valid_q && late_match && lq_stage_valid[StageData]);
  end

  // Reach split loads with the tracked byte in either part
  always_comb begin
    if (SPLIT) begin
      c_split_first : cover (wb_tracked && expect_out_q.second && first_out_q.tracked);
      c_split_second : cover (wb_tracked && expect_out_q.second && !first_out_q.tracked);
    end
  end

  // Announce every resolving store a cycle ahead, as the store-address pipe does from its TLB stage
  logic                       ahead_valid_q;
  logic [PAGE_WORD_WIDTH-1:0] ahead_page_word_q;
  logic [ BYTES_PER_WORD-1:0] ahead_byte_mask_q;
  logic [     SqPosWidth-1:0] ahead_pos_q;

  always_ff @(posedge clk) begin
    ahead_valid_q     <= ahead_valid && !rst;
    ahead_page_word_q <= ahead_page_word;
    ahead_byte_mask_q <= ahead_byte_mask;
    ahead_pos_q       <= ahead_pos;
  end

  always_comb begin
    if (!rst && resolve_valid) begin
      assume (ahead_valid_q && ahead_pos_q == resolve_pos);
      assume (ahead_page_word_q == resolve_word[PAGE_WORD_WIDTH-1:0]);
      assume (ahead_byte_mask_q == resolve_byte_mask);
    end
  end

endmodule

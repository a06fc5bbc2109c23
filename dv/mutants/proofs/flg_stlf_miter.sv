// Forwarding port mutant miter with its load pipe

module flg_stlf_miter
  import flg_pkg::*;
#(
    localparam int LqEntries = 72,
    localparam int SqEntries = 48,
    localparam int SbEntries = 16,
    localparam int LqIndexWidth = $clog2(LqEntries),
    localparam int LineBits = LINE_BYTES * 8,
    localparam int UnitAnswerBits = 1024,
    localparam int PmpAnswerBits = 1 + PMP_ENTRIES * (2 * (PA_WIDTH - 2) + 5),
    localparam int AtomicAnswerBits = 512
) (
    input logic clk,
    input logic rst,

    input logic                        issue_valid,
    input logic [    LqIndexWidth-1:0] issue_lq_index,
    input logic [            XLEN-1:0] issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] issue_offset,
    input logic [     XLATE_WIDTH-1:0] xlate_mode,
    input logic                        flush_valid,
    input logic [      LqIndexWidth:0] flush_lq_tail,

    input logic [      SqEntries-1:0]                      sq_valid,
    input logic [      SqEntries-1:0]                      sq_wrap,
    input logic [      SqEntries-1:0]                      sq_addr_valid,
    input logic [      SqEntries-1:0]                      sq_data_ready,
    input logic [      SqEntries-1:0][WORD_ADDR_WIDTH-1:0] sq_word,
    input logic [      SqEntries-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask,
    input logic [      SqEntries-1:0][     WORD_WIDTH-1:0] sq_data,
    input logic [$clog2(SqEntries):0]                      sq_head,
    input logic [      SqEntries-1:0]                      sq_addr2_valid,
    input logic [      SqEntries-1:0][WORD_ADDR_WIDTH-1:0] sq_word2,
    input logic [      SqEntries-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2,

    input logic                       resolve_valid,
    input logic                       resolve_forwards,
    input logic                       resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [$clog2(SqEntries):0] resolve_pos,

    input logic [SbEntries-1:0]                      sb_valid,
    input logic [SbEntries-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input logic [SbEntries-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input logic [SbEntries-1:0][       LineBits-1:0] sb_data,
    input logic [SbEntries-1:0][      SbEntries-1:0] sb_older,

    input logic [UnitAnswerBits-1:0] unit_answers,
    input logic [PmpAnswerBits-1:0] pmp_answers,
    input logic [AtomicAnswerBits-1:0] atomic_answers
);

  flg_tlb_lookup_if tlb ();
  flg_dc_load_if dc ();
  flg_miss_if miss ();
  flg_lq_pipe_if #(
      .LQ_ENTRIES(LqEntries),
      .SQ_ENTRIES(SqEntries)
  ) lq ();
  flg_uncached_load_if #(.LQ_ENTRIES(LqEntries)) uncached ();
  flg_pmp_if pmp ();
  flg_atomic_wb_if #(.LQ_ENTRIES(LqEntries)) atomic_wb ();
  flg_stlf_if #(.SQ_ENTRIES(SqEntries)) stlf_gold ();
  flg_stlf_if #(.SQ_ENTRIES(SqEntries)) stlf_gate ();

  // Drive every other unit's answer to the pipe from a free input. An interface
  // member that nothing drives is read as a constant, so none is left undriven.
  assign {
      tlb.hit,
      tlb.miss,
      tlb.miss_id_valid,
      tlb.miss_id,
      tlb.page_fault,
      tlb.access_fault,
      tlb.ppn,
      dc.ag_grant,
      dc.tlb_cancel,
      dc.data_hit,
      dc.data_way,
      dc.data_mispredict,
      dc.data_state,
      dc.wb_data_valid,
      dc.wb_data,
      miss.result_valid,
      miss.result_allocated,
      miss.result_merged,
      miss.result_full,
      miss.result_mshr_id,
      lq.ag_lq_wrap,
      lq.ag_size,
      lq.ag_unsigned,
      lq.ag_dest,
      lq.ag_rob_id,
      lq.ag_sq_tail,
      lq.replay_claim,
      lq.replay_valid,
      lq.replay_lq_index,
      lq.replay_va,
      lq.replay_alias_flip,
      lq.replay_fault,
      lq.ag_atomic,
      lq.replay_alias_flip2,
      lq.replay_split_clean,
      lq.replay_fault_second,
      lq.replay_split_slow,
      lq.ag_dependence,
      uncached.data_valid,
      uncached.data_lq_index,
      uncached.data_word
  } = unit_answers;

  assign {
      pmp.machine_mode,
      pmp.rule_on,
      pmp.rule_low,
      pmp.rule_high,
      pmp.rule_read,
      pmp.rule_write,
      pmp.rule_locked
  } = pmp_answers;

  // Let the atomics unit claim the WB port in any cycle
  assign {
      atomic_wb.valid,
      atomic_wb.pos,
      atomic_wb.rob_id,
      atomic_wb.dest,
      atomic_wb.data,
      atomic_wb.exception,
      atomic_wb.cause,
      atomic_wb.tval
  } = atomic_answers;

  // verilator lint_off PINCONNECTEMPTY
  flg_load_pipe #(
      .LQ_ENTRIES(LqEntries),
      .SQ_ENTRIES(SqEntries),
      .PIPE_INDEX(0)
  ) u_pipe (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (issue_valid),
      .issue_ready       (),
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
      .stlf              (stlf_gold),
      .uncached          (uncached),
      .pmp               (pmp),
      .atomic_wb         (atomic_wb),
      .wb_valid          (),
      .wb_lq_index       (),
      .wb_rob_id         (),
      .wb_dest           (),
      .wb_data           (),
      .wb_exception      (),
      .wb_cause          (),
      .wb_tval           (),
      .wakeup_valid      (),
      .wakeup_dest       (),
      .cancel_valid      (),
      .cancel_dest       (),
      .evt_issue         (),
      .evt_complete      (),
      .evt_replay        (),
      .evt_bank_conflict (),
      .evt_way_mispredict(),
      .evt_dtlb_miss     (),
      .evt_l1_miss       (),
      .evt_split         ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Drive the gate copy from the same pipe
  assign stlf_gate.tlb_valid       = stlf_gold.tlb_valid;
  assign stlf_gate.tlb_page_offset = stlf_gold.tlb_page_offset;
  assign stlf_gate.tlb_byte_mask   = stlf_gold.tlb_byte_mask;
  assign stlf_gate.tlb_sq_tail     = stlf_gold.tlb_sq_tail;
  assign stlf_gate.data_valid      = stlf_gold.data_valid;
  assign stlf_gate.data_pa         = stlf_gold.data_pa;

  flg_stlf #(
      .SQ_ENTRIES(SqEntries),
      .SB_ENTRIES(SbEntries)
  ) gold (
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
      .sb_valid         (sb_valid),
      .sb_line          (sb_line),
      .sb_byte_mask     (sb_byte_mask),
      .sb_data          (sb_data),
      .sb_older         (sb_older),
      .port             (stlf_gold)
  );

  flg_stlf_gate #(
      .SQ_ENTRIES(SqEntries),
      .SB_ENTRIES(SbEntries)
  ) gate (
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
      .sb_valid         (sb_valid),
      .sb_line          (sb_line),
      .sb_byte_mask     (sb_byte_mask),
      .sb_data          (sb_data),
      .sb_older         (sb_older),
      .port             (stlf_gate)
  );

  // Start both copies from one power-up state
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (gold.data_stage_valid == gate.data_stage_valid);
      assume (gold.data_load_mask == gate.data_load_mask);
      assume (gold.data_older == gate.data_older);
      assume (gold.data_offset_bytes == gate.data_offset_bytes);
      assume (gold.data_no_read == gate.data_no_read);
      assume (gold.data_no_read_pos == gate.data_no_read_pos);
      assume (gold.data_offset_bytes2 == gate.data_offset_bytes2);
      assume (stlf_gold.wb_fwd_mask == stlf_gate.wb_fwd_mask);
      assume (stlf_gold.wb_fwd_data == stlf_gate.wb_fwd_data);
      assume (stlf_gold.wb_fwd_any == stlf_gate.wb_fwd_any);
      assume (stlf_gold.wb_fwd_oldest == stlf_gate.wb_fwd_oldest);
      assume (stlf_gold.wb_wait == stlf_gate.wb_wait);
      assume (stlf_gold.wb_wait_sq_pos == stlf_gate.wb_wait_sq_pos);
    end
  end

  // Every other result stays equal, and the forwarding flag is equal whenever the pipe
  // reports a pass to the LQ, the only cycles in which the LQ stores it
  always_comb begin
    assert (gold.data_stage_valid == gate.data_stage_valid);
    assert (gold.data_load_mask == gate.data_load_mask);
    assert (gold.data_older == gate.data_older);
    assert (gold.data_offset_bytes == gate.data_offset_bytes);
    assert (gold.data_no_read == gate.data_no_read);
    assert (gold.data_no_read_pos == gate.data_no_read_pos);
    assert (gold.data_offset_bytes2 == gate.data_offset_bytes2);
    assert (stlf_gold.tlb_no_read == stlf_gate.tlb_no_read);
    assert (stlf_gold.wb_fwd_mask == stlf_gate.wb_fwd_mask);
    assert (stlf_gold.wb_fwd_data == stlf_gate.wb_fwd_data);
    assert (stlf_gold.wb_fwd_oldest == stlf_gate.wb_fwd_oldest);
    assert (stlf_gold.wb_wait == stlf_gate.wb_wait);
    assert (stlf_gold.wb_wait_sq_pos == stlf_gate.wb_wait_sq_pos);
    assert (stlf_gold.resolve_valid == stlf_gate.resolve_valid);
    assert (stlf_gold.resolve_forwards == stlf_gate.resolve_forwards);
    assert (stlf_gold.resolve_word == stlf_gate.resolve_word);
    assert (stlf_gold.resolve_byte_mask == stlf_gate.resolve_byte_mask);
    assert (stlf_gold.resolve_sq_pos == stlf_gate.resolve_sq_pos);
    if (lq.wb_valid) assert (stlf_gold.wb_fwd_any == stlf_gate.wb_fwd_any);
    if (stlf_gold.wb_fwd_any != stlf_gate.wb_fwd_any) assert (!u_pipe.u_writeback.wb_stage_valid_q);
  end

  // Show that the pipe reaches WB with a forward after a reset, and that the copies differ
  logic seen_reset = 1'b0;

  always_ff @(posedge clk) if (rst) seen_reset <= 1'b1;

  always_comb begin
    cover (seen_reset && !rst && lq.wb_valid && stlf_gold.wb_fwd_any && lq.wb_fwd_any);
    cover (seen_reset && !rst && stlf_gold.wb_fwd_any != stlf_gate.wb_fwd_any);
  end

endmodule

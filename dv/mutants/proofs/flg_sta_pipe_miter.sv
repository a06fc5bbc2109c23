// Store-address pipe mutant miter

module flg_sta_pipe_miter
  import flg_pkg::*;
#(
    localparam int SqEntries    = 48,
    localparam int SqIndexWidth = $clog2(SqEntries),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int UnitWidth    = PA_WIDTH - 2
) (
    input logic clk,
    input logic rst,

    input logic                        issue_valid,
    input logic [    SqIndexWidth-1:0] issue_sq_index,
    input logic [            XLEN-1:0] issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] issue_offset,
    input logic                        issue_block,
    input logic                        issue_entry_wrap,
    input logic [      SIZE_WIDTH-1:0] issue_entry_size,
    input logic                        issue_entry_sfence,
    input logic                        issue_entry_reads,
    input logic                        issue_entry_atomic,
    input logic [     XLATE_WIDTH-1:0] xlate_mode,
    input logic                        flush_valid,
    input logic [      SqPosWidth-1:0] flush_sq_tail,

    input logic                          tlb_hit,
    input logic                          tlb_miss,
    input logic                          tlb_miss_id_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] tlb_miss_id,
    input logic                          tlb_page_fault,
    input logic                          tlb_access_fault,
    input logic [         PPN_WIDTH-1:0] tlb_ppn,

    input logic                                  pmp_machine_mode,
    input logic [PMP_ENTRIES-1:0]                pmp_rule_on,
    input logic [PMP_ENTRIES-1:0][UnitWidth-1:0] pmp_rule_low,
    input logic [PMP_ENTRIES-1:0][  UnitWidth:0] pmp_rule_high,
    input logic [PMP_ENTRIES-1:0]                pmp_rule_read,
    input logic [PMP_ENTRIES-1:0]                pmp_rule_write,
    input logic [PMP_ENTRIES-1:0]                pmp_rule_locked
);

  typedef struct packed {
    logic                       issue_ready;
    logic                       tlb_valid;
    logic [VA_WIDTH-1:0]        tlb_va;
    logic                       tlb_is_store;
    logic                       resolve_valid;
    logic                       resolve_shown;
    logic [SqPosWidth-1:0]      resolve_pos;
    logic                       resolve_sfence;
    logic                       resolve_fault;
    logic [WORD_ADDR_WIDTH-1:0] resolve_word;
    logic [BYTES_PER_WORD-1:0]  resolve_byte_mask;
    logic [2:0]                 resolve_offset;
    logic                       resolve_va_bit;
    logic                       resolve_split;
    logic                       resolve_second;
    logic                       resolve_uncached;
    logic                       first_part_valid;
    logic                       done_valid;
    logic [SqIndexWidth-1:0]    done_sq_index;
    logic                       done_exception;
    logic [CAUSE_WIDTH-1:0]     done_cause;
    logic [VA_WIDTH-1:0]        done_tval;
    logic                       busy;
    logic                       evt_split;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  flg_tlb_lookup_if tlb_gold ();
  flg_tlb_lookup_if tlb_gate ();
  flg_pmp_if pmp ();

  // Give both copies the same DTLB answer and PMP rules from free inputs
  assign tlb_gold.hit           = tlb_hit;
  assign tlb_gold.miss          = tlb_miss;
  assign tlb_gold.miss_id_valid = tlb_miss_id_valid;
  assign tlb_gold.miss_id       = tlb_miss_id;
  assign tlb_gold.page_fault    = tlb_page_fault;
  assign tlb_gold.access_fault  = tlb_access_fault;
  assign tlb_gold.ppn           = tlb_ppn;
  assign tlb_gate.hit           = tlb_hit;
  assign tlb_gate.miss          = tlb_miss;
  assign tlb_gate.miss_id_valid = tlb_miss_id_valid;
  assign tlb_gate.miss_id       = tlb_miss_id;
  assign tlb_gate.page_fault    = tlb_page_fault;
  assign tlb_gate.access_fault  = tlb_access_fault;
  assign tlb_gate.ppn           = tlb_ppn;

  assign pmp.machine_mode       = pmp_machine_mode;
  assign pmp.rule_on            = pmp_rule_on;
  assign pmp.rule_low           = pmp_rule_low;
  assign pmp.rule_high          = pmp_rule_high;
  assign pmp.rule_read          = pmp_rule_read;
  assign pmp.rule_write         = pmp_rule_write;
  assign pmp.rule_locked        = pmp_rule_locked;

  assign gold_out.tlb_valid     = tlb_gold.valid;
  assign gold_out.tlb_va        = tlb_gold.va;
  assign gold_out.tlb_is_store  = tlb_gold.is_store;
  assign gate_out.tlb_valid     = tlb_gate.valid;
  assign gate_out.tlb_va        = tlb_gate.va;
  assign gate_out.tlb_is_store  = tlb_gate.is_store;

  flg_sta_pipe #(
      .SQ_ENTRIES(SqEntries)
  ) gold (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (issue_valid),
      .issue_ready       (gold_out.issue_ready),
      .issue_sq_index    (issue_sq_index),
      .issue_base        (issue_base),
      .issue_offset      (issue_offset),
      .issue_block       (issue_block),
      .issue_entry_wrap  (issue_entry_wrap),
      .issue_entry_size  (issue_entry_size),
      .issue_entry_sfence(issue_entry_sfence),
      .issue_entry_reads (issue_entry_reads),
      .issue_entry_atomic(issue_entry_atomic),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_sq_tail     (flush_sq_tail),
      .tlb               (tlb_gold),
      .pmp               (pmp),
      .resolve_valid     (gold_out.resolve_valid),
      .resolve_shown     (gold_out.resolve_shown),
      .resolve_pos       (gold_out.resolve_pos),
      .resolve_sfence    (gold_out.resolve_sfence),
      .resolve_fault     (gold_out.resolve_fault),
      .resolve_word      (gold_out.resolve_word),
      .resolve_byte_mask (gold_out.resolve_byte_mask),
      .resolve_offset    (gold_out.resolve_offset),
      .resolve_va_bit    (gold_out.resolve_va_bit),
      .resolve_split     (gold_out.resolve_split),
      .resolve_second    (gold_out.resolve_second),
      .resolve_uncached  (gold_out.resolve_uncached),
      .first_part_valid  (gold_out.first_part_valid),
      .done_valid        (gold_out.done_valid),
      .done_sq_index     (gold_out.done_sq_index),
      .done_exception    (gold_out.done_exception),
      .done_cause        (gold_out.done_cause),
      .done_tval         (gold_out.done_tval),
      .busy              (gold_out.busy),
      .evt_split         (gold_out.evt_split)
  );

  flg_sta_pipe_gate #(
      .SQ_ENTRIES(SqEntries)
  ) gate (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (issue_valid),
      .issue_ready       (gate_out.issue_ready),
      .issue_sq_index    (issue_sq_index),
      .issue_base        (issue_base),
      .issue_offset      (issue_offset),
      .issue_block       (issue_block),
      .issue_entry_wrap  (issue_entry_wrap),
      .issue_entry_size  (issue_entry_size),
      .issue_entry_sfence(issue_entry_sfence),
      .issue_entry_reads (issue_entry_reads),
      .issue_entry_atomic(issue_entry_atomic),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_sq_tail     (flush_sq_tail),
      .tlb               (tlb_gate),
      .pmp               (pmp),
      .resolve_valid     (gate_out.resolve_valid),
      .resolve_shown     (gate_out.resolve_shown),
      .resolve_pos       (gate_out.resolve_pos),
      .resolve_sfence    (gate_out.resolve_sfence),
      .resolve_fault     (gate_out.resolve_fault),
      .resolve_word      (gate_out.resolve_word),
      .resolve_byte_mask (gate_out.resolve_byte_mask),
      .resolve_offset    (gate_out.resolve_offset),
      .resolve_va_bit    (gate_out.resolve_va_bit),
      .resolve_split     (gate_out.resolve_split),
      .resolve_second    (gate_out.resolve_second),
      .resolve_uncached  (gate_out.resolve_uncached),
      .first_part_valid  (gate_out.first_part_valid),
      .done_valid        (gate_out.done_valid),
      .done_sq_index     (gate_out.done_sq_index),
      .done_exception    (gate_out.done_exception),
      .done_cause        (gate_out.done_cause),
      .done_tval         (gate_out.done_tval),
      .busy              (gate_out.busy),
      .evt_split         (gate_out.evt_split)
  );

  // Start both copies from one power-up state, then reset them
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst);
      assume (gold.tlb_stage_valid == gate.tlb_stage_valid);
      assume (gold.tlb_stage_op == gate.tlb_stage_op);
      assume (gold.tlb_stage_missed == gate.tlb_stage_missed);
      assume (gold.tlb_stage_wait == gate.tlb_stage_wait);
      assume (gold.skid_valid == gate.skid_valid);
      assume (gold.skid_op == gate.skid_op);
      assume (gold.third_valid == gate.third_valid);
      assume (gold.third_op == gate.third_op);
      assume (gold.third_ppn == gate.third_ppn);
      assume (gold.third_pmp_allowed == gate.third_pmp_allowed);
      assume (gold.fourth_valid == gate.fourth_valid);
      assume (gold.fourth_pos == gate.fourth_pos);
      assume (gold.fourth_sfence == gate.fourth_sfence);
      assume (gold.fourth_split == gate.fourth_split);
      assume (gold.fourth_second == gate.fourth_second);
      assume (gold.fourth_fault == gate.fourth_fault);
      assume (gold.fourth_cause == gate.fourth_cause);
      assume (gold.fourth_va == gate.fourth_va);
      assume (gold.second_pending_q == gate.second_pending_q);
      assume (gold.second_base_q == gate.second_base_q);
      assume (gold.first_fault_q == gate.first_fault_q);
      assume (gold.first_cause_q == gate.first_cause_q);
      assume (gold.first_va_q == gate.first_va_q);
      assume (gold.issue_ready_q == gate.issue_ready_q);
    end
  end

  // Every register but the missed flag stays equal, the flag too while its stage holds a store,
  // and every output once the first reset has been applied
  always_comb begin
    assert (gold.tlb_stage_valid == gate.tlb_stage_valid);
    assert (gold.tlb_stage_op == gate.tlb_stage_op);
    assert (gold.tlb_stage_wait == gate.tlb_stage_wait);
    assert (gold.skid_valid == gate.skid_valid);
    assert (gold.skid_op == gate.skid_op);
    assert (gold.third_valid == gate.third_valid);
    assert (gold.third_op == gate.third_op);
    assert (gold.third_ppn == gate.third_ppn);
    assert (gold.third_pmp_allowed == gate.third_pmp_allowed);
    assert (gold.fourth_valid == gate.fourth_valid);
    assert (gold.fourth_pos == gate.fourth_pos);
    assert (gold.fourth_sfence == gate.fourth_sfence);
    assert (gold.fourth_split == gate.fourth_split);
    assert (gold.fourth_second == gate.fourth_second);
    assert (gold.fourth_fault == gate.fourth_fault);
    assert (gold.fourth_cause == gate.fourth_cause);
    assert (gold.fourth_va == gate.fourth_va);
    assert (gold.second_pending_q == gate.second_pending_q);
    assert (gold.second_base_q == gate.second_base_q);
    assert (gold.first_fault_q == gate.first_fault_q);
    assert (gold.first_cause_q == gate.first_cause_q);
    assert (gold.first_va_q == gate.first_va_q);
    assert (gold.issue_ready_q == gate.issue_ready_q);
    if (gold.tlb_stage_valid) assert (gold.tlb_stage_missed == gate.tlb_stage_missed);
    if (!first_cycle) assert (gold_out == gate_out);
  end

  // Show a cycle where the flags differ and a store completing
  always_comb begin
    cover (!first_cycle && gold.tlb_stage_missed != gate.tlb_stage_missed);
    cover (!first_cycle && !rst && gold_out.done_valid && !gold_out.done_exception);
  end

endmodule

// Store-address pipe

module flg_sta_pipe
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    parameter  int RETRY_WAIT   = 4,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Issue
    input  logic                        issue_valid,
    output logic                        issue_ready,
    input  logic [    SqIndexWidth-1:0] issue_sq_index,
    input  logic [            XLEN-1:0] issue_base,
    input  logic [OFFSET_IMM_WIDTH-1:0] issue_offset,
    input  logic                        issue_block,

    // Entry fields at the issue index
    input logic                  issue_entry_wrap,
    input logic [SIZE_WIDTH-1:0] issue_entry_size,
    input logic                  issue_entry_sfence,
    input logic                  issue_entry_reads,

    input logic [XLATE_WIDTH-1:0] xlate_mode,
    input logic                   flush_valid,
    input logic [ SqPosWidth-1:0] flush_sq_tail,

    flg_tlb_lookup_if.requester tlb,
    flg_pmp_if.check            pmp,

    // Third cycle
    output logic                       resolve_valid,
    output logic [     SqPosWidth-1:0] resolve_pos,
    output logic                       resolve_sfence,
    output logic                       resolve_fault,
    output logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    output logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    output logic [                2:0] resolve_offset,
    output logic                       resolve_va_bit,

    // Fourth cycle
    output logic                    done_valid,
    output logic [SqIndexWidth-1:0] done_sq_index,
    output logic                    done_exception,
    output logic [ CAUSE_WIDTH-1:0] done_cause,
    output logic [    VA_WIDTH-1:0] done_tval,

    output logic busy
);

  localparam int RetryWidth = $clog2(RETRY_WAIT + 1);

  typedef struct packed {
    logic [SqPosWidth-1:0]  pos;
    logic [VA_WIDTH-1:0]    va;
    logic [SIZE_WIDTH-1:0]  size;
    logic                   sfence;
    logic                   reads;
    logic                   fault;
    logic [CAUSE_WIDTH-1:0] cause;
  } sta_op_t;

  function automatic logic pos_older(input logic [SqPosWidth-1:0] a,
                                     input logic [SqPosWidth-1:0] b);
    if (a[SqIndexWidth] == b[SqIndexWidth]) return a[SqIndexWidth-1:0] < b[SqIndexWidth-1:0];
    return a[SqIndexWidth-1:0] > b[SqIndexWidth-1:0];
  endfunction

  // A flush to the tail of a full SQ keeps the head entry, a whole ring behind that tail
  function automatic logic discarded(input logic [SqPosWidth-1:0] pos);
    if (pos[SqIndexWidth-1:0] == flush_sq_tail[SqIndexWidth-1:0])
      return flush_valid && pos[SqIndexWidth] == flush_sq_tail[SqIndexWidth];
    return flush_valid && !pos_older(pos, flush_sq_tail);
  endfunction

  function automatic logic [BYTES_PER_WORD-1:0] size_mask(input logic [2:0] offset,
                                                          input logic [SIZE_WIDTH-1:0] size);
    logic [BYTES_PER_WORD-1:0] bytes;
    bytes = BYTES_PER_WORD'((9'd1 << (4'd1 << size)) - 9'd1);
    return bytes << offset;
  endfunction

  // Generate the address
  sta_op_t        ag_op;
  logic    [63:0] ag_va;
  logic    [ 3:0] ag_end;

  always_comb begin
    ag_va = issue_base + XLEN'($signed(issue_offset));
    ag_end = {1'b0, ag_va[2:0]} + (4'd1 << issue_entry_size);

    ag_op = '0;
    ag_op.pos = {issue_entry_wrap, issue_sq_index};
    ag_op.va = ag_va;
    ag_op.size = issue_entry_size;
    ag_op.sfence = issue_entry_sfence;
    ag_op.reads = issue_entry_reads;

    // Check alignment, then the canonical form for the current mode
    if (!issue_entry_sfence) begin
      if (ag_end > 4'd8) begin
        ag_op.fault = 1'b1;
        ag_op.cause = CAUSE_STORE_MISALIGNED;
      end else if (xlate_mode == XLATE_SV39 && ag_va[63:38] != {26{ag_va[38]}}) begin
        ag_op.fault = 1'b1;
        ag_op.cause = CAUSE_STORE_PAGE_FAULT;
      end else if (xlate_mode == XLATE_SV48 && ag_va[63:47] != {17{ag_va[47]}}) begin
        ag_op.fault = 1'b1;
        ag_op.cause = CAUSE_STORE_PAGE_FAULT;
      end else if (xlate_mode == XLATE_BARE && ag_va[63:PA_WIDTH] != '0) begin
        ag_op.fault = 1'b1;
        ag_op.cause = CAUSE_STORE_ACCESS;
      end
    end
  end

  // TLB stage, its skid slot and the third and fourth cycles
  logic                      tlb_stage_valid;
  sta_op_t                   tlb_stage_op;
  logic                      tlb_stage_missed;
  logic    [ RetryWidth-1:0] tlb_stage_wait;
  logic                      skid_valid;
  sta_op_t                   skid_op;
  logic                      third_valid;
  sta_op_t                   third_op;
  logic    [  PPN_WIDTH-1:0] third_ppn;
  logic                      fourth_valid;
  logic    [ SqPosWidth-1:0] fourth_pos;
  logic                      fourth_sfence;
  logic                      fourth_fault;
  logic    [CAUSE_WIDTH-1:0] fourth_cause;
  logic    [   VA_WIDTH-1:0] fourth_va;

  logic                      issue_fire;
  logic                      lookup;
  logic                      lookup_done;
  logic                      tlb_advance;
  sta_op_t                   tlb_result_op;

  // Hold ready high through reset and mask it, so the first cycle after reset accepts an issue
  logic                      issue_ready_q;

  assign issue_ready = issue_ready_q && !rst;
  assign issue_fire  = issue_valid && issue_ready;

  // Look up once, then again after each retry wait
  always_comb begin
    lookup = tlb_stage_valid && !tlb_stage_op.fault && !tlb_stage_op.sfence &&
        (!tlb_stage_missed || tlb_stage_wait == '0) && !discarded(tlb_stage_op.pos);
    lookup_done = lookup && (tlb.hit || tlb.page_fault || tlb.access_fault);
    tlb_advance = tlb_stage_valid && (tlb_stage_op.fault || tlb_stage_op.sfence || lookup_done);

    tlb_result_op = tlb_stage_op;
    if (lookup && tlb.page_fault) begin
      tlb_result_op.fault = 1'b1;
      tlb_result_op.cause = CAUSE_STORE_PAGE_FAULT;
    end else if (lookup && tlb.access_fault) begin
      tlb_result_op.fault = 1'b1;
      tlb_result_op.cause = CAUSE_STORE_ACCESS;
    end
  end

  assign tlb.valid    = lookup && !rst;
  assign tlb.va       = tlb_stage_op.va;
  assign tlb.is_store = 1'b1;

  // Move the TLB stage and its skid slot
  logic tlb_stage_valid_next;
  logic tlb_stage_missed_next;
  logic skid_valid_next;
  sta_op_t incoming_op;

  assign incoming_op = skid_valid ? skid_op : ag_op;

  always_comb begin
    tlb_stage_valid_next = tlb_stage_valid;
    tlb_stage_missed_next = tlb_stage_missed;
    skid_valid_next = skid_valid;
    if (tlb_advance || !tlb_stage_valid) begin
      tlb_stage_valid_next = skid_valid || issue_fire;
      tlb_stage_missed_next = 1'b0;
      skid_valid_next = 1'b0;
    end else begin
      if (lookup) tlb_stage_missed_next = 1'b1;
      if (issue_fire) skid_valid_next = 1'b1;
    end
    if (tlb_stage_valid_next && discarded(
            (tlb_advance || !tlb_stage_valid) ? incoming_op.pos : tlb_stage_op.pos
        ))
      tlb_stage_valid_next = 1'b0;
    if (skid_valid_next && discarded(incoming_op.pos)) skid_valid_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_stage_valid <= 1'b0;
      tlb_stage_missed <= 1'b0;
      tlb_stage_wait <= '0;
      skid_valid <= 1'b0;
      issue_ready_q <= 1'b1;
    end else begin
      tlb_stage_valid <= tlb_stage_valid_next;
      tlb_stage_missed <= tlb_stage_missed_next;
      skid_valid <= skid_valid_next;
      if (lookup) tlb_stage_wait <= RetryWidth'(RETRY_WAIT);
      else if (tlb_stage_wait != '0) tlb_stage_wait <= tlb_stage_wait - 1'b1;
      issue_ready_q <= !issue_block && !skid_valid_next &&
          !(tlb_stage_valid_next && tlb_stage_missed_next);
    end
  end

  always_ff @(posedge clk) begin
    if (tlb_advance || !tlb_stage_valid) tlb_stage_op <= incoming_op;
    if (issue_fire && tlb_stage_valid && !tlb_advance) skid_op <= ag_op;
  end

  logic [WORD_ADDR_WIDTH-1:0] third_word;
  logic [ BYTES_PER_WORD-1:0] third_byte_mask;
  logic                       third_pmp_allowed;
  logic                       third_pmp_fault;

  // Register the third and fourth cycles
  always_ff @(posedge clk) begin
    if (rst) begin
      third_valid  <= 1'b0;
      fourth_valid <= 1'b0;
    end else begin
      third_valid  <= tlb_advance && !discarded(tlb_stage_op.pos);
      fourth_valid <= third_valid && !discarded(third_op.pos);
    end
  end

  always_ff @(posedge clk) begin
    if (tlb_advance) begin
      third_op  <= tlb_result_op;
      third_ppn <= tlb.ppn;
    end
    if (third_valid) begin
      fourth_pos    <= third_op.pos;
      fourth_sfence <= third_op.sfence;
      fourth_fault  <= third_op.fault || third_pmp_fault;
      fourth_cause  <= third_op.fault ? third_op.cause : CAUSE_STORE_ACCESS;
      fourth_va     <= third_op.va;
    end
  end

  // Resolve in the third cycle

  assign third_word = {third_ppn, third_op.va[PAGE_OFFSET_WIDTH-1:3]};
  assign third_byte_mask = size_mask(third_op.va[2:0], third_op.size);

  // Check the PMP rules, with read permission too for an AMO
  flg_pmp u_pmp (
      .rules      (pmp),
      .word       (third_word),
      .byte_mask  (third_byte_mask),
      .needs_read (third_op.reads),
      .needs_write(1'b1),
      .allowed    (third_pmp_allowed)
  );

  assign third_pmp_fault = !third_op.sfence && !third_op.fault && !third_pmp_allowed;

  assign resolve_valid = third_valid && !discarded(third_op.pos);
  assign resolve_pos = third_op.pos;
  assign resolve_sfence = third_op.sfence;
  assign resolve_fault = third_op.fault || third_pmp_fault;
  // Keep the VPN of an SFENCE.VMA operand in the word field
  assign resolve_word = third_op.sfence ?
      WORD_ADDR_WIDTH'(third_op.va[VA_WIDTH-1:PAGE_OFFSET_WIDTH]) : third_word;
  assign resolve_byte_mask = third_byte_mask;
  assign resolve_offset = third_op.va[2:0];
  assign resolve_va_bit = third_op.va[SET_WIDTH+LINE_OFFSET_WIDTH-1];

  // Complete in the fourth cycle
  assign done_valid = fourth_valid && !fourth_sfence && !discarded(fourth_pos);
  assign done_sq_index = fourth_pos[SqIndexWidth-1:0];
  assign done_exception = fourth_fault;
  assign done_cause = fourth_cause;
  assign done_tval = fourth_va;

  assign busy = tlb_stage_valid || skid_valid || third_valid || fourth_valid;

endmodule

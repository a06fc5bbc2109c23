// Store-address pipe

module flg_sta_pipe
  import flg_pkg::*;
#(
    parameter  int                                          SQ_ENTRIES   = 48,
    parameter  int                                          RETRY_WAIT   = 4,
    parameter  logic [PMA_REGIONS-1:0][       PA_WIDTH-1:0] PMA_BASE     = PMA_BASE_DEFAULT,
    parameter  logic [PMA_REGIONS-1:0][       PA_WIDTH-1:0] PMA_LIMIT    = PMA_LIMIT_DEFAULT,
    parameter  logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS    = PMA_CLASS_DEFAULT,
    localparam int                                          SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int                                          SqPosWidth   = SqIndexWidth + 1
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
    input logic                  issue_entry_atomic,

    input logic [XLATE_WIDTH-1:0] xlate_mode,
    input logic                   flush_valid,
    input logic [ SqPosWidth-1:0] flush_sq_tail,

    flg_tlb_lookup_if.requester tlb,
    flg_pmp_if.check            pmp,

    // Third cycle
    output logic                       resolve_valid,
    output logic                       resolve_shown,
    output logic [     SqPosWidth-1:0] resolve_pos,
    output logic                       resolve_sfence,
    output logic                       resolve_fault,
    output logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    output logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    output logic [                2:0] resolve_offset,
    output logic                       resolve_va_bit,
    output logic                       resolve_split,
    output logic                       resolve_second,
    output logic                       resolve_uncached,

    // TLB stage, which resolves in the next cycle if it advances
    output logic                       ahead_valid,
    output logic [     SqPosWidth-1:0] ahead_pos,
    output logic [PAGE_WORD_WIDTH-1:0] ahead_page_word,
    output logic [ BYTES_PER_WORD-1:0] ahead_byte_mask,

    // Fourth cycle
    output logic                    first_part_valid,
    output logic                    done_valid,
    output logic [SqIndexWidth-1:0] done_sq_index,
    output logic                    done_exception,
    output logic [ CAUSE_WIDTH-1:0] done_cause,
    output logic [    VA_WIDTH-1:0] done_tval,

    output logic busy,
    output logic evt_split
);

  localparam int RetryWidth = $clog2(RETRY_WAIT + 1);

  typedef struct packed {
    logic [SqPosWidth-1:0]     pos;
    logic [VA_WIDTH-1:0]       va;
    logic [SIZE_WIDTH-1:0]     size;
    logic                      sfence;
    logic                      reads;
    logic                      atomic;
    logic                      split;
    logic                      second;
    logic [BYTES_PER_WORD-1:0] byte_mask;
    logic                      fault;
    logic [CAUSE_WIDTH-1:0]    cause;
  } sta_op_t;

  function automatic logic discarded(input logic [SqPosWidth-1:0] pos);
    return position_flushed(flush_valid, QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
                            QUEUE_POS_MAX_WIDTH'(pos), SqIndexWidth);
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
  logic           ag_unaligned;

  always_comb begin
    ag_va  = issue_base + XLEN'($signed(issue_offset));
    ag_end = {1'b0, ag_va[2:0]} + (4'd1 << issue_entry_size);
    unique case (issue_entry_size)
      SIZE_BYTE: ag_unaligned = 1'b0;
      SIZE_HALF: ag_unaligned = ag_va[0];
      SIZE_WORD: ag_unaligned = |ag_va[1:0];
      default:   ag_unaligned = |ag_va[2:0];
    endcase

    ag_op = '0;
    ag_op.pos = {issue_entry_wrap, issue_sq_index};
    ag_op.va = ag_va;
    ag_op.size = issue_entry_size;
    ag_op.sfence = issue_entry_sfence;
    ag_op.reads = issue_entry_reads;
    ag_op.atomic = issue_entry_atomic;
    ag_op.byte_mask = size_mask(ag_va[2:0], issue_entry_size);

    // Split a store that crosses its word. An atomic must be naturally aligned.
    ag_op.split = !issue_entry_sfence && !issue_entry_atomic && ag_end > 4'd8;

    // Check alignment, then the canonical form for the current mode
    if (!issue_entry_sfence) begin
      if (issue_entry_atomic && ag_unaligned) begin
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
  logic                          tlb_stage_valid;
  sta_op_t                       tlb_stage_op;
  logic                          tlb_stage_missed;
  logic    [     RetryWidth-1:0] tlb_stage_wait;
  logic                          skid_valid;
  sta_op_t                       skid_op;
  logic                          third_valid;
  sta_op_t                       third_op;
  logic    [      PPN_WIDTH-1:0] third_ppn;
  logic                          fourth_valid;
  logic    [     SqPosWidth-1:0] fourth_pos;
  logic                          fourth_sfence;
  logic                          fourth_split;
  logic                          fourth_second;
  logic                          fourth_fault;
  logic    [    CAUSE_WIDTH-1:0] fourth_cause;
  logic    [       VA_WIDTH-1:0] fourth_va;

  // Second part of a split store, and the first part's fault
  logic                          second_pending_q;
  sta_op_t                       second_base_q;
  logic                          first_fault_q;
  logic    [    CAUSE_WIDTH-1:0] first_cause_q;
  logic    [       VA_WIDTH-1:0] first_va_q;

  logic                          issue_fire;
  logic                          inject;
  logic                          arrive;
  sta_op_t                       arrive_op;
  sta_op_t                       second_op;
  logic                          first_failed;
  logic                          skip_second;
  logic                          lookup;
  logic                          lookup_done;
  logic                          tlb_advance;
  sta_op_t                       tlb_result_op;

  logic    [WORD_ADDR_WIDTH-1:0] third_word;
  logic                          third_first;
  logic                          third_pmp_allowed;
  logic                          third_pma_checked;
  logic                          third_pma_fault;
  logic                          third_pma_cacheable;
  logic                          third_check_fault;

  // Hold ready high through reset and mask it, so the first cycle after reset accepts an issue
  logic                          issue_ready_q;

  assign issue_ready = issue_ready_q && !rst;
  assign issue_fire  = issue_valid && issue_ready;

  // Build the second part from the first part's registered address
  logic [      VA_WIDTH-1:0] second_va;
  logic [BYTES_PER_WORD-1:0] second_byte_mask;
  logic                      second_fault;
  logic [   CAUSE_WIDTH-1:0] second_cause;

  flg_split u_split (
      .first_va        (second_base_q.va),
      .size            (second_base_q.size),
      .xlate_mode      (xlate_mode),
      .is_store        (1'b1),
      .second_va       (second_va),
      .second_byte_mask(second_byte_mask),
      .second_fault    (second_fault),
      .second_cause    (second_cause)
  );

  always_comb begin
    second_op = second_base_q;
    second_op.va = second_va;
    second_op.byte_mask = second_byte_mask;
    second_op.second = 1'b1;
    second_op.fault = second_fault;
    second_op.cause = second_cause;
  end

  // Send the second part once the TLB stage or the skid slot has room
  assign inject = second_pending_q && (tlb_advance || !tlb_stage_valid || !skid_valid);
  assign arrive = issue_fire || inject;
  assign arrive_op = inject ? second_op : ag_op;

  // A second part whose first part faulted looks nothing up. The first part is
  // in the third cycle when the second part first reaches this stage, and only
  // its registered fault is used there, to keep the PMP compare off the DTLB
  // lookup path.
  assign third_first = third_valid && third_op.split && !third_op.second;
  assign first_failed = third_first ? third_op.fault : first_fault_q;
  assign skip_second = tlb_stage_valid && tlb_stage_op.second && !tlb_stage_op.fault &&
      first_failed;

  // Look up once, then again after each retry wait
  always_comb begin
    lookup = tlb_stage_valid && !tlb_stage_op.fault && !tlb_stage_op.sfence && !skip_second &&
        (!tlb_stage_missed || tlb_stage_wait == '0) && !discarded(tlb_stage_op.pos);
    lookup_done = lookup && (tlb.hit || tlb.page_fault || tlb.access_fault);
    tlb_advance = tlb_stage_valid &&
        (tlb_stage_op.fault || tlb_stage_op.sfence || skip_second || lookup_done);

    tlb_result_op = tlb_stage_op;
    if (skip_second) begin
      tlb_result_op.fault = 1'b1;
    end else if (lookup && tlb.page_fault) begin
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
  logic second_pending_next;
  sta_op_t tlb_next_op;
  sta_op_t skid_next_op;

  always_comb begin
    tlb_stage_valid_next = tlb_stage_valid;
    tlb_stage_missed_next = tlb_stage_missed;
    tlb_next_op = tlb_stage_op;
    // A stage whose store a flush discards takes the next store at once, so that a store
    // issued in the flush cycle still completes in its fourth cycle
    if (tlb_advance || !tlb_stage_valid || discarded(tlb_stage_op.pos)) begin
      tlb_stage_valid_next = skid_valid || arrive;
      tlb_stage_missed_next = 1'b0;
      tlb_next_op = skid_valid ? skid_op : arrive_op;
      skid_valid_next = skid_valid && arrive;
      skid_next_op = arrive_op;
    end else begin
      if (lookup) tlb_stage_missed_next = 1'b1;
      skid_valid_next = skid_valid || arrive;
      skid_next_op = skid_valid ? skid_op : arrive_op;
    end
    if (tlb_stage_valid_next && discarded(tlb_next_op.pos)) tlb_stage_valid_next = 1'b0;
    if (skid_valid_next && discarded(skid_next_op.pos)) skid_valid_next = 1'b0;

    second_pending_next = (issue_fire && ag_op.split) || (second_pending_q && !inject);
    if (second_pending_next && discarded(issue_fire ? ag_op.pos : second_base_q.pos))
      second_pending_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_stage_valid <= 1'b0;
      tlb_stage_missed <= 1'b0;
      tlb_stage_wait <= '0;
      skid_valid <= 1'b0;
      second_pending_q <= 1'b0;
      issue_ready_q <= 1'b1;
    end else begin
      tlb_stage_valid <= tlb_stage_valid_next;
      tlb_stage_missed <= tlb_stage_missed_next;
      skid_valid <= skid_valid_next;
      second_pending_q <= second_pending_next;
      if (lookup) tlb_stage_wait <= RetryWidth'(RETRY_WAIT);
      else if (tlb_stage_wait != '0) tlb_stage_wait <= tlb_stage_wait - 1'b1;
      issue_ready_q <= !issue_block && !skid_valid_next && !second_pending_next &&
          !(tlb_stage_valid_next && tlb_stage_missed_next);
    end
  end

  always_ff @(posedge clk) begin
    if (tlb_advance || !tlb_stage_valid || discarded(tlb_stage_op.pos)) tlb_stage_op <= tlb_next_op;
    if (arrive) skid_op <= skid_next_op;
    if (issue_fire && ag_op.split) second_base_q <= ag_op;
  end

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

  // Check the PMP rules on the translated address, for the third cycle
  // The answer only enters a register, so the compare stays off the skip and retry decisions
  // that read the DTLB result in this stage.
  logic tlb_pmp_allowed;

  flg_pmp u_pmp (
      .rules      (pmp),
      .word       ({tlb.ppn, tlb_stage_op.va[PAGE_OFFSET_WIDTH-1:3]}),
      .byte_mask  (tlb_stage_op.byte_mask),
      .needs_read (tlb_stage_op.reads),
      .needs_write(1'b1),
      .allowed    (tlb_pmp_allowed)
  );

  always_ff @(posedge clk) begin
    if (tlb_advance) begin
      third_op          <= tlb_result_op;
      third_ppn         <= tlb.ppn;
      third_pmp_allowed <= tlb_pmp_allowed;
    end
    if (third_valid) begin
      fourth_pos    <= third_op.pos;
      fourth_sfence <= third_op.sfence;
      fourth_split  <= third_op.split;
      fourth_second <= third_op.second;
      fourth_fault  <= third_op.fault || third_check_fault;
      fourth_cause  <= third_op.fault ? third_op.cause : CAUSE_STORE_ACCESS;
      fourth_va     <= third_op.va;
    end
  end

  // Keep the first part's fault for the second part's report
  always_ff @(posedge clk) begin
    if (third_first) begin
      first_fault_q <= third_op.fault || third_check_fault;
      first_cause_q <= third_op.fault ? third_op.cause : CAUSE_STORE_ACCESS;
      first_va_q    <= third_op.va;
    end
  end

  // Resolve in the third cycle

  assign third_word = {third_ppn, third_op.va[PAGE_OFFSET_WIDTH-1:3]};

  // Class the physical address, which fails outside the map
  flg_pma #(
      .PMA_BASE (PMA_BASE),
      .PMA_LIMIT(PMA_LIMIT),
      .PMA_CLASS(PMA_CLASS)
  ) u_pma (
      .pa          ({third_ppn, third_op.va[PAGE_OFFSET_WIDTH-1:0]}),
      .cacheable   (third_pma_cacheable),
      .access_fault(third_pma_fault)
  );

  // Keep both parts of a split store in cacheable memory
  assign third_pma_checked = !third_op.fault && !third_op.sfence;
  // An SC or AMO must address cacheable memory
  assign third_check_fault = third_pma_checked && (!third_pmp_allowed || third_pma_fault ||
      ((third_op.split || third_op.atomic) && !third_pma_cacheable));
  assign resolve_valid = third_valid && !discarded(third_op.pos);
  assign resolve_shown = third_valid;
  assign resolve_pos = third_op.pos;
  assign resolve_sfence = third_op.sfence;
  assign resolve_fault = third_op.fault || third_check_fault;
  // Keep the VPN of an SFENCE.VMA operand in the word field
  assign resolve_word = third_op.sfence ?
      WORD_ADDR_WIDTH'(third_op.va[VA_WIDTH-1:PAGE_OFFSET_WIDTH]) : third_word;
  assign resolve_byte_mask = third_op.byte_mask;
  assign resolve_offset = third_op.va[2:0];
  assign resolve_va_bit = third_op.va[SET_WIDTH+LINE_OFFSET_WIDTH-1];
  assign resolve_split = third_op.split && !third_op.second;
  assign resolve_second = third_op.second;
  assign resolve_uncached = third_pma_checked && !third_pma_cacheable && !third_pma_fault &&
      !third_op.split && !third_op.atomic;

  // Show the TLB stage before it resolves
  // It is shown whether or not it advances, so only a registered copy of the match may be used,
  // and only in a cycle in which a store resolves.
  assign ahead_valid = tlb_stage_valid && !tlb_stage_op.sfence;
  assign ahead_pos = tlb_stage_op.pos;
  assign ahead_page_word = tlb_stage_op.va[PAGE_OFFSET_WIDTH-1:$clog2(BYTES_PER_WORD)];
  assign ahead_byte_mask = tlb_stage_op.byte_mask;

  // Complete in the fourth cycle, after the second part of a split store.
  // The first part's fault comes first.
  logic fourth_first;

  assign fourth_first = fourth_split && !fourth_second;
  assign first_part_valid = fourth_valid && fourth_first && !discarded(fourth_pos);
  assign done_valid = fourth_valid && !fourth_sfence && !fourth_first && !discarded(fourth_pos);
  assign done_sq_index = fourth_pos[SqIndexWidth-1:0];
  assign done_exception = fourth_fault || (fourth_second && first_fault_q);
  assign done_cause = (fourth_second && first_fault_q) ? first_cause_q : fourth_cause;
  assign done_tval = (fourth_second && first_fault_q) ? first_va_q : fourth_va;

  // The size only builds the second part, from the first part's registered copy, and the read
  // flag is only needed for the PMP check in the TLB stage
  logic unused_size;
  assign unused_size = ^{third_op.size, third_op.reads};

  assign evt_split = issue_fire && ag_op.split;

  assign busy = tlb_stage_valid || skid_valid || second_pending_q || third_valid || fourth_valid;

endmodule

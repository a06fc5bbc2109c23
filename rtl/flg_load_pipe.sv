// Load pipe

module flg_load_pipe
  import flg_pkg::*;
#(
    parameter  int                                          LQ_ENTRIES   = 72,
    parameter  int                                          SQ_ENTRIES   = 48,
    parameter  int                                          PIPE_INDEX   = 0,
    parameter  logic [PMA_REGIONS-1:0][       PA_WIDTH-1:0] PMA_BASE     = PMA_BASE_DEFAULT,
    parameter  logic [PMA_REGIONS-1:0][       PA_WIDTH-1:0] PMA_LIMIT    = PMA_LIMIT_DEFAULT,
    parameter  logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS    = PMA_CLASS_DEFAULT,
    localparam int                                          LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Core issue
    input  logic                        issue_valid,
    output logic                        issue_ready,
    input  logic [    LqIndexWidth-1:0] issue_lq_index,
    input  logic [            XLEN-1:0] issue_base,
    input  logic [OFFSET_IMM_WIDTH-1:0] issue_offset,
    input  logic [     XLATE_WIDTH-1:0] xlate_mode,

    // Flush
    input logic                  flush_valid,
    input logic [LqIndexWidth:0] flush_lq_tail,

    // Units
    flg_tlb_lookup_if.requester tlb,
    flg_dc_load_if.pipe         dc,
    flg_miss_if.pipe            miss,
    flg_lq_pipe_if.pipe         lq,
    flg_stlf_if.pipe            stlf,
    flg_pmp_if.check            pmp,
    flg_uncached_load_if.pipe   uncached,

    // Atomic results share the writeback register
    flg_atomic_wb_if.pipe atomic_wb,

    // Writeback
    output logic                    wb_valid,
    output logic [LqIndexWidth-1:0] wb_lq_index,
    output logic [ROB_ID_WIDTH-1:0] wb_rob_id,
    output logic [  DEST_WIDTH-1:0] wb_dest,
    output logic [        XLEN-1:0] wb_data,
    output logic                    wb_exception,
    output logic [ CAUSE_WIDTH-1:0] wb_cause,
    output logic [        XLEN-1:0] wb_tval,

    // Wakeup and cancel
    output logic                  wakeup_valid,
    output logic [DEST_WIDTH-1:0] wakeup_dest,
    output logic                  cancel_valid,
    output logic [DEST_WIDTH-1:0] cancel_dest,

    // Events
    output logic evt_issue,
    output logic evt_complete,
    output logic evt_replay,
    output logic evt_bank_conflict,
    output logic evt_way_mispredict,
    output logic evt_dtlb_miss,
    output logic evt_l1_miss,
    output logic evt_split
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1;
  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  localparam int StageTlb = 0;
  localparam int StageData = 1;
  localparam int StageWb = 2;
  localparam int StageHeld = 3;

  typedef struct packed {
    logic [LqPosWidth-1:0]     pos;
    logic [ROB_ID_WIDTH-1:0]   rob_id;
    logic [DEST_WIDTH-1:0]     dest;
    logic [SIZE_WIDTH-1:0]     size;
    logic                      is_unsigned;
    logic [VA_WIDTH-1:0]       va;
    logic                      alias_flip;
    logic [SET_WIDTH-1:0]      set;
    logic [BYTES_PER_WORD-1:0] byte_mask;
    logic                      atomic;
    logic                      split;
    logic                      second;
    logic                      clean;
    logic                      slow;
  } load_info_t;

  typedef struct packed {
    logic [LqPosWidth-1:0]   pos;
    logic [ROB_ID_WIDTH-1:0] rob_id;
    logic [DEST_WIDTH-1:0]   dest;
    logic [SIZE_WIDTH-1:0]   size;
    logic                    is_unsigned;
    logic [VA_WIDTH-1:0]     va;
  } held_load_t;

  typedef struct packed {
    logic                     resolved;
    load_outcome_e            outcome;
    logic [CAUSE_WIDTH-1:0]   cause;
    logic [MSHR_ID_WIDTH-1:0] wait_id;
    logic                     wait_any;
    logic                     uncached_data;
  } pass_status_t;

  localparam pass_status_t StatusOpen = '{
      resolved: 1'b0,
      outcome: OUTCOME_DONE,
      cause: '0,
      wait_id: '0,
      wait_any: 1'b0,
      uncached_data: 1'b0
  };

  function automatic logic position_older(input logic [LqPosWidth-1:0] a,
                                          input logic [LqPosWidth-1:0] b);
    return queue_older(
        a[LqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(a[LqIndexWidth-1:0]),
        b[LqIndexWidth],
        QUEUE_INDEX_MAX_WIDTH'(b[LqIndexWidth-1:0])
    );
  endfunction

  function automatic logic flushed(input logic flush, input logic [LqPosWidth-1:0] tail,
                                   input logic [LqPosWidth-1:0] pos);
    return flush && !position_older(pos, tail);
  endfunction

  function automatic pass_status_t resolve(input load_outcome_e outcome,
                                           input logic [CAUSE_WIDTH-1:0] cause);
    pass_status_t status;
    status          = StatusOpen;
    status.resolved = 1'b1;
    status.outcome  = outcome;
    status.cause    = cause;
    return status;
  endfunction

  // Issue ready, replay claim and bank retry
  logic ready_q;
  logic claimed_q;
  logic retry_next;
  logic retry_q;
  logic retry_data_q;
  logic retry_wb_q;

  // TLB stage
  logic tlb_valid_q;
  logic tlb_granted_q;
  load_info_t tlb_info_q;
  logic [SqPosWidth-1:0] tlb_sq_tail_q;
  pass_status_t tlb_status_q;

  // DATA stage
  logic data_valid_q;
  logic data_woken_q;
  logic data_translated_q;
  load_info_t data_info_q;
  pass_status_t data_status_q;
  logic [PPN_WIDTH-1:0] data_ppn_q;

  // WB stage
  logic wb_stage_valid_q;
  logic wb_woken_q;
  logic wb_hit_q;
  logic wb_atomic_q;
  logic wb_mispredict_q;
  logic wb_check_fault_q;
  logic wb_split_q;
  logic wb_second_q;
  logic wb_slow_q;
  logic wb_checked_q;
  held_load_t wb_info_q;
  logic wb_alias_flip_q;
  logic [BYTES_PER_WORD-1:0] wb_byte_mask_q;
  pass_status_t wb_status_q;
  logic [PPN_WIDTH-1:0] wb_ppn_q;

  // Re-read after a way mispredict
  logic reread_valid_q;
  logic reread_complete_q;
  logic reread_first_q;
  logic reread_second_q;
  held_load_t reread_info_q;
  logic [BYTES_PER_WORD-1:0] reread_fwd_mask_q;
  logic [WORD_WIDTH-1:0] reread_fwd_data_q;

  // Writeback and wakeup registers
  logic out_valid_q;
  logic out_atomic_q;
  logic [LqPosWidth-1:0] out_pos_q;
  logic [ROB_ID_WIDTH-1:0] out_rob_id_q;
  logic [DEST_WIDTH-1:0] out_dest_q;
  logic [XLEN-1:0] out_data_q;
  logic out_exception_q;
  logic [CAUSE_WIDTH-1:0] out_cause_q;
  logic [XLEN-1:0] out_tval_q;
  logic wake_valid_q;
  logic [DEST_WIDTH-1:0] wake_dest_q;
  logic [LqPosWidth-1:0] wake_pos_q;

  // AG stage

  logic ag_take;
  logic ag_replay_fault;
  logic ag_uncached_data;
  logic [LqIndexWidth-1:0] ag_index;
  logic [LqPosWidth-1:0] ag_pos;
  logic [VA_WIDTH-1:0] ag_va;
  logic [SET_WIDTH-1:0] ag_set;
  logic [BANK_WIDTH-1:0] ag_bank;
  logic [LANES_PER_BANK-1:0] ag_lane_mask;
  logic [BYTES_PER_WORD-1:0] ag_byte_mask;
  logic ag_fault;
  logic [CAUSE_WIDTH-1:0] ag_cause;
  logic ag_alias_flip;
  logic ag_crosses;
  logic ag_pair;
  logic ag_solo;
  load_info_t ag_info;
  pass_status_t ag_status;

  // Second part of a split load, sent in the cycle after the first, or a
  // cycle later still when the load replays after a way mispredict
  logic second_gap_q;
  logic second_pending_q;
  load_info_t second_base_q;
  logic [SqPosWidth-1:0] second_sq_tail_q;
  logic second_alias_flip_q;
  logic [VA_WIDTH-1:0] second_va;
  logic [BYTES_PER_WORD-1:0] second_byte_mask;
  logic second_fault;
  logic [CAUSE_WIDTH-1:0] second_cause;
  logic [SET_WIDTH-1:0] second_set;
  load_info_t second_info;
  pass_status_t second_status;
  logic pipe_take;
  load_info_t pipe_info;
  pass_status_t pipe_status;
  logic [SqPosWidth-1:0] pipe_sq_tail;

  // Hold ready high out of reset so the first cycle accepts an issue
  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q   <= 1'b1;
      claimed_q <= 1'b0;
    end else begin
      ready_q   <= !lq.replay_claim && !ag_pair && !second_gap_q && !retry_next && !atomic_wb.valid;
      claimed_q <= lq.replay_claim;
    end
  end

  // Retry a load that lost its bank in AG in the next cycle of the same pipe
  // The conflict is gone a cycle later, so the pass takes that cycle from new issue instead of
  // going round the LQ replay loop. The first pass then ends silently in the TLB stage. A
  // retried pass that loses again, one that meets a replay claim and a split load replay
  // through the LQ.
  assign retry_next = ag_take && dc.ag_valid && !dc.ag_grant && !ag_status.resolved &&
      !ag_crosses && !second_pending_q && !retry_q && !lq.replay_claim &&
      !flushed(
      flush_valid, flush_lq_tail, ag_pos
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      retry_q      <= 1'b0;
      retry_data_q <= 1'b0;
      retry_wb_q   <= 1'b0;
    end else begin
      retry_q      <= retry_next;
      retry_data_q <= retry_q;
      retry_wb_q   <= retry_data_q;
    end
  end

  assign issue_ready = ready_q && !rst;

  // Select replay, retry or core issue
  always_comb begin
    if (claimed_q) begin
      ag_take       = !rst && lq.replay_valid;
      ag_index      = lq.replay_lq_index;
      ag_alias_flip = lq.replay_alias_flip;
    end else if (retry_q) begin
      ag_take       = !rst;
      ag_index      = tlb_info_q.pos[LqIndexWidth-1:0];
      ag_alias_flip = tlb_info_q.alias_flip;
    end else begin
      ag_take       = !rst && issue_valid && ready_q;
      ag_index      = issue_lq_index;
      ag_alias_flip = 1'b0;
    end
  end

  assign ag_replay_fault = claimed_q && lq.replay_fault;
  assign ag_uncached_data = claimed_q && uncached.data_valid
      && uncached.data_lq_index == lq.replay_lq_index;
  assign lq.ag_lq_index = ag_index;
  assign ag_pos = {lq.ag_lq_wrap, ag_index};

  flg_agu u_agu (
      .replay_select(claimed_q || retry_q),
      .base         (issue_base),
      .offset       (issue_offset),
      .replay_va    (retry_q ? tlb_info_q.va : lq.replay_va),
      .alias_flip   (ag_alias_flip),
      .size         (lq.ag_size),
      .xlate_mode   (xlate_mode),
      .atomic       (lq.ag_atomic),
      .va           (ag_va),
      .set          (ag_set),
      .bank         (ag_bank),
      .lane_mask    (ag_lane_mask),
      .byte_mask    (ag_byte_mask),
      .crosses      (ag_crosses),
      .fault        (ag_fault),
      .cause        (ag_cause)
  );

  // Pair the parts of a split load in consecutive cycles. When the next
  // cycle already belongs to a replay, the load replays as a whole instead,
  // and the replay selector keeps the cycle after a split replay free.
  assign ag_pair = ag_take && ag_crosses && !ag_fault && !ag_replay_fault && !ag_uncached_data &&
      !lq.replay_claim;
  assign ag_solo = ag_take && ag_crosses && !ag_fault && !ag_replay_fault && !ag_uncached_data &&
      lq.replay_claim;

  // Build the second part from the first part's registered address
  flg_split u_split (
      .first_va        (second_base_q.va),
      .size            (second_base_q.size),
      .xlate_mode      (xlate_mode),
      .is_store        (1'b0),
      .second_va       (second_va),
      .second_byte_mask(second_byte_mask),
      .second_fault    (second_fault),
      .second_cause    (second_cause)
  );

  assign second_set = {
    second_va[PAGE_OFFSET_WIDTH] ^ second_alias_flip_q,
    second_va[PAGE_OFFSET_WIDTH-1:LINE_OFFSET_WIDTH]
  };

  always_comb begin
    second_info = second_base_q;
    second_info.va = second_va;
    second_info.alias_flip = second_alias_flip_q;
    second_info.set = second_set;
    second_info.byte_mask = second_byte_mask;
    second_info.second = 1'b1;
    second_status = second_fault ? resolve(OUTCOME_FAULT, second_cause) : StatusOpen;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      second_gap_q     <= 1'b0;
      second_pending_q <= 1'b0;
    end else begin
      second_gap_q <= ag_pair && ag_info.slow && !flushed(flush_valid, flush_lq_tail, ag_pos);
      second_pending_q <= ((ag_pair && !ag_info.slow) || second_gap_q) && !flushed(
          flush_valid, flush_lq_tail, ag_pair ? ag_pos : second_base_q.pos
      );
    end
  end

  always_ff @(posedge clk) begin
    if (ag_pair) begin
      second_base_q       <= ag_info;
      second_sq_tail_q    <= lq.ag_sq_tail;
      second_alias_flip_q <= lq.replay_alias_flip2 && claimed_q;
    end
  end

  // Request the bank and tag read. An LR only translates here.
  assign dc.ag_valid = (ag_take && !ag_replay_fault && !ag_uncached_data && !ag_solo &&
      !lq.ag_atomic) ||
      (second_pending_q && !rst);
  assign dc.ag_set = second_pending_q ? second_set : ag_set;
  assign dc.ag_bank = second_pending_q ? second_va[LINE_OFFSET_WIDTH-1:ByteOffsetWidth] : ag_bank;
  assign dc.ag_lane_mask = second_pending_q ?
      {|second_byte_mask[BYTES_PER_WORD-1:BYTES_PER_WORD/2], |second_byte_mask[BYTES_PER_WORD/2-1:0]} :
      ag_lane_mask;

  // Collect the pass fields
  always_comb begin
    ag_info.pos         = ag_pos;
    ag_info.rob_id      = lq.ag_rob_id;
    ag_info.dest        = lq.ag_dest;
    ag_info.size        = lq.ag_size;
    ag_info.is_unsigned = lq.ag_unsigned;
    ag_info.va          = ag_va;
    ag_info.alias_flip  = ag_alias_flip;
    // Name the second part's first byte when its fill answered with an error
    if (ag_replay_fault && lq.replay_fault_second) begin
      ag_info.va = {ag_va[VA_WIDTH-1:ByteOffsetWidth] + 1'b1, ByteOffsetWidth'(0)};
    end
    ag_info.atomic    = lq.ag_atomic;
    ag_info.set       = ag_set;
    ag_info.byte_mask = ag_byte_mask;
    ag_info.split     = ag_pair;
    ag_info.second    = 1'b0;
    ag_info.clean     = claimed_q && lq.replay_split_clean;
    ag_info.slow      = claimed_q && lq.replay_split_slow;
  end

  // Record an address fault, a forced replay fault first
  always_comb begin
    if (ag_replay_fault) ag_status = resolve(OUTCOME_FAULT, lq.replay_cause);
    else if (ag_uncached_data) begin
      // Complete with the word that the uncached read returned
      ag_status = resolve(OUTCOME_DONE, '0);
      ag_status.uncached_data = 1'b1;
    end else if (ag_fault) ag_status = resolve(OUTCOME_FAULT, ag_cause);
    else if (ag_solo) ag_status = resolve(OUTCOME_SPLIT, '0);
    else ag_status = StatusOpen;
  end

  // Enter the second part or the new pass
  assign pipe_take = ag_take || (second_pending_q && !rst);
  assign pipe_info = second_pending_q ? second_info : ag_info;
  assign pipe_status = second_pending_q ? second_status : ag_status;
  assign pipe_sq_tail = second_pending_q ? second_sq_tail_q : lq.ag_sq_tail;

  always_ff @(posedge clk) begin
    if (rst) tlb_valid_q <= 1'b0;
    else tlb_valid_q <= pipe_take && !flushed(flush_valid, flush_lq_tail, pipe_info.pos);
  end

  always_ff @(posedge clk) begin
    if (pipe_take) begin
      tlb_info_q    <= pipe_info;
      tlb_sq_tail_q <= pipe_sq_tail;
      tlb_status_q  <= pipe_status;
      tlb_granted_q <= dc.ag_grant;
    end
  end

  // TLB stage

  logic tlb_live;
  logic tlb_open;
  logic tlb_read;
  logic tlb_kill;
  logic data_open;
  logic data_mispredict;
  logic tlb_translated;
  logic tlb_wake;
  pass_status_t tlb_status_next;

  assign tlb_live = tlb_valid_q && !rst;
  assign tlb_open = tlb_live && !tlb_status_q.resolved;
  assign tlb_read = tlb_open && tlb_granted_q;
  assign tlb_kill = flushed(flush_valid, flush_lq_tail, tlb_info_q.pos);

  // Look up the DTLB, except for a pass that is being retried
  assign tlb.valid = tlb_open && !retry_q;
  assign tlb.va = tlb_info_q.va;
  assign tlb.is_store = 1'b0;

  // Launch the data read and the page-offset match
  assign dc.tlb_valid = tlb_read;
  assign dc.tlb_va = tlb_info_q.va;
  assign dc.tlb_no_read = stlf.tlb_no_read;

  assign stlf.tlb_valid = tlb_read;
  assign stlf.tlb_page_offset = tlb_info_q.va[PAGE_OFFSET_WIDTH-1:0];
  assign stlf.tlb_byte_mask = tlb_info_q.byte_mask;
  assign stlf.tlb_sq_tail = tlb_sq_tail_q;

  // A mispredict in DATA always takes the TLB-stage load out, so that the
  // re-read and this load never need the same writeback slot.
  assign data_mispredict = data_open && dc.data_mispredict;

  // Resolve the TLB-stage pass
  always_comb begin
    tlb_status_next = tlb_status_q;
    if (data_mispredict) begin
      tlb_status_next = resolve(OUTCOME_CANCELLED, '0);
    end else if (!tlb_status_q.resolved) begin
      if (tlb.page_fault) begin
        tlb_status_next = resolve(OUTCOME_FAULT, CAUSE_LOAD_PAGE_FAULT);
      end else if (tlb.access_fault) begin
        tlb_status_next = resolve(OUTCOME_FAULT, CAUSE_LOAD_ACCESS);
      end else if (!tlb.hit) begin
        tlb_status_next = resolve(OUTCOME_TLB_MISS, '0);
        tlb_status_next.wait_id = MSHR_ID_WIDTH'(tlb.miss_id);
        tlb_status_next.wait_any = !tlb.miss_id_valid;
      end else if (tlb_info_q.atomic) begin
        tlb_status_next = resolve(OUTCOME_ATOMIC, '0);
      end else if (!tlb_granted_q || dc.tlb_cancel) begin
        tlb_status_next = resolve(OUTCOME_BANK_CONFLICT, '0);
      end
    end
  end

  assign tlb_translated = tlb_open && !tlb_status_next.resolved;

  // Wake only a load that can still write back in t+4, or a split load's
  // second part for t+5. The first part never wakes.
  assign tlb_wake = tlb_translated && !stlf.tlb_no_read && !tlb_kill &&
      !(tlb_info_q.split && (!tlb_info_q.second || tlb_info_q.slow));

  always_ff @(posedge clk) begin
    if (rst) data_valid_q <= 1'b0;
    else data_valid_q <= tlb_live && !tlb_kill && !retry_q;
  end

  always_ff @(posedge clk) begin
    if (tlb_live) begin
      data_info_q   <= tlb_info_q;
      data_status_q <= tlb_status_next;
      data_ppn_q    <= tlb.ppn;
      data_woken_q  <= tlb_wake;
      data_translated_q <= tlb_open && tlb.hit && !tlb.page_fault && !tlb.access_fault;
    end
  end

  // DATA stage

  logic data_live;
  logic data_kill;
  logic [PA_WIDTH-1:0] data_pa;
  logic pma_cacheable;
  logic pma_uncached;
  logic pma_fault;
  pass_status_t data_status_next;
  logic data_pmp_allowed;
  logic data_lr;

  assign data_live = data_valid_q && !rst;
  assign data_open = data_live && !data_status_q.resolved;
  assign data_kill = flushed(flush_valid, flush_lq_tail, data_info_q.pos);
  assign data_pa   = {data_ppn_q, data_info_q.va[PAGE_OFFSET_WIDTH-1:0]};

  // Class the physical address
  flg_pma #(
      .PMA_BASE (PMA_BASE),
      .PMA_LIMIT(PMA_LIMIT),
      .PMA_CLASS(PMA_CLASS)
  ) u_pma (
      .pa          (data_pa),
      .cacheable   (pma_cacheable),
      .access_fault(pma_fault)
  );

  assign pma_uncached = !pma_cacheable && !pma_fault;

  // An LR resolved in the TLB stage still takes the PMP check here, and its
  // fault goes back through the atomics unit
  assign data_lr = data_live && data_info_q.atomic && data_status_q.outcome == OUTCOME_ATOMIC;

  // Fault outside the map and hand uncached loads to the LQ. A split part
  // outside cacheable memory faults below instead.
  always_comb begin
    data_status_next = data_status_q;
    if (data_open && pma_fault) data_status_next = resolve(OUTCOME_FAULT, CAUSE_LOAD_ACCESS);
    else if (data_open && pma_uncached && !data_info_q.split)
      data_status_next = resolve(OUTCOME_UNCACHED, '0);
    else if (data_lr && !data_pmp_allowed)
      data_status_next = resolve(OUTCOME_FAULT, CAUSE_LOAD_ACCESS);
  end

  // Check the PMP rules, and keep both parts of a split load in cacheable memory
  logic data_check_fault;
  logic data_rewake;

  flg_pmp u_pmp (
      .rules      (pmp),
      .word       (data_pa[PA_WIDTH-1:ByteOffsetWidth]),
      .byte_mask  (data_info_q.byte_mask),
      .needs_read (1'b1),
      .needs_write(1'b0),
      .allowed    (data_pmp_allowed)
  );

  assign data_check_fault = data_open &&
      (!data_pmp_allowed || (data_info_q.split && !pma_cacheable));

  // A fast split part is not re-read after a mispredict, because its load replays
  assign data_rewake = data_mispredict && !data_kill && !data_check_fault && !data_info_q.split;

  // Compare tags
  assign dc.data_valid = data_open;
  assign dc.data_ptag = data_ppn_q;

  // Look up the MSHRs, straight from the tag compare. A PMP fault sends no
  // request, and its compare runs beside the tag compare. A split part takes
  // an MSHR only on a pass after both parts have passed their checks, so that
  // a fault of either part sends nothing.
  assign miss.lookup_valid = data_open && !data_kill && pma_cacheable && !data_check_fault &&
      (!data_info_q.split || data_info_q.clean);
  assign miss.lookup_miss = !dc.data_hit;
  assign miss.lookup_line = data_pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
  assign miss.lookup_set = data_info_q.set;
  assign miss.lookup_va_hash = waypred_hash(data_info_q.va);

  // Match older stores on the physical address
  assign stlf.data_valid = data_open;
  assign stlf.data_pa = data_pa;

  always_ff @(posedge clk) begin
    if (rst) wb_stage_valid_q <= 1'b0;
    else wb_stage_valid_q <= data_live && !data_kill;
  end

  always_ff @(posedge clk) begin
    if (data_live) begin
      wb_info_q <= '{
          pos: data_info_q.pos,
          rob_id: data_info_q.rob_id,
          dest: data_info_q.dest,
          size: data_info_q.size,
          is_unsigned: data_info_q.is_unsigned,
          va: data_info_q.va
      };
      wb_split_q <= data_info_q.split;
      wb_second_q <= data_info_q.second;
      wb_slow_q <= data_info_q.slow;
      wb_alias_flip_q <= data_info_q.alias_flip;
      wb_byte_mask_q <= data_info_q.byte_mask;
      wb_status_q <= data_status_next;
      wb_ppn_q <= data_ppn_q;
      wb_woken_q <= data_woken_q;
      wb_hit_q <= dc.data_hit;
      wb_atomic_q <= data_info_q.atomic;
      wb_mispredict_q <= data_mispredict;
      wb_check_fault_q <= data_check_fault;
      wb_checked_q <= data_translated_q && data_pmp_allowed &&
          !(data_info_q.split && !pma_cacheable);
    end
  end

  // WB stage

  logic wb_live;
  logic wb_kill;
  logic wb_report;
  logic wb_open;
  logic wb_full_forward;
  logic wb_done;
  logic wb_writes_now;
  logic wb_to_reread;
  logic wb_cancel;
  logic reread_live;
  logic reread_writes;
  logic reread_cancel;
  load_outcome_e wb_outcome;
  logic [MSHR_ID_WIDTH-1:0] wb_wait_id;

  assign wb_live = wb_stage_valid_q && !rst;
  assign wb_kill = flushed(flush_valid, flush_lq_tail, wb_info_q.pos);
  assign wb_report = wb_live && !wb_kill;
  assign wb_open = !wb_status_q.resolved;
  assign wb_full_forward = (stlf.wb_fwd_mask & wb_byte_mask_q) == wb_byte_mask_q;

  // Decide the outcome of the pass
  always_comb begin
    wb_outcome = OUTCOME_CANCELLED;
    wb_wait_id = wb_status_q.wait_id;
    if (!wb_open) begin
      // An LR's fault goes back through the atomics unit with its result, on pipe 0
      wb_outcome = wb_atomic_q && wb_status_q.outcome == OUTCOME_FAULT ? OUTCOME_ATOMIC :
          wb_status_q.outcome;
    end else if (wb_check_fault_q) begin
      wb_outcome = OUTCOME_FAULT;
    end else if (stlf.wb_wait) begin
      wb_outcome = OUTCOME_FWD_WAIT;
    end else if (wb_full_forward) begin
      wb_outcome = OUTCOME_DONE;
    end else if (wb_hit_q) begin
      // A hit whose word did not come back replays at once
      if (wb_mispredict_q || dc.wb_data_valid) wb_outcome = OUTCOME_DONE;
    end else if (miss.result_valid && (miss.result_allocated || miss.result_merged)) begin
      wb_outcome = OUTCOME_L1_MISS;
      wb_wait_id = miss.result_mshr_id;
    end else if (miss.result_valid && miss.result_full) begin
      wb_outcome = OUTCOME_NO_MSHR;
    end
  end

  // Combine the parts of a split load in the second part's WB stage
  logic wb_first;
  logic wb_second;
  load_outcome_e wb_part_outcome;
  load_outcome_e split_outcome;
  logic [CAUSE_WIDTH-1:0] split_cause;
  logic [VA_WIDTH-1:0] split_tval;
  logic [MSHR_ID_WIDTH-1:0] split_wait_id;
  logic split_wait_any;
  logic [SqPosWidth-1:0] split_wait_sq_pos;
  logic split_wait_second;
  logic split_checked;
  logic [XLEN-1:0] split_value;
  logic [VA_WIDTH-1:0] split_first_va;
  logic [PA_WIDTH-1:0] split_first_pa;
  logic [BYTES_PER_WORD-1:0] split_first_byte_mask;
  logic split_first_alias_flip;
  logic split_held_done;
  logic split_mispredict;
  logic [CAUSE_WIDTH-1:0] wb_part_cause;
  logic [LqPosWidth-1:0] held_pos_q;
  logic held_discard;

  assign wb_first = wb_split_q && !wb_second_q;
  assign wb_second = wb_second_q;

  // A part whose word comes back a cycle late is used only when the parts
  // run a cycle apart, so that each can take the re-read
  assign wb_part_outcome = (wb_mispredict_q && !wb_slow_q && wb_outcome == OUTCOME_DONE) ?
      OUTCOME_CANCELLED : wb_outcome;

  // Drop a held first part whose load a flush discards
  always_ff @(posedge clk) begin
    if (wb_report && wb_first) held_pos_q <= wb_info_q.pos;
  end

  assign held_discard  = flushed(flush_valid, flush_lq_tail, held_pos_q);
  assign wb_part_cause = wb_open ? CAUSE_LOAD_ACCESS : wb_status_q.cause;

  flg_split_load #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_split_load (
      .clk               (clk),
      .rst               (rst),
      .first_valid       (wb_report && wb_first),
      .first_word_valid  (reread_live && reread_first_q),
      .second_valid      (wb_report && wb_second),
      .discard           (held_discard),
      .mispredict        (wb_mispredict_q),
      .outcome           (wb_part_outcome),
      .cause             (wb_part_cause),
      .wait_id           (wb_wait_id),
      .wait_any          (!wb_open && wb_status_q.wait_any),
      .wait_sq_pos       (stlf.wb_wait_sq_pos),
      .checked           (wb_checked_q),
      .fwd_mask          (reread_live ? reread_fwd_mask_q : stlf.wb_fwd_mask),
      .fwd_data          (reread_live ? reread_fwd_data_q : stlf.wb_fwd_data),
      .l1_word           (dc.wb_data),
      .pa                ({wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:0]}),
      .byte_mask         (wb_byte_mask_q),
      .va                (wb_info_q.va),
      .alias_flip        (wb_alias_flip_q),
      .size              (reread_live ? reread_info_q.size : wb_info_q.size),
      .is_unsigned       (reread_live ? reread_info_q.is_unsigned : wb_info_q.is_unsigned),
      .result_outcome    (split_outcome),
      .result_cause      (split_cause),
      .result_tval       (split_tval),
      .result_wait_id    (split_wait_id),
      .result_wait_any   (split_wait_any),
      .result_wait_sq_pos(split_wait_sq_pos),
      .result_wait_second(split_wait_second),
      .result_checked    (split_checked),
      .result_value      (split_value),
      .result_mispredict (split_mispredict),
      .first_va          (split_first_va),
      .first_pa          (split_first_pa),
      .first_byte_mask   (split_first_byte_mask),
      .first_alias_flip  (split_first_alias_flip),
      .first_held_done   (split_held_done)
  );

  // A PMP fault found beside a mispredict writes back at once, and the
  // re-read of the next cycle is left unused.
  load_outcome_e report_outcome;
  logic report_done;

  assign report_outcome = wb_second ? split_outcome : wb_outcome;
  assign report_done = report_outcome == OUTCOME_DONE && !wb_mispredict_q;
  assign wb_done = wb_outcome == OUTCOME_DONE;
  assign wb_writes_now = wb_report && !wb_first && (report_done || report_outcome == OUTCOME_FAULT);
  assign wb_to_reread = wb_report && wb_mispredict_q && !wb_check_fault_q &&
      (!wb_split_q || wb_slow_q);

  // Revoke the wakeup unless the load writes back two cycles later
  assign wb_cancel = wb_live && wb_woken_q && !report_done;

  // Report the pass to the LQ, once for both parts of a split load
  assign lq.wb_valid = wb_report && !wb_first;
  assign lq.wb_lq_index = wb_info_q.pos[LqIndexWidth-1:0];
  assign lq.wb_outcome = report_outcome;
  assign lq.wb_wait_id = wb_second ? split_wait_id : wb_wait_id;
  assign lq.wb_wait_any = wb_second ? split_wait_any : !wb_open && wb_status_q.wait_any;
  assign lq.wb_wait_sq_pos = wb_second ? split_wait_sq_pos : stlf.wb_wait_sq_pos;
  assign lq.wb_va = wb_second ? split_first_va : wb_info_q.va;
  assign lq.wb_pa = wb_second ? split_first_pa : {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:0]};
  assign lq.wb_alias_flip = wb_second ? split_first_alias_flip : wb_alias_flip_q;
  assign lq.wb_fwd_any = wb_open && !wb_second && stlf.wb_fwd_any;
  assign lq.wb_fwd_oldest = stlf.wb_fwd_oldest;
  assign lq.wb_fwd_mask = (wb_open && !wb_second) ? stlf.wb_fwd_mask : '0;
  assign lq.wb_byte_mask = wb_second ? split_first_byte_mask : wb_byte_mask_q;
  assign lq.wb_split = wb_second;
  assign lq.wb_split_checked = wb_second && split_checked;
  assign lq.wb_wait_second = wb_second && split_wait_second;
  assign lq.wb_word2 = {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]};
  assign lq.wb_byte_mask2 = wb_byte_mask_q;
  assign lq.wb_alias_flip2 = wb_alias_flip_q;
  assign lq.wb_split_slow = wb_second && split_mispredict;
  assign lq.wb_atomic_fault = wb_atomic_q && !wb_open && wb_status_q.outcome == OUTCOME_FAULT;
  assign lq.wb_cause = wb_status_q.cause;

  // Hold a mispredicted load for the re-read
  always_ff @(posedge clk) begin
    if (rst) reread_valid_q <= 1'b0;
    else reread_valid_q <= wb_to_reread;
  end

  always_ff @(posedge clk) begin
    if (wb_to_reread) begin
      reread_complete_q <= report_outcome == OUTCOME_DONE;
      reread_first_q    <= wb_first;
      reread_second_q   <= wb_second;
      reread_info_q     <= wb_info_q;
      reread_fwd_mask_q <= stlf.wb_fwd_mask;
      reread_fwd_data_q <= stlf.wb_fwd_data;
    end
  end

  assign reread_live = reread_valid_q && !rst;
  assign reread_writes = reread_live && reread_complete_q && !reread_first_q && !flushed(
      flush_valid, flush_lq_tail, reread_info_q.pos
  );

  // Revoke the re-wake of t+3 when the held load does not finish. Split parts
  // are never re-woken.
  assign reread_cancel = reread_live && !reread_complete_q && !reread_first_q && !reread_second_q;

  // Merge and align

  logic [XLEN-1:0] load_value;
  logic [BYTES_PER_WORD-1:0] wb_fwd_mask;
  logic [WORD_WIDTH-1:0] wb_fwd_data;

  // Feed an uncached word in through the forwarding inputs
  assign wb_fwd_mask = wb_status_q.uncached_data ? '1 : stlf.wb_fwd_mask;
  assign wb_fwd_data = wb_status_q.uncached_data ? uncached.data_word : stlf.wb_fwd_data;

  // Share one aligner between the WB stage and the re-read
  flg_load_pipe_align u_align (
      .fwd_mask(reread_live ? reread_fwd_mask_q : wb_fwd_mask),
      .fwd_data(reread_live ? reread_fwd_data_q : wb_fwd_data),
      .l1_word(dc.wb_data),
      .byte_offset(reread_live ? reread_info_q.va[ByteOffsetWidth-1:0] :
          wb_info_q.va[ByteOffsetWidth-1:0]),
      .size(reread_live ? reread_info_q.size : wb_info_q.size),
      .is_unsigned(reread_live ? reread_info_q.is_unsigned : wb_info_q.is_unsigned),
      .value(load_value)
  );

  // Writeback port

  logic wb_fault;
  logic [CAUSE_WIDTH-1:0] wb_fault_cause;

  assign wb_fault = report_outcome == OUTCOME_FAULT;
  assign wb_fault_cause = wb_second ? split_cause : wb_part_cause;

  // Take an atomic result in a cycle that no load writes back
  logic atomic_writes;

  assign atomic_wb.ready = !rst && !wb_writes_now && !reread_writes;
  assign atomic_writes   = atomic_wb.valid && atomic_wb.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q  <= 1'b0;
      out_atomic_q <= 1'b0;
    end else begin
      out_valid_q  <= wb_writes_now || reread_writes || atomic_writes;
      out_atomic_q <= atomic_writes;
    end
  end

  always_ff @(posedge clk) begin
    if (atomic_writes) begin
      out_pos_q       <= atomic_wb.pos;
      out_rob_id_q    <= atomic_wb.rob_id;
      out_dest_q      <= atomic_wb.dest;
      out_data_q      <= atomic_wb.data;
      out_exception_q <= atomic_wb.exception;
      out_cause_q     <= atomic_wb.cause;
      out_tval_q      <= atomic_wb.tval;
    end else if (reread_writes) begin
      out_pos_q       <= reread_info_q.pos;
      out_rob_id_q    <= reread_info_q.rob_id;
      out_dest_q      <= reread_info_q.dest;
      out_data_q      <= reread_second_q ? split_value : load_value;
      out_exception_q <= 1'b0;
      out_cause_q     <= '0;
      out_tval_q      <= reread_info_q.va;
    end else if (wb_writes_now) begin
      out_pos_q       <= wb_info_q.pos;
      out_rob_id_q    <= wb_info_q.rob_id;
      out_dest_q      <= wb_info_q.dest;
      out_data_q      <= wb_fault ? '0 : (wb_second ? split_value : load_value);
      out_exception_q <= wb_fault;
      out_cause_q     <= wb_fault ? wb_fault_cause : '0;
      out_tval_q      <= wb_second ? split_tval : wb_info_q.va;
    end
  end

  assign wb_valid = out_valid_q && !rst && !flushed(flush_valid, flush_lq_tail, out_pos_q);
  assign wb_lq_index = out_pos_q[LqIndexWidth-1:0];
  assign wb_rob_id = out_rob_id_q;
  assign wb_dest = out_dest_q;
  assign wb_data = out_data_q;
  assign wb_exception = out_exception_q;
  assign wb_cause = out_cause_q;
  assign wb_tval = out_tval_q;

  // Wake for t+4, or again for t+5 after a mispredict
  always_ff @(posedge clk) begin
    if (rst) wake_valid_q <= 1'b0;
    else wake_valid_q <= data_rewake || tlb_wake;
  end

  always_ff @(posedge clk) begin
    if (data_rewake) begin
      wake_dest_q <= data_info_q.dest;
      wake_pos_q  <= data_info_q.pos;
    end else if (tlb_wake) begin
      wake_dest_q <= tlb_info_q.dest;
      wake_pos_q  <= tlb_info_q.pos;
    end
  end

  assign wakeup_valid = wake_valid_q && !rst && !flushed(flush_valid, flush_lq_tail, wake_pos_q);
  assign wakeup_dest = wake_dest_q;

  assign cancel_valid = wb_cancel || reread_cancel;
  assign cancel_dest = reread_live ? reread_info_q.dest : wb_info_q.dest;

  // Store-address search export

  // Leave the cancels out of the TLB-stage entry to keep the tag compare off
  // the search path. A cancelled load shown here can only cause a spare flush.
  assign lq.stage_valid[StageTlb] = tlb_read && tlb.hit && !tlb.page_fault && !tlb.access_fault;
  assign lq.stage_lq_index[StageTlb] = tlb_info_q.pos[LqIndexWidth-1:0];
  assign lq.stage_word[StageTlb] = {tlb.ppn, tlb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]};
  assign lq.stage_byte_mask[StageTlb] = tlb_info_q.byte_mask;

  assign lq.stage_valid[StageData] = data_open;
  assign lq.stage_lq_index[StageData] = data_info_q.pos[LqIndexWidth-1:0];
  assign lq.stage_word[StageData] = data_pa[PA_WIDTH-1:ByteOffsetWidth];
  assign lq.stage_byte_mask[StageData] = data_info_q.byte_mask;

  assign lq.stage_valid[StageWb] = wb_live && wb_open && wb_done;
  assign lq.stage_lq_index[StageWb] = wb_info_q.pos[LqIndexWidth-1:0];
  assign lq.stage_word[StageWb] = {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]};
  assign lq.stage_byte_mask[StageWb] = wb_byte_mask_q;

  // Show a split load's first part while its second part is in WB
  assign lq.stage_valid[StageHeld] = split_held_done && !held_discard;
  assign lq.stage_lq_index[StageHeld] = wb_info_q.pos[LqIndexWidth-1:0];
  assign lq.stage_word[StageHeld] = split_first_pa[PA_WIDTH-1:ByteOffsetWidth];
  assign lq.stage_byte_mask[StageHeld] = split_first_byte_mask;

  // Events

  assign evt_issue = ag_take;
  assign evt_split = ag_pair;
  assign evt_complete = wb_valid && !wb_exception && !out_atomic_q;
  // Count a retried pass in the WB slot it left empty
  assign evt_replay = (lq.wb_valid && report_outcome != OUTCOME_DONE &&
      report_outcome != OUTCOME_ATOMIC && !wb_fault) || retry_wb_q;
  assign evt_bank_conflict = (lq.wb_valid && report_outcome == OUTCOME_BANK_CONFLICT) || retry_wb_q;
  assign evt_way_mispredict = data_mispredict;
  assign evt_dtlb_miss = tlb_open && !retry_q && tlb.miss;
  assign evt_l1_miss = lq.wb_valid &&
      (report_outcome == OUTCOME_L1_MISS || report_outcome == OUTCOME_NO_MSHR);

  // The way and state of a hit are for the cache's own use, and both pipes
  // share this module, so they and the pipe number are not read here.
  logic unused_inputs;
  assign unused_inputs = ^{dc.data_way, dc.data_state, PIPE_INDEX[0]};

endmodule

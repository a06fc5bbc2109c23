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
    localparam int                                          LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int                                          SqIndexWidth = $clog2(SQ_ENTRIES)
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
    output logic evt_split,

    // Dependence predictor training by an in-pipe replay
    output logic                    train_valid,
    output logic [LqIndexWidth-1:0] train_lq_index,
    output logic [SqIndexWidth-1:0] train_sq_index
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int SqPosWidth = SqIndexWidth + 1;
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
    logic [SqPosWidth-1:0]    wait_sq_pos;
    logic                     uncached_data;
  } pass_status_t;

  localparam pass_status_t StatusOpen = '{
      resolved: 1'b0,
      outcome: OUTCOME_DONE,
      cause: '0,
      wait_id: '0,
      wait_any: 1'b0,
      wait_sq_pos: '0,
      uncached_data: 1'b0
  };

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
  logic [SqPosWidth-1:0] data_sq_tail_q;
  logic data_conflict_q;

  // Wakeup registers
  logic wake_valid_q;
  logic [DEST_WIDTH-1:0] wake_dest_q;
  logic [LqPosWidth-1:0] wake_pos_q;

  // AG stage

  logic ag_take;
  logic ag_wrap;
  logic [SIZE_WIDTH-1:0] ag_size;
  logic ag_unsigned;
  logic [DEST_WIDTH-1:0] ag_dest;
  logic [ROB_ID_WIDTH-1:0] ag_rob_id;
  logic [SqPosWidth-1:0] ag_sq_tail;
  logic ag_atomic;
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
  logic ag_split;
  logic ag_pair;
  logic ag_solo;
  logic ag_claim_crossing;
  logic ag_park;
  logic park_q;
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
      ready_q <= !lq.replay_claim && !ag_split && !second_gap_q && !retry_next && !atomic_wb.valid;
      claimed_q <= lq.replay_claim;
    end
  end

  // Retry a load that lost its bank in AG in the next cycle of the same pipe
  // The conflict is gone a cycle later, so the pass takes that cycle from new issue instead of
  // going round the LQ replay loop. The first pass then ends silently in the TLB stage. A
  // retried pass that loses again, one that meets a replay claim and a split load replay
  // through the LQ.
  assign retry_next = ag_take && !ag_park && dc.ag_valid && !dc.ag_grant && !ag_status.resolved &&
      !ag_crosses && !second_pending_q && !retry_q && !lq.replay_claim &&
      !position_flushed(
      flush_valid, QUEUE_POS_MAX_WIDTH'(flush_lq_tail), QUEUE_POS_MAX_WIDTH'(ag_pos), LqIndexWidth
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
  // Read the entry fields by the issued index alone
  // The core's index arrives late in the cycle and goes on to the tag ports, so
  // it meets no select here. The LQ answers with a presented replay's fields
  // itself, and a retried pass takes them from its first pass.
  assign lq.ag_lq_index = issue_lq_index;

  always_comb begin
    if (retry_q) begin
      ag_wrap     = tlb_info_q.pos[LqIndexWidth];
      ag_size     = tlb_info_q.size;
      ag_unsigned = tlb_info_q.is_unsigned;
      ag_dest     = tlb_info_q.dest;
      ag_rob_id   = tlb_info_q.rob_id;
      ag_sq_tail  = tlb_sq_tail_q;
      ag_atomic   = tlb_info_q.atomic;
    end else begin
      ag_wrap     = lq.ag_lq_wrap;
      ag_size     = lq.ag_size;
      ag_unsigned = lq.ag_unsigned;
      ag_dest     = lq.ag_dest;
      ag_rob_id   = lq.ag_rob_id;
      ag_sq_tail  = lq.ag_sq_tail;
      ag_atomic   = lq.ag_atomic;
    end
  end

  assign ag_pos  = {ag_wrap, ag_index};

  // Park a core issue that the predictor ties to an older store
  // The parked load enters no stage. The LQ takes its address from the TLB-stage register in the
  // next cycle and replays it once the store is ready. The bank request below is left ungated,
  // so the tie lookup stays off the path from the issue port to the bank arbiter.
  assign ag_park = ag_take && !claimed_q && !retry_q && lq.ag_dependence;

  flg_agu u_agu (
      .replay_select(claimed_q || retry_q),
      .base         (issue_base),
      .offset       (issue_offset),
      .replay_va    (retry_q ? tlb_info_q.va : lq.replay_va),
      .alias_flip   (ag_alias_flip),
      .size         (ag_size),
      .xlate_mode   (xlate_mode),
      .atomic       (ag_atomic),
      .va           (ag_va),
      .set          (ag_set),
      .bank         (ag_bank),
      .lane_mask    (ag_lane_mask),
      .byte_mask    (ag_byte_mask),
      .crosses      (ag_crosses),
      .fault        (ag_fault),
      .cause        (ag_cause)
  );

  // A parked split load still keeps the pipe's next issue cycle, as every split load does.
  // Pair the parts of a split load in consecutive cycles. When the next
  // cycle already belongs to a replay, the load replays as a whole instead,
  // and the replay selector keeps the cycle after a split replay free.
  assign ag_split = ag_take && ag_crosses && !ag_fault && !ag_replay_fault && !ag_uncached_data &&
      !lq.replay_claim;
  assign ag_pair = ag_split && !ag_park;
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
      second_gap_q <= ag_pair && ag_info.slow && !position_flushed(
          flush_valid,
          QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
          QUEUE_POS_MAX_WIDTH'(ag_pos),
          LqIndexWidth
      );
      second_pending_q <= ((ag_pair && !ag_info.slow) || second_gap_q) && !position_flushed(
          flush_valid,
          QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
          QUEUE_POS_MAX_WIDTH'(ag_pair ? ag_pos : second_base_q.pos),
          LqIndexWidth
      );
    end
  end

  always_ff @(posedge clk) begin
    if (ag_pair) begin
      second_base_q       <= ag_info;
      second_sq_tail_q    <= ag_sq_tail;
      second_alias_flip_q <= lq.replay_alias_flip2 && claimed_q;
    end
  end

  // Request the bank and tag read. An LR only translates here.
  // A load that crosses a word under a replay claim never requests, faulting or
  // not, because the fault check waits on the whole 64-bit add and would
  // otherwise reach the tag ports. A faulting pass ends in AG either way.
  assign ag_claim_crossing = ag_crosses && lq.replay_claim;
  assign dc.ag_valid = (ag_take && !ag_replay_fault && !ag_uncached_data && !ag_claim_crossing &&
      !ag_atomic) ||
      (second_pending_q && !rst);
  assign dc.ag_set = second_pending_q ? second_set : ag_set;
  assign dc.ag_bank = second_pending_q ? second_va[LINE_OFFSET_WIDTH-1:ByteOffsetWidth] : ag_bank;
  assign dc.ag_lane_mask = second_pending_q ?
      {|second_byte_mask[BYTES_PER_WORD-1:BYTES_PER_WORD/2], |second_byte_mask[BYTES_PER_WORD/2-1:0]} :
      ag_lane_mask;

  // Collect the pass fields
  always_comb begin
    ag_info.pos         = ag_pos;
    ag_info.rob_id      = ag_rob_id;
    ag_info.dest        = ag_dest;
    ag_info.size        = ag_size;
    ag_info.is_unsigned = ag_unsigned;
    ag_info.va          = ag_va;
    ag_info.alias_flip  = ag_alias_flip;
    // Name the second part's first byte when its fill answered with an error
    if (ag_replay_fault && lq.replay_fault_second) begin
      ag_info.va = {ag_va[VA_WIDTH-1:ByteOffsetWidth] + 1'b1, ByteOffsetWidth'(0)};
    end
    ag_info.atomic    = ag_atomic;
    ag_info.set       = ag_set;
    ag_info.byte_mask = ag_byte_mask;
    ag_info.split     = ag_pair;
    ag_info.second    = 1'b0;
    ag_info.clean     = claimed_q && lq.replay_split_clean;
    ag_info.slow      = claimed_q && lq.replay_split_slow;
  end

  // Record an address fault, a forced replay fault first
  always_comb begin
    if (ag_replay_fault) ag_status = resolve(OUTCOME_FAULT, CAUSE_LOAD_ACCESS);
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
  assign pipe_sq_tail = second_pending_q ? second_sq_tail_q : ag_sq_tail;

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_valid_q <= 1'b0;
      park_q <= 1'b0;
    end else begin
      tlb_valid_q <= pipe_take && !ag_park && !position_flushed(
          flush_valid,
          QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
          QUEUE_POS_MAX_WIDTH'(pipe_info.pos),
          LqIndexWidth
      );
      park_q <= ag_park && !position_flushed(
          flush_valid,
          QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
          QUEUE_POS_MAX_WIDTH'(ag_pos),
          LqIndexWidth
      );
    end
  end

  // Hand the parked load's address to the LQ
  assign lq.park_valid = park_q;
  assign lq.park_lq_index = tlb_info_q.pos[LqIndexWidth-1:0];
  assign lq.park_va = tlb_info_q.va;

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

  assign tlb_kill = position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(tlb_info_q.pos),
      LqIndexWidth
  );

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

  // Replay a load that meets a resolving store the forwarding port cannot take
  // The forwarding port matches a store resolving in this cycle in the TLB stage. A store
  // whose entry will not forward, and every store that resolves while the load is in the DATA
  // or WB stage or held as a split load's first part, makes the pass replay instead of writing
  // back, so the ordering check needs no flush for it.
  logic tlb_conflict;

  assign tlb_conflict = tlb_read && !stlf.resolve_forwards && stlf.resolve_valid && position_older(
      QUEUE_POS_MAX_WIDTH'(stlf.resolve_sq_pos), QUEUE_POS_MAX_WIDTH'(tlb_sq_tail_q), SqIndexWidth
  ) && stlf.resolve_word[PAGE_OFFSET_WIDTH-ByteOffsetWidth-1:0] == tlb_info_q.va[
      PAGE_OFFSET_WIDTH-1:ByteOffsetWidth] && |(stlf.resolve_byte_mask & tlb_info_q.byte_mask);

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
  // Wake a load even when the forwarding port holds back its data read, because its store's
  // data can be issued in this cycle and be forwarded in DATA. If it waits instead, the WB
  // stage cancels the wakeup.
  assign tlb_wake = tlb_translated && !tlb_kill &&
      !(tlb_info_q.split && (!tlb_info_q.second || tlb_info_q.slow));

  always_ff @(posedge clk) begin
    if (rst) data_valid_q <= 1'b0;
    else data_valid_q <= tlb_live && !tlb_kill && !retry_q;
  end

  // Check the PMP rules on the translated address, and use the registered answer in DATA
  logic tlb_pmp_allowed;
  logic data_pmp_allowed;

  flg_pmp u_pmp (
      .rules      (pmp),
      .word       ({tlb.ppn, tlb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]}),
      .byte_mask  (tlb_info_q.byte_mask),
      .needs_read (1'b1),
      .needs_write(1'b0),
      .allowed    (tlb_pmp_allowed)
  );

  always_ff @(posedge clk) begin
    if (tlb_live) begin
      data_pmp_allowed <= tlb_pmp_allowed;
      data_info_q   <= tlb_info_q;
      data_status_q <= tlb_status_next;
      data_ppn_q    <= tlb.ppn;
      data_sq_tail_q <= tlb_sq_tail_q;
      data_conflict_q <= tlb_conflict;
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
  logic data_lr;

  assign data_live = data_valid_q && !rst;
  assign data_open = data_live && !data_status_q.resolved;
  assign data_kill = position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(data_info_q.pos),
      LqIndexWidth
  );
  assign data_pa = {data_ppn_q, data_info_q.va[PAGE_OFFSET_WIDTH-1:0]};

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

  // Fault on the PMP answer, and keep both parts of a split load in cacheable memory
  logic data_check_fault;
  logic data_rewake;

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

  // WB stage, re-read and writeback port
  load_outcome_e report_outcome;
  // The stage export reads the position and address of a pass, and whole words
  /* verilator lint_off UNUSEDSIGNAL */
  held_load_t wb_info_q;
  logic [PA_WIDTH-1:0] split_first_pa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PPN_WIDTH-1:0] wb_ppn_q;
  logic [BYTES_PER_WORD-1:0] wb_byte_mask_q;
  logic wb_live;
  logic wb_open;
  logic wb_done;
  logic split_held_done;
  logic held_discard;
  logic [BYTES_PER_WORD-1:0] split_first_byte_mask;
  logic wb_fault;
  logic out_atomic_q;

  flg_load_pipe_writeback #(
      .LQ_ENTRIES   (LQ_ENTRIES),
      .SQ_ENTRIES   (SQ_ENTRIES),
      .load_info_t  (load_info_t),
      .held_load_t  (held_load_t),
      .pass_status_t(pass_status_t)
  ) u_writeback (
      .clk                  (clk),
      .rst                  (rst),
      .flush_valid          (flush_valid),
      .flush_lq_tail        (flush_lq_tail),
      .data_live            (data_live),
      .data_kill            (data_kill),
      .data_info_q          (data_info_q),
      .data_status_next     (data_status_next),
      .data_ppn_q           (data_ppn_q),
      .data_woken_q         (data_woken_q),
      .data_translated_q    (data_translated_q),
      .data_mispredict      (data_mispredict),
      .data_check_fault     (data_check_fault),
      .data_conflict_q      (data_conflict_q),
      .data_sq_tail         (data_sq_tail_q),
      .data_pmp_allowed     (data_pmp_allowed),
      .pma_cacheable        (pma_cacheable),
      .dc_data_hit          (dc.data_hit),
      .dc_wb_data_valid     (dc.wb_data_valid),
      .dc_wb_data           (dc.wb_data),
      .miss_result_valid    (miss.result_valid),
      .miss_result_allocated(miss.result_allocated),
      .miss_result_merged   (miss.result_merged),
      .miss_result_full     (miss.result_full),
      .miss_result_mshr_id  (miss.result_mshr_id),
      .lq_wb_valid          (lq.wb_valid),
      .lq_wb_lq_index       (lq.wb_lq_index),
      .lq_wb_outcome        (lq.wb_outcome),
      .lq_wb_wait_id        (lq.wb_wait_id),
      .lq_wb_wait_any       (lq.wb_wait_any),
      .lq_wb_wait_sq_pos    (lq.wb_wait_sq_pos),
      .lq_wb_va             (lq.wb_va),
      .lq_wb_pa             (lq.wb_pa),
      .lq_wb_alias_flip     (lq.wb_alias_flip),
      .lq_wb_fwd_any        (lq.wb_fwd_any),
      .lq_wb_fwd_oldest     (lq.wb_fwd_oldest),
      .lq_wb_fwd_mask       (lq.wb_fwd_mask),
      .lq_wb_byte_mask      (lq.wb_byte_mask),
      .lq_wb_atomic_fault   (lq.wb_atomic_fault),
      .lq_wb_cause          (lq.wb_cause),
      .lq_wb_split          (lq.wb_split),
      .lq_wb_split_checked  (lq.wb_split_checked),
      .lq_wb_wait_second    (lq.wb_wait_second),
      .lq_wb_word2          (lq.wb_word2),
      .lq_wb_byte_mask2     (lq.wb_byte_mask2),
      .lq_wb_fwd_mask2      (lq.wb_fwd_mask2),
      .lq_wb_alias_flip2    (lq.wb_alias_flip2),
      .lq_wb_split_slow     (lq.wb_split_slow),
      .stlf_wb_fwd_mask     (stlf.wb_fwd_mask),
      .stlf_wb_fwd_data     (stlf.wb_fwd_data),
      .stlf_wb_fwd_any      (stlf.wb_fwd_any),
      .stlf_wb_fwd_oldest   (stlf.wb_fwd_oldest),
      .stlf_wb_wait         (stlf.wb_wait),
      .stlf_wb_wait_sq_pos  (stlf.wb_wait_sq_pos),
      .resolve_valid        (stlf.resolve_valid),
      .resolve_word         (stlf.resolve_word),
      .resolve_byte_mask    (stlf.resolve_byte_mask),
      .resolve_sq_pos       (stlf.resolve_sq_pos),
      .ahead_valid          (stlf.ahead_valid),
      .ahead_page_word      (stlf.ahead_page_word),
      .ahead_byte_mask      (stlf.ahead_byte_mask),
      .ahead_sq_pos         (stlf.ahead_sq_pos),
      .uncached_data_word   (uncached.data_word),
      .atomic_wb            (atomic_wb),
      .train_valid          (train_valid),
      .train_lq_index       (train_lq_index),
      .train_sq_index       (train_sq_index),
      .wb_valid             (wb_valid),
      .wb_lq_index          (wb_lq_index),
      .wb_rob_id            (wb_rob_id),
      .wb_dest              (wb_dest),
      .wb_data              (wb_data),
      .wb_exception         (wb_exception),
      .wb_cause             (wb_cause),
      .wb_tval              (wb_tval),
      .cancel_valid         (cancel_valid),
      .cancel_dest          (cancel_dest),
      .wb_live              (wb_live),
      .wb_open              (wb_open),
      .wb_done              (wb_done),
      .wb_info_q            (wb_info_q),
      .wb_ppn_q             (wb_ppn_q),
      .wb_byte_mask_q       (wb_byte_mask_q),
      .split_held_done      (split_held_done),
      .held_discard         (held_discard),
      .split_first_pa       (split_first_pa),
      .split_first_byte_mask(split_first_byte_mask),
      .report_outcome       (report_outcome),
      .wb_fault             (wb_fault),
      .out_atomic_q         (out_atomic_q)
  );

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

  assign wakeup_valid = wake_valid_q && !rst && !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(wake_pos_q),
      LqIndexWidth
  );
  assign wakeup_dest = wake_dest_q;


  // Stage export for the line-loss marks and the LQ checker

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
  // Register every event so that none leaves the block from logic. The split start is
  // summed over the pipes and registered at the top.
  assign evt_split = ag_pair;

  always_ff @(posedge clk) begin
    if (rst) begin
      evt_issue          <= 1'b0;
      evt_complete       <= 1'b0;
      evt_replay         <= 1'b0;
      evt_bank_conflict  <= 1'b0;
      evt_way_mispredict <= 1'b0;
      evt_dtlb_miss      <= 1'b0;
      evt_l1_miss        <= 1'b0;
    end else begin
      evt_issue <= ag_take && !ag_park;
      evt_complete <= wb_valid && !wb_exception && !out_atomic_q;
      // Count a retried pass in the WB slot it left empty
      evt_replay <= (lq.wb_valid && report_outcome != OUTCOME_DONE &&
          report_outcome != OUTCOME_ATOMIC && !wb_fault) || retry_wb_q;
      evt_bank_conflict <= (lq.wb_valid && report_outcome == OUTCOME_BANK_CONFLICT) || retry_wb_q;
      evt_way_mispredict <= data_mispredict;
      evt_dtlb_miss <= tlb.valid && tlb.miss;
      evt_l1_miss <= lq.wb_valid &&
          (report_outcome == OUTCOME_L1_MISS || report_outcome == OUTCOME_NO_MSHR);
    end
  end

  // The way and state of a hit are for the cache's own use, and both pipes
  // share this module, so they and the pipe number are not read here.
  logic unused_inputs;
  assign unused_inputs = ^{dc.data_way, dc.data_state, PIPE_INDEX[0]};

endmodule

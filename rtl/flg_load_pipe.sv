// Load pipe

module flg_load_pipe
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    parameter  int PIPE_INDEX   = 0,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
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
    output logic evt_l1_miss
);

  localparam int LqPosWidth = LqIndexWidth + 1;
  localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1;
  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  localparam int StageTlb = 0;
  localparam int StageData = 1;
  localparam int StageWb = 2;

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
  } pass_status_t;

  localparam pass_status_t StatusOpen = '{
      resolved: 1'b0,
      outcome: OUTCOME_DONE,
      cause: '0,
      wait_id: '0,
      wait_any: 1'b0
  };

  function automatic logic position_older(input logic [LqPosWidth-1:0] a,
                                          input logic [LqPosWidth-1:0] b);
    if (a[LqPosWidth-1] == b[LqPosWidth-1]) return a[LqIndexWidth-1:0] < b[LqIndexWidth-1:0];
    return a[LqIndexWidth-1:0] >= b[LqIndexWidth-1:0];  // equal: head of a full queue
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

  // Issue ready and replay claim
  logic ready_q;
  logic claimed_q;

  // TLB stage
  logic tlb_valid_q;
  logic tlb_granted_q;
  load_info_t tlb_info_q;
  logic [SqPosWidth-1:0] tlb_sq_tail_q;
  pass_status_t tlb_status_q;

  // DATA stage
  logic data_valid_q;
  logic data_woken_q;
  load_info_t data_info_q;
  pass_status_t data_status_q;
  logic [PPN_WIDTH-1:0] data_ppn_q;

  // WB stage
  logic wb_stage_valid_q;
  logic wb_woken_q;
  logic wb_hit_q;
  logic wb_mispredict_q;
  logic wb_pmp_fault_q;
  held_load_t wb_info_q;
  logic wb_alias_flip_q;
  logic [BYTES_PER_WORD-1:0] wb_byte_mask_q;
  pass_status_t wb_status_q;
  logic [PPN_WIDTH-1:0] wb_ppn_q;

  // Re-read after a way mispredict
  logic reread_valid_q;
  logic reread_complete_q;
  held_load_t reread_info_q;
  logic [BYTES_PER_WORD-1:0] reread_fwd_mask_q;
  logic [WORD_WIDTH-1:0] reread_fwd_data_q;

  // Writeback and wakeup registers
  logic out_valid_q;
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
  load_info_t ag_info;
  pass_status_t ag_status;

  // Hold ready high out of reset so the first cycle accepts an issue
  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q   <= 1'b1;
      claimed_q <= 1'b0;
    end else begin
      ready_q   <= !lq.replay_claim;
      claimed_q <= lq.replay_claim;
    end
  end

  assign issue_ready = ready_q && !rst;

  // Select replay or core issue
  assign ag_take = !rst && (claimed_q ? lq.replay_valid : (issue_valid && ready_q));
  assign ag_index = claimed_q ? lq.replay_lq_index : issue_lq_index;
  assign ag_alias_flip = claimed_q && lq.replay_alias_flip;
  assign ag_replay_fault = claimed_q && lq.replay_fault;
  assign lq.ag_lq_index = ag_index;
  assign ag_pos = {lq.ag_lq_wrap, ag_index};

  flg_agu u_agu (
      .replay_select(claimed_q),
      .base         (issue_base),
      .offset       (issue_offset),
      .replay_va    (lq.replay_va),
      .alias_flip   (ag_alias_flip),
      .size         (lq.ag_size),
      .xlate_mode   (xlate_mode),
      .va           (ag_va),
      .set          (ag_set),
      .bank         (ag_bank),
      .lane_mask    (ag_lane_mask),
      .byte_mask    (ag_byte_mask),
      .fault        (ag_fault),
      .cause        (ag_cause)
  );

  // Request the bank and tag read
  assign dc.ag_valid = ag_take && !ag_replay_fault;
  assign dc.ag_set = ag_set;
  assign dc.ag_bank = ag_bank;
  assign dc.ag_lane_mask = ag_lane_mask;

  // Collect the pass fields
  always_comb begin
    ag_info.pos         = ag_pos;
    ag_info.rob_id      = lq.ag_rob_id;
    ag_info.dest        = lq.ag_dest;
    ag_info.size        = lq.ag_size;
    ag_info.is_unsigned = lq.ag_unsigned;
    ag_info.va          = ag_va;
    ag_info.alias_flip  = ag_alias_flip;
    ag_info.set         = ag_set;
    ag_info.byte_mask   = ag_byte_mask;
  end

  // Record an address fault, a forced replay fault first
  always_comb begin
    if (ag_replay_fault) ag_status = resolve(OUTCOME_FAULT, lq.replay_cause);
    else if (ag_fault) ag_status = resolve(OUTCOME_FAULT, ag_cause);
    else ag_status = StatusOpen;
  end

  always_ff @(posedge clk) begin
    if (rst) tlb_valid_q <= 1'b0;
    else tlb_valid_q <= ag_take && !flushed(flush_valid, flush_lq_tail, ag_pos);
  end

  always_ff @(posedge clk) begin
    if (ag_take) begin
      tlb_info_q    <= ag_info;
      tlb_sq_tail_q <= lq.ag_sq_tail;
      tlb_status_q  <= ag_status;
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

  // Look up the DTLB
  assign tlb.valid = tlb_open;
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
      end else if (!tlb_granted_q || dc.tlb_cancel) begin
        tlb_status_next = resolve(OUTCOME_BANK_CONFLICT, '0);
      end
    end
  end

  assign tlb_translated = tlb_open && !tlb_status_next.resolved;

  // Wake only a load that can still write back in t+4
  assign tlb_wake = tlb_translated && !stlf.tlb_no_read && !tlb_kill;

  always_ff @(posedge clk) begin
    if (rst) data_valid_q <= 1'b0;
    else data_valid_q <= tlb_live && !tlb_kill;
  end

  always_ff @(posedge clk) begin
    if (tlb_live) begin
      data_info_q   <= tlb_info_q;
      data_status_q <= tlb_status_next;
      data_ppn_q    <= tlb.ppn;
      data_woken_q  <= tlb_wake;
    end
  end

  // DATA stage

  logic data_live;
  logic data_kill;
  logic [PA_WIDTH-1:0] data_pa;

  assign data_live = data_valid_q && !rst;
  assign data_open = data_live && !data_status_q.resolved;
  assign data_kill = flushed(flush_valid, flush_lq_tail, data_info_q.pos);
  assign data_pa   = {data_ppn_q, data_info_q.va[PAGE_OFFSET_WIDTH-1:0]};

  // Check the PMP rules
  logic data_pmp_allowed;
  logic data_pmp_fault;

  flg_pmp u_pmp (
      .rules      (pmp),
      .word       (data_pa[PA_WIDTH-1:ByteOffsetWidth]),
      .byte_mask  (data_info_q.byte_mask),
      .needs_read (1'b1),
      .needs_write(1'b0),
      .allowed    (data_pmp_allowed)
  );

  assign data_pmp_fault = data_open && !data_pmp_allowed;

  // Compare tags
  assign dc.data_valid = data_open;
  assign dc.data_ptag = data_ppn_q;

  // Look up the MSHRs, straight from the tag compare. A PMP fault sends no
  // request, and its compare runs beside the tag compare.
  assign miss.lookup_valid = data_open && !data_kill && !data_pmp_fault;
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
      wb_alias_flip_q <= data_info_q.alias_flip;
      wb_byte_mask_q <= data_info_q.byte_mask;
      wb_status_q <= data_status_q;
      wb_ppn_q <= data_ppn_q;
      wb_woken_q <= data_woken_q;
      wb_hit_q <= dc.data_hit;
      wb_mispredict_q <= data_mispredict;
      wb_pmp_fault_q <= data_pmp_fault;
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
      wb_outcome = wb_status_q.outcome;
    end else if (wb_pmp_fault_q) begin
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

  // A PMP fault found beside a mispredict writes back at once, and the
  // re-read of the next cycle is left unused.
  assign wb_done = wb_outcome == OUTCOME_DONE;
  assign wb_writes_now = wb_report &&
      ((!wb_mispredict_q && wb_done) || wb_outcome == OUTCOME_FAULT);
  assign wb_to_reread = wb_report && wb_mispredict_q && !wb_pmp_fault_q;

  // Revoke the wakeup of t+2 unless the load writes back in t+4
  assign wb_cancel = wb_live && wb_woken_q && !(wb_done && !wb_mispredict_q);

  // Report the pass to the LQ
  assign lq.wb_valid = wb_report;
  assign lq.wb_lq_index = wb_info_q.pos[LqIndexWidth-1:0];
  assign lq.wb_outcome = wb_outcome;
  assign lq.wb_wait_id = wb_wait_id;
  assign lq.wb_wait_any = !wb_open && wb_status_q.wait_any;
  assign lq.wb_wait_sq_pos = stlf.wb_wait_sq_pos;
  assign lq.wb_va = wb_info_q.va;
  assign lq.wb_pa = {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:0]};
  assign lq.wb_alias_flip = wb_alias_flip_q;
  assign lq.wb_fwd_any = wb_open && stlf.wb_fwd_any;
  assign lq.wb_fwd_oldest = stlf.wb_fwd_oldest;
  assign lq.wb_fwd_mask = wb_open ? stlf.wb_fwd_mask : '0;
  assign lq.wb_byte_mask = wb_byte_mask_q;

  // Hold a mispredicted load for the re-read
  always_ff @(posedge clk) begin
    if (rst) reread_valid_q <= 1'b0;
    else reread_valid_q <= wb_to_reread;
  end

  always_ff @(posedge clk) begin
    if (wb_to_reread) begin
      reread_complete_q <= wb_done;
      reread_info_q     <= wb_info_q;
      reread_fwd_mask_q <= stlf.wb_fwd_mask;
      reread_fwd_data_q <= stlf.wb_fwd_data;
    end
  end

  assign reread_live = reread_valid_q && !rst;
  assign reread_writes = reread_live && reread_complete_q && !flushed(
      flush_valid, flush_lq_tail, reread_info_q.pos
  );

  // Revoke the re-wake of t+3 when the held load does not finish
  assign reread_cancel = reread_live && !reread_complete_q;

  // Merge and align

  logic [XLEN-1:0] load_value;

  // Share one aligner between the WB stage and the re-read
  flg_load_pipe_align u_align (
      .fwd_mask(reread_live ? reread_fwd_mask_q : stlf.wb_fwd_mask),
      .fwd_data(reread_live ? reread_fwd_data_q : stlf.wb_fwd_data),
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

  assign wb_fault = wb_outcome == OUTCOME_FAULT;
  assign wb_fault_cause = wb_open ? CAUSE_LOAD_ACCESS : wb_status_q.cause;

  always_ff @(posedge clk) begin
    if (rst) out_valid_q <= 1'b0;
    else out_valid_q <= wb_writes_now || reread_writes;
  end

  always_ff @(posedge clk) begin
    if (reread_writes) begin
      out_pos_q       <= reread_info_q.pos;
      out_rob_id_q    <= reread_info_q.rob_id;
      out_dest_q      <= reread_info_q.dest;
      out_data_q      <= load_value;
      out_exception_q <= 1'b0;
      out_cause_q     <= '0;
      out_tval_q      <= reread_info_q.va;
    end else if (wb_writes_now) begin
      out_pos_q       <= wb_info_q.pos;
      out_rob_id_q    <= wb_info_q.rob_id;
      out_dest_q      <= wb_info_q.dest;
      out_data_q      <= wb_fault ? '0 : load_value;
      out_exception_q <= wb_fault;
      out_cause_q     <= wb_fault ? wb_fault_cause : '0;
      out_tval_q      <= wb_info_q.va;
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
    else wake_valid_q <= (data_mispredict && !data_kill && !data_pmp_fault) || tlb_wake;
  end

  always_ff @(posedge clk) begin
    if (data_mispredict) begin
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

  // Events

  assign evt_issue = ag_take;
  assign evt_complete = wb_valid && !wb_exception;
  assign evt_replay = wb_report && !wb_done && !wb_fault;
  assign evt_bank_conflict = wb_report && wb_outcome == OUTCOME_BANK_CONFLICT;
  assign evt_way_mispredict = data_mispredict;
  assign evt_dtlb_miss = tlb_open && tlb.miss;
  assign evt_l1_miss = wb_report &&
      (wb_outcome == OUTCOME_L1_MISS || wb_outcome == OUTCOME_NO_MSHR);

  // The way and state of a hit are for the cache's own use, and both pipes
  // share this module, so they and the pipe number are not read here.
  logic unused_inputs;
  assign unused_inputs = ^{dc.data_way, dc.data_state, PIPE_INDEX[0]};

endmodule

// Load pipe WB stage and writeback

module flg_load_pipe_writeback
  import flg_pkg::*;
#(
    parameter  int  LQ_ENTRIES    = 72,
    parameter  int  SQ_ENTRIES    = 48,
    parameter  type load_info_t   = logic,
    parameter  type held_load_t   = logic,
    parameter  type pass_status_t = logic,
    localparam int  LqIndexWidth  = $clog2(LQ_ENTRIES),
    localparam int  LqPosWidth    = LqIndexWidth + 1,
    localparam int  SqIndexWidth  = $clog2(SQ_ENTRIES),
    localparam int  SqPosWidth    = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Flush
    input logic                  flush_valid,
    input logic [LqIndexWidth:0] flush_lq_tail,

    // DATA stage
    input logic                          data_live,
    input logic                          data_kill,
    // The pass fields that only the earlier stages use are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input load_info_t                    data_info_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input pass_status_t                  data_status_next,
    input logic         [ PPN_WIDTH-1:0] data_ppn_q,
    input logic                          data_woken_q,
    input logic                          data_translated_q,
    input logic                          data_mispredict,
    input logic                          data_check_fault,
    input logic                          data_conflict_q,
    input logic         [SqPosWidth-1:0] data_sq_tail,
    input logic                          data_pmp_allowed,
    input logic                          pma_cacheable,

    // Units
    input  logic                                          dc_data_hit,
    input  logic                                          dc_wb_data_valid,
    input  logic                 [        WORD_WIDTH-1:0] dc_wb_data,
    input  logic                                          miss_result_valid,
    input  logic                                          miss_result_allocated,
    input  logic                                          miss_result_merged,
    input  logic                                          miss_result_full,
    input  logic                 [     MSHR_ID_WIDTH-1:0] miss_result_mshr_id,
    output logic                                          lq_wb_valid,
    output logic                 [      LqIndexWidth-1:0] lq_wb_lq_index,
    output logic                 [LOAD_OUTCOME_WIDTH-1:0] lq_wb_outcome,
    output logic                 [     MSHR_ID_WIDTH-1:0] lq_wb_wait_id,
    output logic                                          lq_wb_wait_any,
    output logic                 [        SqPosWidth-1:0] lq_wb_wait_sq_pos,
    output logic                 [          VA_WIDTH-1:0] lq_wb_va,
    output logic                 [          PA_WIDTH-1:0] lq_wb_pa,
    output logic                                          lq_wb_alias_flip,
    output logic                                          lq_wb_fwd_any,
    output logic                 [        SqPosWidth-1:0] lq_wb_fwd_oldest,
    output logic                 [    BYTES_PER_WORD-1:0] lq_wb_fwd_mask,
    output logic                 [    BYTES_PER_WORD-1:0] lq_wb_byte_mask,
    output logic                                          lq_wb_atomic_fault,
    output logic                 [       CAUSE_WIDTH-1:0] lq_wb_cause,
    output logic                                          lq_wb_split,
    output logic                                          lq_wb_split_checked,
    output logic                                          lq_wb_wait_second,
    output logic                 [   WORD_ADDR_WIDTH-1:0] lq_wb_word2,
    output logic                 [    BYTES_PER_WORD-1:0] lq_wb_byte_mask2,
    output logic                 [    BYTES_PER_WORD-1:0] lq_wb_fwd_mask2,
    output logic                                          lq_wb_alias_flip2,
    output logic                                          lq_wb_split_slow,
    input  logic                 [    BYTES_PER_WORD-1:0] stlf_wb_fwd_mask,
    input  logic                 [        WORD_WIDTH-1:0] stlf_wb_fwd_data,
    input  logic                                          stlf_wb_fwd_any,
    input  logic                 [        SqPosWidth-1:0] stlf_wb_fwd_oldest,
    input  logic                                          stlf_wb_wait,
    input  logic                 [        SqPosWidth-1:0] stlf_wb_wait_sq_pos,
    input  logic                                          resolve_valid,
    input  logic                 [   WORD_ADDR_WIDTH-1:0] resolve_word,
    input  logic                 [    BYTES_PER_WORD-1:0] resolve_byte_mask,
    input  logic                 [        SqPosWidth-1:0] resolve_sq_pos,
    input  logic                                          ahead_valid,
    input  logic                 [   PAGE_WORD_WIDTH-1:0] ahead_page_word,
    input  logic                 [    BYTES_PER_WORD-1:0] ahead_byte_mask,
    input  logic                 [        SqPosWidth-1:0] ahead_sq_pos,
    input  logic                 [        WORD_WIDTH-1:0] uncached_data_word,
           flg_atomic_wb_if.pipe                          atomic_wb,

    // Dependence predictor training by an in-pipe replay, in the store's fourth cycle
    output logic                    train_valid,
    output logic [LqIndexWidth-1:0] train_lq_index,
    output logic [SqIndexWidth-1:0] train_sq_index,

    // Writeback
    output logic                    wb_valid,
    output logic [LqIndexWidth-1:0] wb_lq_index,
    output logic [ROB_ID_WIDTH-1:0] wb_rob_id,
    output logic [  DEST_WIDTH-1:0] wb_dest,
    output logic [        XLEN-1:0] wb_data,
    output logic                    wb_exception,
    output logic [ CAUSE_WIDTH-1:0] wb_cause,
    output logic [        XLEN-1:0] wb_tval,

    // Cancel
    output logic                  cancel_valid,
    output logic [DEST_WIDTH-1:0] cancel_dest,

    // WB stage state for the search export and the events
    output logic                               wb_live,
    output logic                               wb_open,
    output logic                               wb_done,
    output held_load_t                         wb_info_q,
    output logic          [     PPN_WIDTH-1:0] wb_ppn_q,
    output logic          [BYTES_PER_WORD-1:0] wb_byte_mask_q,
    output logic                               split_held_done,
    output logic                               held_discard,
    output logic          [      PA_WIDTH-1:0] split_first_pa,
    output logic          [BYTES_PER_WORD-1:0] split_first_byte_mask,
    output load_outcome_e                      report_outcome,
    output logic                               wb_fault,
    output logic                               out_atomic_q
);

  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  // Match a resolving store against a pass that took its forwarding before the store was seen
  function automatic logic meets_resolve(input logic [SqPosWidth-1:0] load_sq_tail,
                                         input logic [WORD_ADDR_WIDTH-1:0] word,
                                         input logic [BYTES_PER_WORD-1:0] byte_mask);
    return resolve_valid && position_older(QUEUE_POS_MAX_WIDTH'(resolve_sq_pos),
                                           QUEUE_POS_MAX_WIDTH'(load_sq_tail), SqIndexWidth) &&
        resolve_word == word && |(resolve_byte_mask & byte_mask);
  endfunction

  // Match the store that can resolve next cycle against a pass that will then be past DATA
  // The WB stage and a held first part use only this registered match in the cycle the store
  // resolves, so the resolving address never reaches the outcome, the cancel or the LQ update.
  // The word within the page stands for the word, and a store to another page at the same
  // offset replays the pass too.
  function automatic logic meets_ahead(input logic [SqPosWidth-1:0] load_sq_tail,
                                       input logic [PAGE_OFFSET_WIDTH-1:ByteOffsetWidth] page_word,
                                       input logic [BYTES_PER_WORD-1:0] byte_mask);
    return ahead_valid && position_older(QUEUE_POS_MAX_WIDTH'(ahead_sq_pos),
                                         QUEUE_POS_MAX_WIDTH'(load_sq_tail), SqIndexWidth) &&
        ahead_page_word == page_word && |(ahead_byte_mask & byte_mask);
  endfunction

  logic data_conflict;

  assign data_conflict = data_conflict_q || meets_resolve(
      data_sq_tail,
      {data_ppn_q, data_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]},
      data_info_q.byte_mask
  );

  // WB stage
  logic wb_stage_valid_q;
  logic wb_conflict_q;
  logic wb_ahead_q;
  logic [SqPosWidth-1:0] wb_sq_tail_q;
  logic wb_woken_q;
  logic wb_hit_q;
  logic wb_atomic_q;
  logic wb_mispredict_q;
  logic wb_check_fault_q;
  logic wb_split_q;
  logic wb_second_q;
  logic wb_slow_q;
  logic wb_checked_q;
  logic wb_alias_flip_q;
  pass_status_t wb_status_q;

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
  logic [LqPosWidth-1:0] out_pos_q;
  logic [ROB_ID_WIDTH-1:0] out_rob_id_q;
  logic [DEST_WIDTH-1:0] out_dest_q;
  logic [XLEN-1:0] out_data_q;
  logic out_exception_q;
  logic [CAUSE_WIDTH-1:0] out_cause_q;
  logic [XLEN-1:0] out_tval_q;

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
      wb_hit_q <= dc_data_hit;
      wb_atomic_q <= data_info_q.atomic;
      wb_mispredict_q <= data_mispredict;
      wb_check_fault_q <= data_check_fault;
      wb_conflict_q <= data_conflict;
      wb_ahead_q <= meets_ahead(
          data_sq_tail, data_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth], data_info_q.byte_mask
      );
      wb_sq_tail_q <= data_sq_tail;
      wb_checked_q <= data_translated_q && data_pmp_allowed &&
          !(data_info_q.split && !pma_cacheable);
    end
  end

  // WB stage

  logic wb_kill;
  logic wb_report;
  logic wb_full_forward;
  logic wb_writes_now;
  logic wb_to_reread;
  logic wb_cancel;
  logic reread_live;
  logic reread_writes;
  logic reread_cancel;
  load_outcome_e wb_outcome;
  logic [MSHR_ID_WIDTH-1:0] wb_wait_id;
  logic [SqPosWidth-1:0] wb_wait_sq_pos;

  assign wb_live = wb_stage_valid_q && !rst;
  assign wb_kill = position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(wb_info_q.pos),
      LqIndexWidth
  );
  assign wb_report = wb_live && !wb_kill;
  assign wb_open = !wb_status_q.resolved;

  // Name the store a held pass waits for, which the predictor chose in the TLB stage
  assign wb_wait_sq_pos = wb_open ? stlf_wb_wait_sq_pos : wb_status_q.wait_sq_pos;
  assign wb_full_forward = (stlf_wb_fwd_mask & wb_byte_mask_q) == wb_byte_mask_q;

  // Decide the outcome of the pass, and replay a finished pass that a resolving store meets
  logic wb_conflict;

  assign wb_conflict = wb_conflict_q || (resolve_valid && wb_ahead_q);

  always_comb begin
    wb_outcome = OUTCOME_CANCELLED;
    wb_wait_id = wb_status_q.wait_id;
    if (!wb_open) begin
      // An LR's fault goes back through the atomics unit with its result, on pipe 0
      wb_outcome = wb_atomic_q && wb_status_q.outcome == OUTCOME_FAULT ? OUTCOME_ATOMIC :
          wb_status_q.outcome;
    end else if (wb_check_fault_q) begin
      wb_outcome = OUTCOME_FAULT;
    end else if (stlf_wb_wait) begin
      wb_outcome = OUTCOME_FWD_WAIT;
    end else if (wb_full_forward) begin
      wb_outcome = OUTCOME_DONE;
    end else if (wb_hit_q) begin
      // A hit whose word did not come back replays at once
      if (wb_mispredict_q || dc_wb_data_valid) wb_outcome = OUTCOME_DONE;
    end else if (miss_result_valid && (miss_result_allocated || miss_result_merged)) begin
      wb_outcome = OUTCOME_L1_MISS;
      wb_wait_id = miss_result_mshr_id;
    end else if (miss_result_valid && miss_result_full) begin
      wb_outcome = OUTCOME_NO_MSHR;
    end
    if (wb_open && wb_conflict && wb_outcome == OUTCOME_DONE) wb_outcome = OUTCOME_CANCELLED;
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
  logic split_first_alias_flip;
  logic split_mispredict;
  logic [CAUSE_WIDTH-1:0] wb_part_cause;
  logic [LqPosWidth-1:0] held_pos_q;

  assign wb_first = wb_split_q && !wb_second_q;
  assign wb_second = wb_second_q;

  // A part whose word comes back a cycle late is used only when the parts
  // run a cycle apart, so that each can take the re-read
  assign wb_part_outcome = (wb_mispredict_q && !wb_slow_q && wb_outcome == OUTCOME_DONE) ?
      OUTCOME_CANCELLED : wb_outcome;

  // Hold the first part's position, store tail and forwarding, which the LQ records with the
  // second part's
  logic [SqPosWidth-1:0] held_sq_tail_q;
  logic held_conflict;
  logic held_fwd_any_q;
  logic held_fwd_clean_q;
  logic [SqPosWidth-1:0] held_fwd_oldest_q;
  logic [BYTES_PER_WORD-1:0] held_fwd_mask_q;

  always_ff @(posedge clk) begin
    if (wb_report && wb_first) begin
      held_pos_q <= wb_info_q.pos;
      held_sq_tail_q <= wb_sq_tail_q;
      held_fwd_any_q <= stlf_wb_fwd_any;
      held_fwd_clean_q <= stlf_wb_fwd_any || stlf_wb_fwd_mask == '0;
      held_fwd_oldest_q <= stlf_wb_fwd_oldest;
      held_fwd_mask_q <= stlf_wb_fwd_mask;
    end
  end

  // Drop a held first part whose load a flush discards
  assign held_discard = position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(held_pos_q),
      LqIndexWidth
  );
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
      .first_conflict    (held_conflict),
      .mispredict        (wb_mispredict_q),
      .outcome           (wb_part_outcome),
      .cause             (wb_part_cause),
      .wait_id           (wb_wait_id),
      .wait_any          (!wb_open && wb_status_q.wait_any),
      .wait_sq_pos       (wb_wait_sq_pos),
      .checked           (wb_checked_q),
      .fwd_mask          (reread_live ? reread_fwd_mask_q : stlf_wb_fwd_mask),
      .fwd_data          (reread_live ? reread_fwd_data_q : stlf_wb_fwd_data),
      .l1_word           (dc_wb_data),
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

  // Cover both the part held now and the WB-stage first part that may be held next cycle
  logic held_ahead_q;

  always_ff @(posedge clk) begin
    held_ahead_q <= meets_ahead(wb_sq_tail_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth],
                                wb_byte_mask_q) || meets_ahead(
        held_sq_tail_q, split_first_pa[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth], split_first_byte_mask);
  end

  assign held_conflict = resolve_valid && held_ahead_q;

  // Train the predictor on a load that a resolving older store makes replay in DATA or WB
  // The WB-stage pass goes first. A pass without a translation is left out, because its DATA
  // compare used no physical page.
  logic train_wb;
  logic train_data;

  assign train_wb = resolve_valid && wb_ahead_q && wb_report && wb_checked_q;
  assign train_data = meets_resolve(
      data_sq_tail,
      {data_ppn_q, data_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]},
      data_info_q.byte_mask
  ) && data_live && !data_kill && data_translated_q;

  always_ff @(posedge clk) begin
    if (rst) train_valid <= 1'b0;
    else train_valid <= train_wb || train_data;
  end

  always_ff @(posedge clk) begin
    if (train_wb || train_data) begin
      train_lq_index <= train_wb ? wb_info_q.pos[LqIndexWidth-1:0] :
          data_info_q.pos[LqIndexWidth-1:0];
      train_sq_index <= resolve_sq_pos[SqIndexWidth-1:0];
    end
  end

  // A PMP fault found beside a mispredict writes back at once, and the
  // re-read of the next cycle is left unused.
  logic report_done;

  assign report_outcome = wb_second ? split_outcome : wb_outcome;
  assign report_done = report_outcome == OUTCOME_DONE && !wb_mispredict_q;
  assign wb_done = wb_outcome == OUTCOME_DONE;
  assign wb_writes_now = wb_report && !wb_first && (report_done || report_outcome == OUTCOME_FAULT);
  assign wb_to_reread = wb_report && wb_mispredict_q && !wb_check_fault_q &&
      (!wb_split_q || wb_slow_q);

  // Revoke the wakeup unless the load writes back two cycles later
  assign wb_cancel = wb_live && wb_woken_q && !report_done;

  // Combine the forwarding of both parts. A part whose bytes came partly from the store buffer
  // leaves the whole load unforwarded, and the older of the two oldest suppliers stands for both.
  logic split_fwd_any;
  logic [SqPosWidth-1:0] split_fwd_oldest;

  always_comb begin
    split_fwd_any = (held_fwd_any_q || stlf_wb_fwd_any) && held_fwd_clean_q &&
        (stlf_wb_fwd_any || stlf_wb_fwd_mask == '0);
    split_fwd_oldest = held_fwd_any_q ? held_fwd_oldest_q : stlf_wb_fwd_oldest;
    if (held_fwd_any_q && stlf_wb_fwd_any && position_older(
            QUEUE_POS_MAX_WIDTH'(stlf_wb_fwd_oldest),
            QUEUE_POS_MAX_WIDTH'(held_fwd_oldest_q),
            SqIndexWidth
        ))
      split_fwd_oldest = stlf_wb_fwd_oldest;
  end

  // Report the pass to the LQ, once for both parts of a split load
  assign lq_wb_valid = wb_report && !wb_first;
  assign lq_wb_lq_index = wb_info_q.pos[LqIndexWidth-1:0];
  assign lq_wb_outcome = report_outcome;
  assign lq_wb_wait_id = wb_second ? split_wait_id : wb_wait_id;
  assign lq_wb_wait_any = wb_second ? split_wait_any : !wb_open && wb_status_q.wait_any;
  assign lq_wb_wait_sq_pos = wb_second ? split_wait_sq_pos : wb_wait_sq_pos;
  assign lq_wb_va = wb_second ? split_first_va : wb_info_q.va;
  assign lq_wb_pa = wb_second ? split_first_pa : {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:0]};
  assign lq_wb_alias_flip = wb_second ? split_first_alias_flip : wb_alias_flip_q;
  assign lq_wb_fwd_any = wb_open && (wb_second ? split_fwd_any : stlf_wb_fwd_any);
  assign lq_wb_fwd_oldest = wb_second ? split_fwd_oldest : stlf_wb_fwd_oldest;
  assign lq_wb_fwd_mask = !wb_open ? '0 : (wb_second ? held_fwd_mask_q : stlf_wb_fwd_mask);
  assign lq_wb_fwd_mask2 = (wb_open && wb_second) ? stlf_wb_fwd_mask : '0;
  assign lq_wb_byte_mask = wb_second ? split_first_byte_mask : wb_byte_mask_q;
  assign lq_wb_split = wb_second;
  assign lq_wb_split_checked = wb_second && split_checked;
  assign lq_wb_wait_second = wb_second && split_wait_second;
  assign lq_wb_word2 = {wb_ppn_q, wb_info_q.va[PAGE_OFFSET_WIDTH-1:ByteOffsetWidth]};
  assign lq_wb_byte_mask2 = wb_byte_mask_q;
  assign lq_wb_alias_flip2 = wb_alias_flip_q;
  assign lq_wb_split_slow = wb_second && split_mispredict;
  assign lq_wb_atomic_fault = wb_atomic_q && !wb_open && wb_status_q.outcome == OUTCOME_FAULT;
  assign lq_wb_cause = wb_status_q.cause;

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
      reread_fwd_mask_q <= stlf_wb_fwd_mask;
      reread_fwd_data_q <= stlf_wb_fwd_data;
    end
  end

  assign reread_live = reread_valid_q && !rst;
  assign reread_writes = reread_live && reread_complete_q && !reread_first_q && !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(reread_info_q.pos),
      LqIndexWidth
  );

  // Revoke the re-wake of t+3 when the held load does not finish. Split parts
  // are never re-woken.
  assign reread_cancel = reread_live && !reread_complete_q && !reread_first_q && !reread_second_q;

  // Merge and align

  logic [XLEN-1:0] load_value;
  logic [BYTES_PER_WORD-1:0] wb_fwd_mask;
  logic [WORD_WIDTH-1:0] wb_fwd_data;

  // Feed an uncached word in through the forwarding inputs
  assign wb_fwd_mask = wb_status_q.uncached_data ? '1 : stlf_wb_fwd_mask;
  assign wb_fwd_data = wb_status_q.uncached_data ? uncached_data_word : stlf_wb_fwd_data;

  // Share one aligner between the WB stage and the re-read
  flg_load_pipe_align u_align (
      .fwd_mask(reread_live ? reread_fwd_mask_q : wb_fwd_mask),
      .fwd_data(reread_live ? reread_fwd_data_q : wb_fwd_data),
      .l1_word(dc_wb_data),
      .byte_offset(reread_live ? reread_info_q.va[ByteOffsetWidth-1:0] :
          wb_info_q.va[ByteOffsetWidth-1:0]),
      .size(reread_live ? reread_info_q.size : wb_info_q.size),
      .is_unsigned(reread_live ? reread_info_q.is_unsigned : wb_info_q.is_unsigned),
      .value(load_value)
  );

  // Writeback port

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

  assign wb_valid = out_valid_q && !rst && !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
      QUEUE_POS_MAX_WIDTH'(out_pos_q),
      LqIndexWidth
  );
  assign wb_lq_index = out_pos_q[LqIndexWidth-1:0];
  assign wb_rob_id = out_rob_id_q;
  assign wb_dest = out_dest_q;
  assign wb_data = out_data_q;
  assign wb_exception = out_exception_q;
  assign wb_cause = out_cause_q;
  assign wb_tval = out_tval_q;

  assign cancel_valid = wb_cancel || reread_cancel;
  assign cancel_dest = reread_live ? reread_info_q.dest : wb_info_q.dest;

endmodule

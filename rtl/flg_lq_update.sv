// Load queue entry update

module flg_lq_update
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter type entry_control_t = logic,
    parameter type entry_result_t = logic,
    parameter type entry_update_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_control_t [LQ_ENTRIES-1:0] control_q,
    output entry_control_t [LQ_ENTRIES-1:0] control_next,
    output logic [LQ_ENTRIES-1:0] control_enable,
    output entry_result_t [LQ_ENTRIES-1:0] result_next,
    output logic [LQ_ENTRIES-1:0] result_enable,
    input logic [LQ_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,

    // Allocation, commit, flush and replay
    input logic [LQ_ENTRIES-1:0] alloc_hit,
    input logic [LQ_ENTRIES-1:0] alloc_wrap,
    input logic [LQ_ENTRIES-1:0] kill,
    input logic [LQ_ENTRIES-1:0] commit_hit,
    input logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot,
    input logic [LQ_ENTRIES-1:0] accept_hit,
    input logic [LQ_ENTRIES-1:0] mark_set,
    input logic [LOAD_PIPES-1:0] wb_mark,
    input logic mdp_disabled,

    // Pipe passes
    input logic [LOAD_PIPES-1:0] wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,
    input logic [LOAD_PIPES-1:0][MSHR_ID_WIDTH-1:0] wb_wait_id,
    input logic [LOAD_PIPES-1:0] wb_wait_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_wait_sq_pos,
    input logic [LOAD_PIPES-1:0][VA_WIDTH-1:0] wb_va,
    input logic [LOAD_PIPES-1:0][PA_WIDTH-1:0] wb_pa,
    input logic [LOAD_PIPES-1:0] wb_alias_flip,
    input logic [LOAD_PIPES-1:0] wb_fwd_any,
    input logic [LOAD_PIPES-1:0][SqPosWidth-1:0] wb_fwd_oldest,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_fwd_mask,
    input logic [LOAD_PIPES-1:0][BYTES_PER_WORD-1:0] wb_byte_mask,
    input logic [LOAD_PIPES-1:0] wb_split_checked,
    input logic [LOAD_PIPES-1:0] wb_wait_second,
    input logic [LOAD_PIPES-1:0] wb_alias_flip2,
    input logic [LOAD_PIPES-1:0] wb_atomic_fault,
    output logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit,
    output logic [LQ_ENTRIES-1:0] atomic_resolved_hit,
    output entry_result_t [LOAD_PIPES-1:0] pass_result,

    // Unit interfaces
    input logic pipe0_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe0_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe0_wb_fwd_mask2,
    input logic pipe0_wb_split_slow,
    input logic pipe1_wb_split,
    input logic [WORD_ADDR_WIDTH-1:0] pipe1_wb_word2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_byte_mask2,
    input logic [BYTES_PER_WORD-1:0] pipe1_wb_fwd_mask2,
    input logic pipe1_wb_split_slow,
    input logic wake_tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_tlb_refill_id,
    input logic wake_fill_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_fill_mshr_id,
    input logic wake_fill_error,
    input logic wake_fill_alias,
    input logic wake_alloc_valid,
    input logic [MSHR_ID_WIDTH-1:0] wake_alloc_mshr_id,
    input logic [LINE_ADDR_WIDTH-1:0] wake_alloc_line,
    input logic handover_done_valid,
    input logic [LqIndexWidth-1:0] handover_done_lq_index,
    input logic handover_done_present,
    input logic [MSHR_ID_WIDTH-1:0] handover_done_mshr_id,
    input logic order_data_ready_valid,
    input logic [SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic order_addr_ready_valid,
    input logic [SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [SqPosWidth-1:0] order_sq_head,
    input logic atomic_done_valid,
    input logic [LqIndexWidth-1:0] atomic_done_index,
    input logic atomic_resolved_valid,
    input logic [LqIndexWidth-1:0] atomic_resolved_lq_index,
    input logic [VA_WIDTH-1:0] atomic_resolved_va,
    input logic [WORD_ADDR_WIDTH-1:0] atomic_resolved_word,
    input logic atomic_resolved_fault,
    input logic uncached_done_valid,
    input logic [LqIndexWidth-1:0] uncached_done_lq_index,
    input logic uncached_done_error
);

  localparam int Sources = LOAD_PIPES + 1;
  localparam int HandoverSource = LOAD_PIPES;
  localparam int ReplayCountWidth = $clog2(REPLAY_STARVE_LIMIT + 2);
  localparam logic [ReplayCountWidth-1:0] ReplayCountMax = ReplayCountWidth'(REPLAY_STARVE_LIMIT + 1);

  logic [LQ_ENTRIES-1:0] picked;
  logic [LQ_ENTRIES-1:0] done_hit;
  logic [LQ_ENTRIES-1:0] atomic_done_hit;
  logic [Sources-1:0] resolved_complete;
  logic [Sources-1:0] resolved_checked;
  logic [Sources-1:0] resolved_ready;
  logic [Sources-1:0] resolved_wait_tlb;
  logic [Sources-1:0] resolved_wait_fill;
  logic [Sources-1:0] resolved_wait_mshr;
  logic [Sources-1:0] resolved_wait_store;
  logic [Sources-1:0] resolved_wait_uncached;
  logic [Sources-1:0] resolved_fault;
  logic [Sources-1:0] resolved_alias_toggle;
  entry_update_t [Sources-1:0] update;

  // Match a store whose address and data have both arrived
  function automatic logic store_ready(input logic [SqPosWidth-1:0] pos);
    return (order_data_ready_valid && order_data_ready_sq_pos == pos) ||
        (order_addr_ready_valid && order_addr_ready_sq_pos == pos);
  endfunction

  // Resolve outcomes against the wake window
  flg_lq_outcome #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_outcome (
      .clk              (clk),
      .rst              (rst),
      .outcome          (wb_outcome),
      .wait_id          (wb_wait_id),
      .wait_any         (wb_wait_any),
      .wait_sq_pos      (wb_wait_sq_pos),
      .done_present     (handover_done_present),
      .done_mshr_id     (handover_done_mshr_id),
      .tlb_refill_valid (wake_tlb_refill_valid),
      .tlb_refill_id    (wake_tlb_refill_id),
      .fill_valid       (wake_fill_valid),
      .fill_mshr_id     (wake_fill_mshr_id),
      .fill_error       (wake_fill_error),
      .fill_alias       (wake_fill_alias),
      .data_ready_valid (order_data_ready_valid),
      .data_ready_sq_pos(order_data_ready_sq_pos),
      .addr_ready_valid (order_addr_ready_valid),
      .addr_ready_sq_pos(order_addr_ready_sq_pos),
      .sq_head          (order_sq_head),
      .complete         (resolved_complete),
      .checked          (resolved_checked),
      .ready            (resolved_ready),
      .wait_tlb         (resolved_wait_tlb),
      .wait_fill        (resolved_wait_fill),
      .wait_mshr        (resolved_wait_mshr),
      .wait_store       (resolved_wait_store),
      .wait_uncached    (resolved_wait_uncached),
      .fault            (resolved_fault),
      .alias_toggle     (resolved_alias_toggle)
  );

  always_comb begin
    for (int src = 0; src < Sources; src++) begin
      update[src] = '0;
      if (src < LOAD_PIPES) begin
        update[src].wait_for.id = wb_wait_id[src];
        update[src].wait_for.any = wb_wait_any[src];
        update[src].wait_for.sq_pos = wb_wait_sq_pos[src];
      end else begin
        update[src].wait_for.id = handover_done_mshr_id;
      end
      if (resolved_wait_tlb[src]) begin
        update[src].wait_for.cause = WAIT_TLB;
      end else if (resolved_wait_fill[src]) begin
        update[src].wait_for.cause = WAIT_FILL;
      end else if (resolved_wait_mshr[src]) begin
        update[src].wait_for.cause = WAIT_MSHR;
      end else if (resolved_wait_store[src]) begin
        update[src].wait_for.cause = WAIT_STORE;
      end else if (resolved_wait_uncached[src]) begin
        update[src].wait_for.cause = WAIT_UNCACHED;
      end else begin
        update[src].wait_for.cause = WAIT_TLB;
      end

      if (resolved_complete[src]) begin
        update[src].state = ENTRY_DONE;
      end else if (resolved_ready[src]) begin
        update[src].state = ENTRY_READY;
      end else begin
        update[src].state = ENTRY_WAIT;
      end
      update[src].fault = resolved_fault[src];
      update[src].alias_toggle = resolved_alias_toggle[src];
      update[src].checked = resolved_checked[src];
    end
  end

  // Collect the stored pass results
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      pass_result[p].va = wb_va[p];
      pass_result[p].word = wb_pa[p][PA_WIDTH-1:PA_WIDTH-WORD_ADDR_WIDTH];
      pass_result[p].byte_mask = wb_byte_mask[p];
      pass_result[p].fwd_any = wb_fwd_any[p];
      pass_result[p].fwd_oldest = wb_fwd_oldest[p];
      pass_result[p].fwd_mask = wb_fwd_mask[p];
      pass_result[p].split = p == 0 ? pipe0_wb_split : pipe1_wb_split;
      pass_result[p].word2 = p == 0 ? pipe0_wb_word2 : pipe1_wb_word2;
      pass_result[p].byte_mask2 = p == 0 ? pipe0_wb_byte_mask2 : pipe1_wb_byte_mask2;
      pass_result[p].fwd_mask2 = p == 0 ? pipe0_wb_fwd_mask2 : pipe1_wb_fwd_mask2;
    end
  end

  // Decode the per-entry strobes
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        wb_hit[p][i] = wb_valid[p] && wb_lq_index[p] == LqIndexWidth'(i);
      end
      picked[i] = pick_onehot[0][i] | pick_onehot[1][i];
      done_hit[i] = handover_done_valid && handover_done_lq_index == LqIndexWidth'(i);
      atomic_resolved_hit[i] = atomic_resolved_valid &&
          atomic_resolved_lq_index == LqIndexWidth'(i);
      atomic_done_hit[i] = atomic_done_valid && atomic_done_index == LqIndexWidth'(i);
    end
  end

  // Step every entry
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_control_t current;
      entry_update_t  pass_update;
      logic           pass_alias;
      logic           pass_atomic;
      logic           pass_marked;
      logic           pass_atomic_fault;
      logic           pass_alias2;
      logic           pass_wait_second;
      logic           store_gone;
      current = control_q[i];
      store_gone = position_older(
        QUEUE_POS_MAX_WIDTH'(current.wait_for.sq_pos),
        QUEUE_POS_MAX_WIDTH'(order_sq_head),
        SqIndexWidth
      );
      pass_update = wb_hit[1][i] ? update[1] : update[0];
      pass_alias = wb_hit[1][i] ? wb_alias_flip[1] : wb_alias_flip[0];
      pass_atomic = wb_hit[1][i] ? wb_outcome[1] == OUTCOME_ATOMIC :
          wb_outcome[0] == OUTCOME_ATOMIC;
      pass_alias2 = wb_hit[1][i] ? wb_alias_flip2[1] : wb_alias_flip2[0];
      pass_wait_second = wb_hit[1][i] ? wb_wait_second[1] : wb_wait_second[0];
      control_next[i] = current;
      control_enable[i] = 1'b0;
      pass_marked = wb_hit[1][i] ? wb_mark[1] : wb_mark[0];
      pass_atomic_fault = wb_hit[1][i] ? wb_atomic_fault[1] : wb_atomic_fault[0];
      result_enable[i] = 1'b0;
      result_next[i] = wb_hit[1][i] ? pass_result[1] : pass_result[0];

      if (kill[i] || commit_hit[i]) begin
        control_next[i].state = ENTRY_FREE;
        control_enable[i] = 1'b1;
      end else if (alloc_hit[i]) begin
        control_next[i] = '0;
        control_next[i].state = ENTRY_ISSUE;
        control_next[i].wrap = alloc_wrap[i];
        control_enable[i] = 1'b1;
      end else if (atomic_done_hit[i]) begin
        control_next[i].state = ENTRY_DONE;
        control_enable[i] = 1'b1;
      end else if (atomic_resolved_hit[i]) begin
        control_next[i].state = ENTRY_ATOMIC;
        control_next[i].fault = atomic_resolved_fault;
        control_enable[i] = 1'b1;
        result_enable[i] = 1'b1;
        result_next[i].va = atomic_resolved_va;
        result_next[i].word = atomic_resolved_word;
      end else if (wb_hit[0][i] || wb_hit[1][i]) begin
        control_next[i].state = pass_atomic ? ENTRY_ATOMIC : pass_update.state;
        control_next[i].wait_for = pass_update.wait_for;
        control_next[i].fault = pass_atomic ? pass_atomic_fault : pass_update.fault;
        control_next[i].checked = pass_update.checked;
        // An alias found for a split load's second part turns that part's set
        control_next[i].wait_second = pass_wait_second;
        control_next[i].alias_flip = pass_alias ^ (pass_update.alias_toggle && !pass_wait_second);
        control_next[i].alias_flip2 = pass_alias2 ^ (pass_update.alias_toggle && pass_wait_second);
        control_next[i].split_clean = current.split_clean ||
            (wb_hit[1][i] ? wb_split_checked[1] : wb_split_checked[0]);
        control_next[i].split_slow = current.split_slow ||
            (wb_hit[1][i] ? pipe1_wb_split_slow : pipe0_wb_split_slow);
        control_next[i].marked = pass_marked;
        control_enable[i] = 1'b1;
        result_enable[i] = 1'b1;
      end else if (mark_set[i]) begin
        control_next[i].marked = 1'b1;
        control_enable[i] = 1'b1;
      end else if (picked[i]) begin
        control_next[i].state = ENTRY_PIPE;
        if (current.replay_count != ReplayCountMax) begin
          control_next[i].replay_count = current.replay_count + 1'b1;
        end
        control_enable[i] = 1'b1;
      end else if (current.state == ENTRY_WAIT) begin
        unique case (current.wait_for.cause)
          WAIT_TLB: begin
            if (wake_tlb_refill_valid && (current.wait_for.any
                || wake_tlb_refill_id == current.wait_for.id[DTLB_MISS_ID_WIDTH-1:0])) begin
              control_next[i].state = ENTRY_READY;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_FILL: begin
            if (wake_fill_valid && wake_fill_mshr_id == current.wait_for.id) begin
              control_next[i].state = ENTRY_READY;
              control_next[i].fault = wake_fill_error;
              control_next[i].alias_flip = current.alias_flip ^
                  (wake_fill_alias && !current.wait_second);
              control_next[i].alias_flip2 = current.alias_flip2 ^
                  (wake_fill_alias && current.wait_second);
              control_enable[i] = 1'b1;
            end
          end
          WAIT_MSHR: begin
            if (accept_hit[i]) begin
              control_next[i].wait_for.cause = WAIT_HANDOVER;
              control_enable[i] = 1'b1;
            end else if (wake_alloc_valid && wake_alloc_line == entry_line[i]) begin
              control_next[i].wait_for.cause = WAIT_FILL;
              control_next[i].wait_for.id = wake_alloc_mshr_id;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_HANDOVER: begin
            if (done_hit[i]) begin
              control_next[i].state = update[HandoverSource].state;
              control_next[i].wait_for = update[HandoverSource].wait_for;
              control_next[i].fault = update[HandoverSource].fault;
              control_next[i].alias_flip = current.alias_flip ^
                  (update[HandoverSource].alias_toggle && !current.wait_second);
              control_next[i].alias_flip2 = current.alias_flip2 ^
                  (update[HandoverSource].alias_toggle && current.wait_second);
              control_enable[i] = 1'b1;
            end
          end
          WAIT_STORE: begin
            if (store_gone || store_ready(current.wait_for.sq_pos) || mdp_disabled) begin
              control_next[i].state = ENTRY_READY;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_UNCACHED: begin
            if (uncached_done_valid && uncached_done_lq_index == LqIndexWidth'(i)) begin
              control_next[i].state = ENTRY_READY;
              control_next[i].fault = uncached_done_error;
              control_enable[i] = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

endmodule

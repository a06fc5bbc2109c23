// Load queue entry step

module flg_lq_update_step
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter type entry_control_t = logic,
    parameter type entry_update_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int Sources = LOAD_PIPES + 1
) (
    // Entries
    input  entry_control_t [LQ_ENTRIES-1:0] control_q,
    output entry_control_t [LQ_ENTRIES-1:0] control_next,
    output logic           [LQ_ENTRIES-1:0] control_enable,
    output logic           [LQ_ENTRIES-1:0] result_enable,
    output logic           [LQ_ENTRIES-1:0] result_from_atomic,

    // Allocation, commit, flush and replay
    input logic [LQ_ENTRIES-1:0] alloc_hit,
    input logic [LQ_ENTRIES-1:0] alloc_wrap,
    input logic [LQ_ENTRIES-1:0] kill,
    input logic [LQ_ENTRIES-1:0] commit_hit,
    input logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot,
    input logic [LQ_ENTRIES-1:0] accept_hit,
    input logic [LQ_ENTRIES-1:0] mark_set,
    input logic [LOAD_PIPES-1:0] wb_mark,

    // Resolved passes
    input logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] wb_hit,
    input entry_update_t [Sources-1:0] update,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,
    input logic [LOAD_PIPES-1:0] wb_alias_flip,
    input logic [LOAD_PIPES-1:0] wb_split_checked,
    input logic [LOAD_PIPES-1:0] wb_wait_second,
    input logic [LOAD_PIPES-1:0] wb_alias_flip2,
    input logic [LOAD_PIPES-1:0] wb_atomic_fault,
    input logic pipe0_wb_split_slow,
    input logic pipe1_wb_split_slow,

    // Wake events
    input logic [LQ_ENTRIES-1:0] tlb_match,
    input logic [LQ_ENTRIES-1:0] fill_match,
    input logic [LQ_ENTRIES-1:0] alloc_match,
    input logic [LQ_ENTRIES-1:0] store_match,
    input logic wake_fill_error,
    input logic wake_fill_alias,
    input logic [MSHR_ID_WIDTH-1:0] wake_alloc_mshr_id,
    input logic handover_done_valid,
    input logic [LqIndexWidth-1:0] handover_done_lq_index,
    input logic uncached_done_valid,
    input logic [LqIndexWidth-1:0] uncached_done_lq_index,
    input logic uncached_done_error,

    // Atomics
    input logic atomic_done_valid,
    input logic [LqIndexWidth-1:0] atomic_done_index,
    input logic atomic_resolved_valid,
    input logic [LqIndexWidth-1:0] atomic_resolved_lq_index,
    input logic atomic_resolved_fault,
    output logic [LQ_ENTRIES-1:0] atomic_resolved_hit
);

  localparam int HandoverSource = LOAD_PIPES;
  localparam int ReplayCountWidth = $clog2(REPLAY_STARVE_LIMIT + 2);
  localparam logic [ReplayCountWidth-1:0] ReplayCountMax = ReplayCountWidth'(REPLAY_STARVE_LIMIT + 1);

  logic [LQ_ENTRIES-1:0] picked;
  logic [LQ_ENTRIES-1:0] done_hit;
  logic [LQ_ENTRIES-1:0] atomic_done_hit;

  // Decode the per-entry strobes
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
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
      logic           pass_keeps_fault;
      current = control_q[i];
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
      // Keep an answered fault until a pass reports it. A pass that a way mispredict ahead of
      // it cancels returns the entry to ready, and the answer is never given again.
      pass_keeps_fault = current.fault && pass_update.state != ENTRY_DONE;
      result_enable[i] = 1'b0;
      result_from_atomic[i] = 1'b0;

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
        result_from_atomic[i] = 1'b1;
      end else if (wb_hit[0][i] || wb_hit[1][i]) begin
        control_next[i].state = pass_atomic ? ENTRY_ATOMIC : pass_update.state;
        control_next[i].wait_for = pass_update.wait_for;
        control_next[i].fault = pass_atomic ? pass_atomic_fault :
            pass_update.fault || pass_keeps_fault;
        control_next[i].checked = pass_update.checked;
        // An alias found for a split load's second part turns that part's set
        control_next[i].wait_second = pass_keeps_fault ? current.wait_second : pass_wait_second;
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
            if (tlb_match[i]) begin
              control_next[i].state = ENTRY_READY;
              control_enable[i] = 1'b1;
            end
          end
          WAIT_FILL: begin
            if (fill_match[i]) begin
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
            end else if (alloc_match[i]) begin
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
            if (store_match[i]) begin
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

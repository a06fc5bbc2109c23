// Behavioral core

module flg_tb_core
  import flg_pkg::*;
  import flg_tb_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    input  logic                                           dispatch_ready,
    output logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    output logic [DISPATCH_WIDTH-1:0][     KIND_WIDTH-1:0] dispatch_kind,
    output logic [DISPATCH_WIDTH-1:0][   ROB_ID_WIDTH-1:0] dispatch_rob_id,
    output logic [DISPATCH_WIDTH-1:0][     DEST_WIDTH-1:0] dispatch_dest,
    output logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    output logic [DISPATCH_WIDTH-1:0]                      dispatch_unsigned,
    output logic [DISPATCH_WIDTH-1:0][   AMO_OP_WIDTH-1:0] dispatch_amo_op,
    output logic [DISPATCH_WIDTH-1:0]                      dispatch_aq,
    output logic [DISPATCH_WIDTH-1:0]                      dispatch_rl,
    output logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    output logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    output logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,
    input  logic [    LqIndexWidth:0]                      lq_tail,
    input  logic [  LqCountWidth-1:0]                      lq_free_count,
    input  logic [    SqIndexWidth:0]                      sq_tail,
    input  logic [  SqCountWidth-1:0]                      sq_free_count,

    output logic [LOAD_PIPES-1:0]                       ld_issue_valid,
    input  logic [LOAD_PIPES-1:0]                       ld_issue_ready,
    output logic [LOAD_PIPES-1:0][    LqIndexWidth-1:0] ld_issue_lq_index,
    output logic [LOAD_PIPES-1:0][            XLEN-1:0] ld_issue_base,
    output logic [LOAD_PIPES-1:0][OFFSET_IMM_WIDTH-1:0] ld_issue_offset,

    output logic                        sta_issue_valid,
    input  logic                        sta_issue_ready,
    output logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    output logic [            XLEN-1:0] sta_issue_base,
    output logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,
    output logic                        std_issue_valid,
    input  logic                        std_issue_ready,
    output logic [    SqIndexWidth-1:0] std_issue_sq_index,
    output logic [            XLEN-1:0] std_issue_data,

    input logic [LOAD_PIPES-1:0]                   wb_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][ROB_ID_WIDTH-1:0] wb_rob_id,
    input logic [LOAD_PIPES-1:0][  DEST_WIDTH-1:0] wb_dest,
    input logic [LOAD_PIPES-1:0][        XLEN-1:0] wb_data,
    input logic [LOAD_PIPES-1:0]                   wb_exception,
    input logic [LOAD_PIPES-1:0][ CAUSE_WIDTH-1:0] wb_cause,
    input logic [LOAD_PIPES-1:0][        XLEN-1:0] wb_tval,

    input logic                    st_done_valid,
    input logic [SqIndexWidth-1:0] st_done_sq_index,
    input logic [ROB_ID_WIDTH-1:0] st_done_rob_id,
    input logic                    st_done_exception,
    input logic [ CAUSE_WIDTH-1:0] st_done_cause,
    input logic [        XLEN-1:0] st_done_tval,

    input logic [LOAD_PIPES-1:0]                 wakeup_valid,
    input logic [LOAD_PIPES-1:0][DEST_WIDTH-1:0] wakeup_dest,
    input logic [LOAD_PIPES-1:0]                 cancel_valid,
    input logic [LOAD_PIPES-1:0][DEST_WIDTH-1:0] cancel_dest,

    output logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    output logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    output logic [      ROB_ID_WIDTH-1:0] oldest_rob_id,

    output logic                    flush_valid,
    output logic [ROB_ID_WIDTH-1:0] flush_rob_id,
    output logic [  LqIndexWidth:0] flush_lq_tail,
    output logic [  SqIndexWidth:0] flush_sq_tail,
    input  logic                    flush_req_valid,
    input  logic [ROB_ID_WIDTH-1:0] flush_req_rob_id,
    input  logic                    flush_req_younger_only,
    input  logic                    nonspec_busy,

    output logic [     PRIV_WIDTH-1:0] priv,
    output logic [SATP_MODE_WIDTH-1:0] satp_mode,
    output logic [     ASID_WIDTH-1:0] satp_asid,
    output logic                       status_sum,
    output logic                       status_mxr,
    output logic                       status_mprv,
    output logic [     PRIV_WIDTH-1:0] status_mpp,

    output logic                      csr_valid,
    output logic                      csr_write,
    output logic [CSR_ADDR_WIDTH-1:0] csr_addr,
    output logic [          XLEN-1:0] csr_wdata,
    input  logic                      csr_resp_valid,
    input  logic [          XLEN-1:0] csr_resp_rdata,
    input  logic                      csr_resp_error,

    input logic [LOAD_PIPES-1:0] evt_way_mispredict,
    input logic [LOAD_PIPES-1:0] evt_load_issue,
    input logic [LOAD_PIPES-1:0] evt_bank_conflict,
    input logic [$clog2(MAX_MSHRS + 1)-1:0] evt_mshr_busy,

    output logic finished
);

  typedef struct {
    int prog_index;
    prog_op_t op;
    logic [ROB_ID_WIDTH-1:0] rob_id;
    bit has_lq;
    bit has_sq;
    int lq_pos;
    int sq_pos;
    longint dispatch_cycle;
    bit issued;
    bit data_issued;
    longint issue_cycle;
    longint data_cycle;
    int issue_pipe;
    bit done;
    longint done_cycle;
    bit fault;
    logic [CAUSE_WIDTH-1:0] cause;
    logic [XLEN-1:0] tval;
    logic [XLEN-1:0] data;
    bit mispredicted;
    bit paired;
    bit address_done;
    bit address_fault;
    logic [CAUSE_WIDTH-1:0] address_cause;
  } rob_entry_t;

  typedef struct {
    longint wake_cycle;
    logic [DEST_WIDTH-1:0] dest;
    bit discarded;
  } wake_t;

  typedef struct {
    logic [ROB_ID_WIDTH-1:0] rob_id;
    bit younger_only;
    longint answer_cycle;
  } flush_request_t;

  typedef struct {
    logic [CSR_ADDR_WIDTH-1:0] addr;
    bit write;
    logic [XLEN-1:0] wdata;
    logic [XLEN-1:0] expect_rdata;
    bit expect_error;
  } csr_step_t;

  localparam int RobLimit = 240;
  localparam logic [XLEN-1:0] CtrlReset = 64'h3_1040;

  rob_entry_t rob[$];
  wake_t wakes[LOAD_PIPES][$];
  flush_request_t flush_requests[$];
  csr_step_t csr_steps[$];
  int fetch_index;
  int lq_expect;
  int sq_expect;
  bit tails_known;
  logic [ROB_ID_WIDTH-1:0] next_rob_id;
  longint cycle;
  bit was_reset;
  bit first_after_reset;
  bit csr_waiting;
  longint csr_sent_cycle;
  bit csr_gate;
  int committed_ops;
  int flushes;
  int traps;
  int answered_requests;
  int latency_sum[12];
  int latency_count[12];
  int latency_max[12];
  int latency_min[12];
  int mispredict_loads;
  int late_completions;
  int fence_squashed_loads;
  int exact_gap_issues;
  int dispatch_histogram[DISPATCH_WIDTH+1];
  bit trace;
  int distance_pairs;
  int distance_hits;
  int distance_flushes;
  bit distance_loads[int];
  longint miss_sent_cycle;
  int miss_flushes;
  int violation_flushes;
  int violation_flushed_loads;
  longint discarded_at[logic [ROB_ID_WIDTH-1:0]];
  int flushed_missing_loads;
  longint store_commit_cycle[logic [PA_WIDTH-1:0]];
  int stream_commit_index[$];
  int sc_successes;
  longint done_at[int];
  bit written_lines[logic [PA_WIDTH-1:0]];
  bit undrained_lines[logic [PA_WIDTH-1:0]];
  int timed_total;
  int timed_committed;
  bit window_open;
  rob_entry_t recent_store;
  int window_ready_low;
  int window_no_load;
  int window_lq_full;
  int window_sq_full;
  longint walk_fault_cycle[logic [VPN_WIDTH-1:0]];
  longint rewalk_after[logic [VPN_WIDTH-1:0]];
  bit fault_flushed[int];
  bit fault_flush_plan[int];
  int fault_flushes_waiting;
  int fault_flushes_claimed;
  int rewalks;
  int refetched_faults;

  // Position arithmetic
  function automatic int advance(int position, int count, int entries, int index_width);
    int index;
    int wrap;
    index = position % (1 << index_width);
    wrap  = (position >> index_width) & 1;
    for (int i = 0; i < count; i++) begin
      index++;
      if (index == entries) begin
        index = 0;
        wrap ^= 1;
      end
    end
    return (wrap << index_width) | index;
  endfunction

  function automatic bit takes_lq(mem_kind_e kind);
    return kind inside {KIND_LOAD, KIND_LR, KIND_SC, KIND_AMO};
  endfunction

  function automatic bit takes_sq(mem_kind_e kind);
    return kind inside {KIND_STORE, KIND_SC, KIND_AMO, KIND_FENCE, KIND_FENCE_I, KIND_SFENCE};
  endfunction

  function automatic int find_rob(logic [ROB_ID_WIDTH-1:0] rob_id);
    foreach (rob[i]) if (rob[i].rob_id == rob_id) return i;
    return -1;
  endfunction

  function automatic string describe(int slot);
    return $sformatf(
        "rob %0d (%s %s va %h prog %0d)",
        rob[slot].rob_id,
        rob[slot].op.kind.name(),
        rob[slot].op.size.name(),
        rob[slot].op.va,
        rob[slot].prog_index
    );
  endfunction

  function automatic void error(string text);
    env.cycle = cycle;
    env.error(text);
  endfunction

  `include "flg_tb_core_sh.svh"
  `include "flg_tb_race_core.svh"
  `include "flg_tb_sweep_core.svh"
  `include "flg_tb_flush_core.svh"
  `include "flg_tb_corner_core.svh"

  // Reset state
  function automatic void clear_state();
    if (rob.size() > 0) fetch_index = rob[0].prog_index;
    plan_reset_probe();
    foreach (rob[i]) discarded_at[rob[i].rob_id] = cycle;
    rob.delete();
    foreach (wakes[p]) wakes[p].delete();
    flush_requests.delete();
    csr_waiting = 1'b0;
    tails_known = 1'b0;
    reset_singlehart();
  endfunction

  function automatic void plan_csr_steps(bit full);
    csr_step_t step;
    csr_steps.delete();
    step = '{
        addr: CSR_LSU_CTRL,
        write: 1'b0,
        wdata: '0,
        expect_rdata: CtrlReset,
        expect_error: 1'b0
    };
    csr_steps.push_back(step);
    step = '{addr: 12'h7FF, write: 1'b0, wdata: '0, expect_rdata: 'x, expect_error: 1'b1};
    csr_steps.push_back(step);
    if (full) begin
      step = '{
          addr: CSR_PMPADDR0 + 12'd3,
          write: 1'b1,
          wdata: 64'h0000_0000_2004_0fff,
          expect_rdata: '0,
          expect_error: 1'b0
      };
      csr_steps.push_back(step);
      step = '{
          addr: CSR_PMPADDR0 + 12'd3,
          write: 1'b0,
          wdata: '0,
          expect_rdata: 64'h0000_0000_2004_0fff,
          expect_error: 1'b0
      };
      csr_steps.push_back(step);
      step = '{
          addr: CSR_PMPADDR0 + 12'd3,
          write: 1'b1,
          wdata: '0,
          expect_rdata: 64'h0000_0000_2004_0fff,
          expect_error: 1'b0
      };
      csr_steps.push_back(step);
    end
    if (env.knobs.waypred_off != 0) begin
      step = '{
          addr: CSR_LSU_CTRL,
          write: 1'b1,
          wdata: CtrlReset & ~(64'd1 << CTRL_WAYPRED_ENABLE_BIT),
          expect_rdata: CtrlReset,
          expect_error: 1'b0
      };
      csr_steps.push_back(step);
    end
    csr_gate = full || env.knobs.waypred_off != 0;
  endfunction

  // Check the outputs of the ending cycle
  function automatic void observe();
    int slot;
    access_result_t unused;

    if (rst) begin
      observe_sweep();
      if (dispatch_ready || ld_issue_ready != 0 || sta_issue_ready || std_issue_ready) begin
        error("a ready output is high in reset");
      end
      if (wb_valid != 0 || st_done_valid || wakeup_valid != 0 || cancel_valid != 0 || flush_req_valid || csr_resp_valid) begin
        error("a valid output is high in reset");
      end
      return;
    end
    check_discarded_outputs();

    // Cancels revoke only the previous cycle's wakeup
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (cancel_valid[p]) begin
        int found;
        if (trace) $display("[%0d] cancel pipe %0d dest %0d", cycle, p, cancel_dest[p]);
        found = -1;
        foreach (wakes[p][i]) if (wakes[p][i].wake_cycle == cycle - 1) found = i;
        if (found < 0)
          error($sformatf("pipe %0d cancel without a wakeup in the previous cycle", p));
        else begin
          if (wakes[p][found].dest != cancel_dest[p]) begin
            error(
                $sformatf(
                "pipe %0d cancel dest %0d, woken dest %0d", p, cancel_dest[p], wakes[p][found].dest
                ));
          end
          slot = find_rob(wakes[p][found].dest);
          if (slot >= 0 && wakeup_valid[p] && wakeup_dest[p] == cancel_dest[p])
            rob[slot].mispredicted = 1'b1;
          wakes[p].delete(found);
        end
      end
    end

    // Writebacks
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int due;
      due = -1;
      foreach (wakes[p][i]) if (wakes[p][i].wake_cycle == cycle - 2) due = i;
      if (due >= 0) begin
        if (!wakes[p][due].discarded && (!wb_valid[p] || wb_dest[p] != wakes[p][due].dest)) begin
          error($sformatf(
                "pipe %0d woke dest %0d two cycles ago but wrote back %s",
                p,
                wakes[p][due].dest,
                wb_valid[p] ? $sformatf(
                    "dest %0d", wb_dest[p]
                ) : "nothing"
                ));
        end
        wakes[p].delete(due);
      end
      if (!wb_valid[p]) continue;
      slot = find_rob(wb_rob_id[p]);
      if (slot < 0) begin
        error($sformatf("pipe %0d writeback for rob %0d, not in flight", p, wb_rob_id[p]));
        continue;
      end
      if (!takes_lq(rob[slot].op.kind) || !rob[slot].issued)
        error($sformatf("writeback for %s, not an issued load", describe(slot)));
      else if (rob[slot].done) error($sformatf("second writeback for %s", describe(slot)));
      if (wb_dest[p] != rob[slot].rob_id)
        error($sformatf("writeback dest %0d for %s", wb_dest[p], describe(slot)));
      if (rob[slot].op.kind inside {KIND_LR, KIND_SC, KIND_AMO} && p != 0)
        error($sformatf("result of %s on writeback port %0d", describe(slot), p));
      // An AMO whose GetM meets an error completes without the fault and reports it on its
      // writeback alone, and the commit check compares that fault with the reference model
      if (rob[slot].op.kind inside {KIND_SC, KIND_AMO}) begin
        if (!rob[slot].address_done)
          error($sformatf("result of %s before its address completion", describe(slot)));
        else if (!(rob[slot].op.kind == KIND_AMO && !rob[slot].address_fault &&
                   wb_exception[p] && wb_cause[p] == CAUSE_STORE_ACCESS) &&
                 (wb_exception[p] != rob[slot].address_fault ||
                  (wb_exception[p] && wb_cause[p] != rob[slot].address_cause)))
          error($sformatf(
                "%s completed with exception %0d cause %0d, wrote back %0d cause %0d",
                describe(
                    slot
                ),
                rob[slot].address_fault,
                rob[slot].address_cause,
                wb_exception[p],
                wb_cause[p]
                ));
      end
      if (int'(wb_lq_index[p]) != rob[slot].lq_pos % (1 << LqIndexWidth)) begin
        error($sformatf(
              "writeback LQ index %0d for %s at position %0d",
              wb_lq_index[p],
              describe(
                  slot
              ),
              rob[slot].lq_pos
              ));
      end
      if (trace)
        $display(
            "[%0d] writeback pipe %0d %s data %h exception %0d",
            cycle,
            p,
            describe(
                slot
            ),
            wb_data[p],
            wb_exception[p]
        );
      rob[slot].done = 1'b1;
      rob[slot].done_cycle = cycle;
      done_at[rob[slot].prog_index] = cycle;
      rob[slot].fault = wb_exception[p];
      rob[slot].cause = wb_cause[p];
      rob[slot].tval = wb_tval[p];
      rob[slot].data = wb_data[p];
      if (rob[slot].op.measure > 0) record_latency(slot);
    end

    // Store completion
    if (st_done_valid) begin
      slot = find_rob(st_done_rob_id);
      if (slot < 0) error($sformatf("store completion for rob %0d, not in flight", st_done_rob_id));
      else begin
        if (!takes_sq(rob[slot].op.kind))
          error($sformatf("store completion for %s", describe(slot)));
        if (rob[slot].done) error($sformatf("second completion for %s", describe(slot)));
        if (int'(st_done_sq_index) != rob[slot].sq_pos % (1 << SqIndexWidth)) begin
          error($sformatf("completion SQ index %0d for %s", st_done_sq_index, describe(slot)));
        end
        if (rob[slot].op.kind == KIND_STORE && !rob[slot].issued) begin
          error($sformatf("completion of %s before its address issue", describe(slot)));
        end else if (rob[slot].op.kind == KIND_STORE && cycle < rob[slot].issue_cycle + 3) begin
          error($sformatf(
                "completion of %s in cycle %0d, address issued in %0d",
                describe(
                    slot
                ),
                cycle,
                rob[slot].issue_cycle
                ));
        end else if (rob[slot].op.kind == KIND_STORE && cycle > rob[slot].issue_cycle + 3) begin
          late_completions++;
        end
        if (trace)
          $display("[%0d] completion %s exception %0d", cycle, describe(slot), st_done_exception);

        // An SC or AMO completes its address pass here and brings its result on writeback port 0
        if (rob[slot].op.kind inside {KIND_SC, KIND_AMO}) begin
          if (rob[slot].address_done)
            error($sformatf("second address completion for %s", describe(slot)));
          rob[slot].address_done  = 1'b1;
          rob[slot].address_fault = st_done_exception;
          rob[slot].address_cause = st_done_cause;
        end else begin
          rob[slot].done = 1'b1;
          rob[slot].done_cycle = cycle;
          done_at[rob[slot].prog_index] = cycle;
          rob[slot].fault = st_done_exception;
          rob[slot].cause = st_done_cause;
          rob[slot].tval = st_done_tval;
        end
      end
    end

    // Flush requests
    if (flush_req_valid) begin
      flush_request_t request;
      slot = find_rob(flush_req_rob_id);
      if (discarded_at.exists(flush_req_rob_id)) begin
        error($sformatf(
              "flush request for rob %0d, discarded in cycle %0d",
              flush_req_rob_id,
              discarded_at[flush_req_rob_id]
              ));
      end else if (slot < 0)
        error($sformatf("flush request for rob %0d, not in flight", flush_req_rob_id));
      else begin
        if (!flush_req_younger_only && rob[slot].op.kind != KIND_LOAD)
          error($sformatf("re-execute request for %s", describe(slot)));

        // A load that has not issued can only be named for a discarded one with the same ROB id
        if (!flush_req_younger_only && !rob[slot].issued)
          error($sformatf("re-execute request for %s before its issue", describe(slot)));
        if (flush_req_younger_only && !(rob[slot].op.kind inside {KIND_SFENCE, KIND_FENCE_I})) begin
          error($sformatf("younger-only flush request for %s", describe(slot)));
        end
        if (trace)
          $display(
              "[%0d] flush request for %s, younger only %0d",
              cycle,
              describe(
                  slot
              ),
              flush_req_younger_only
          );
        request.rob_id = flush_req_rob_id;
        request.younger_only = flush_req_younger_only;
        request.answer_cycle = cycle + longint'(urange(1, 4));
        flush_requests.push_back(request);
      end
    end

    // New wakeups
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!wakeup_valid[p]) continue;
      slot = find_rob(wakeup_dest[p]);
      if (slot < 0 || !rob[slot].issued || rob[slot].done || !takes_lq(rob[slot].op.kind)) begin
        error($sformatf("pipe %0d wakeup for dest %0d, no issued load waiting", p, wakeup_dest[p]));
        continue;
      end
      if (trace) $display("[%0d] wakeup pipe %0d dest %0d", cycle, p, wakeup_dest[p]);
      wakes[p].push_back('{wake_cycle: cycle, dest: wakeup_dest[p], discarded: 1'b0});
    end

    // CSR answers
    if (csr_resp_valid) begin
      if (!csr_waiting || cycle != csr_sent_cycle + 1)
        error("CSR answer not one cycle after an access");
      else begin
        if (csr_resp_error != csr_steps[0].expect_error)
          error($sformatf("CSR %h error flag %0d", csr_steps[0].addr, csr_resp_error));
        if (!csr_steps[0].expect_error && csr_resp_rdata != csr_steps[0].expect_rdata) begin
          error($sformatf(
                "CSR %h read %h, expected %h",
                csr_steps[0].addr,
                csr_resp_rdata,
                csr_steps[0].expect_rdata
                ));
        end
        void'(csr_steps.pop_front());
      end
      csr_waiting = 1'b0;
    end else if (csr_waiting && cycle > csr_sent_cycle + 1) begin
      error("CSR access got no answer");
      csr_waiting = 1'b0;
      void'(csr_steps.pop_front());
    end

    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (evt_way_mispredict[p]) mispredict_loads++;
    end
    observe_singlehart();
    observe_race();
    observe_drain();
    observe_sweep();
    observe_corner();
  endfunction

  function automatic void record_latency(int slot);
    int kind;
    int latency;
    latency = int'(cycle - rob[slot].issue_cycle);
    kind = rob[slot].op.measure;
    if (kind >= 8 && !rob[slot].paired) return;
    if (kind == 2) kind = rob[slot].mispredicted ? 6 : 1;
    if (rob[slot].fault) kind = 7;
    latency_sum[kind] += latency;
    latency_count[kind]++;
    if (latency_count[kind] == 1 || latency > latency_max[kind]) latency_max[kind] = latency;
    if (latency_count[kind] == 1 || latency < latency_min[kind]) latency_min[kind] = latency;
  endfunction

  // Flush from ROB slot onward
  function automatic void flush_from(int slot, bit trap);
    int lq_tail_restore;
    int sq_tail_restore;
    logic [ROB_ID_WIDTH-1:0] first_id;
    lq_tail_restore = lq_expect;
    sq_tail_restore = sq_expect;
    first_id = next_rob_id;
    for (int i = rob.size() - 1; i >= slot; i--) begin
      if (rob[i].has_lq) lq_tail_restore = rob[i].lq_pos;
      if (rob[i].has_sq) sq_tail_restore = rob[i].sq_pos;
      first_id = rob[i].rob_id;
    end
    flush_valid = 1'b1;
    if (trace)
      $display("[%0d] flush from slot %0d of %0d, trap %0d", cycle, slot, rob.size(), trap);
    flush_rob_id = first_id;
    flush_lq_tail = (LqIndexWidth + 1)'(lq_tail_restore);
    flush_sq_tail = (SqIndexWidth + 1)'(sq_tail_restore);
    lq_expect = lq_tail_restore;
    sq_expect = sq_tail_restore;
    if (slot < rob.size()) begin
      fetch_index = trap ? rob[slot].prog_index + 1 : rob[slot].prog_index;
      for (int i = rob.size() - 1; i >= slot; i--) begin
        for (int p = 0; p < LOAD_PIPES; p++) begin
          foreach (wakes[p][w]) if (wakes[p][w].dest == rob[i].rob_id) wakes[p][w].discarded = 1'b1;
        end
        for (int r = flush_requests.size() - 1; r >= 0; r--) begin
          if (flush_requests[r].rob_id == rob[i].rob_id) flush_requests.delete(r);
        end
        discarded_at[rob[i].rob_id] = cycle;
        rob.delete(i);
      end
    end
    next_rob_id = first_id + ROB_ID_WIDTH'(rob_id_skip());
    flushes++;
  endfunction

  // Choose this cycle's flush, if any
  function automatic bit decide_flush();
    int slot;
    int chosen;
    int chosen_slot;
    flush_request_t request;
    if (corner_flush()) return 1'b1;
    if (nonspec_busy) return 1'b0;
    if (run_csr_op()) return 1'b1;
    if (race_flush()) return 1'b1;

    // Answer the oldest due request
    chosen = -1;
    chosen_slot = -1;
    for (int i = flush_requests.size() - 1; i >= 0; i--) begin
      if (flush_requests[i].answer_cycle > cycle) continue;
      slot = find_rob(flush_requests[i].rob_id);
      if (slot < 0) begin
        flush_requests.delete(i);
        continue;
      end
      if (chosen_slot < 0 || slot < chosen_slot) begin
        chosen = i;
        chosen_slot = slot;
      end
    end
    if (chosen >= 0) begin
      request = flush_requests[chosen];
      flush_requests.delete(chosen);
      answered_requests++;
      if (!request.younger_only && distance_loads.exists(rob[chosen_slot].prog_index))
        distance_flushes++;
      if (request.younger_only) begin
        for (int i = chosen_slot + 1; i < rob.size(); i++)
        fence_squashed_loads += rob[i].op.kind == KIND_LOAD && rob[i].done;
      end
      flush_from(request.younger_only ? chosen_slot + 1 : chosen_slot, 1'b0);
      return 1'b1;
    end

    // Trap on a faulting head
    if (rob.size() > 0 && rob[0].done && rob[0].done_cycle < cycle && rob[0].fault && flush_requests.size() == 0) begin
      if (fault_flushed.exists(rob[0].prog_index)) begin
        refetched_faults++;
        rewalk_after.delete(rob[0].op.va[VA_WIDTH-1:PAGE_OFFSET_WIDTH]);
      end
      check_commit(0);
      traps++;
      flush_from(0, 1'b1);
      return 1'b1;
    end

    if (flush_at_violation()) return 1'b1;

    if (sweep_flush()) return 1'b1;

    if (flush_when_full()) return 1'b1;

    if (flush_after_miss()) return 1'b1;

    if (flush_after_fault()) return 1'b1;

    if (rob.size() > 0 && int'($urandom_range(999)) < env.knobs.flush_rate) begin
      flush_from(urange(first_flushable(), rob.size() - 1), 1'b0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Compare a head operation with the reference model
  function automatic void check_commit(int slot);
    access_result_t expected;
    prog_op_t op;
    bit crosses;
    if (flg_tb_program_pkg::program_trace != null) begin
      env.cycle = cycle;
      flg_tb_program_pkg::program_trace.check_commit(env, rob[slot].prog_index, rob[slot].fault,
                                                     rob[slot].cause, rob[slot].data);
    end
    op = rob[slot].op;
    case (op.kind)
      KIND_LOAD: expected = env.reference.load(op);
      KIND_STORE:
      expected = rob[slot].fault ? env.reference.check(op.va, op.size, 1'b1) :
          env.reference.store(op);
      KIND_LR, KIND_AMO:
      expected = flg_tb_program_pkg::program_trace == null ? env.reference.atomic(op) :
          env.reference.check_atomic(op.va, op.size, op.kind);
      KIND_SC: expected = env.reference.check_atomic(op.va, op.size, op.kind);
      default: begin
        if (rob[slot].fault) error($sformatf("%s reported an exception", describe(slot)));
        return;
      end
    endcase
    if (expected.fault != rob[slot].fault) begin
      error($sformatf(
            "%s %s, expected %s",
            describe(
                slot
            ),
            rob[slot].fault ? $sformatf(
                "faulted with cause %0d", rob[slot].cause
            ) : "did not fault",
            expected.fault ? $sformatf(
                "cause %0d", expected.cause
            ) : "no fault"
            ));
    end else if (expected.fault) begin
      crosses = int'(op.va[2:0]) + size_bytes(op.size) > 8;
      if (op.kind == KIND_LOAD && crosses && expected.tval != op.va) second_part_faults++;
      if (expected.cause != rob[slot].cause || expected.tval != rob[slot].tval) begin
        error($sformatf(
              "%s cause %0d tval %h, expected cause %0d tval %h",
              describe(
                  slot
              ),
              rob[slot].cause,
              rob[slot].tval,
              expected.cause,
              expected.tval
              ));
      end
    end else if ((op.kind == KIND_LOAD || (op.kind inside {KIND_LR, KIND_AMO} &&
                   flg_tb_program_pkg::program_trace == null)) && expected.value != rob[slot].data) begin
      error($sformatf(
            "%s pa %h loaded %h, expected %h",
            describe(
                slot
            ),
            expected.pa,
            rob[slot].data,
            expected.value
            ));
    end
  endfunction

  // A successful SC writes its bytes, and a failed one writes back SC_FAIL_CODE. Whether it
  // succeeds depends on timing, so the reference model takes the outcome from the writeback.
  function automatic void commit_sc(int slot);
    access_result_t unused;
    if (rob[slot].op.kind != KIND_SC || rob[slot].fault ||
        flg_tb_program_pkg::program_trace != null)
      return;
    if (rob[slot].data == '0) begin
      unused = env.reference.store(rob[slot].op);
      sc_successes++;
    end else if (rob[slot].data != SC_FAIL_CODE)
      error($sformatf(
            "%s wrote back %h, neither 0 nor the failure code", describe(slot), rob[slot].data));
  endfunction

  // Commit completed heads in order
  function automatic void commit();
    int lq_count;
    int sq_count;
    int committed;
    access_result_t stored;
    lq_count  = 0;
    sq_count  = 0;
    committed = 0;
    // Without holds, retire up to the port limit of each queue so that commit never throttles issue
    while ((committed < 3 || env.knobs.full_issue != 0) && rob.size() > 0) begin
      bit ready;
      bit blocked;
      if (rob[0].has_lq && lq_count == 3) break;
      if (rob[0].has_sq && sq_count == 3) break;
      ready = rob[0].done && rob[0].done_cycle < cycle && !rob[0].fault;
      if (rob[0].op.kind inside {KIND_STORE, KIND_SC, KIND_AMO}) ready &= rob[0].data_issued;
      if (rob[0].op.kind inside {KIND_SC, KIND_AMO}) ready &= rob[0].address_done;
      blocked = flush_req_valid && flush_req_rob_id == rob[0].rob_id;
      foreach (flush_requests[i]) if (flush_requests[i].rob_id == rob[0].rob_id) blocked = 1'b1;
      if (!ready || blocked) break;
      check_race_commit(0);
      note_drain_commit(0);
      check_corner_commit(0);
      check_commit(0);
      commit_sc(0);
      if (flg_tb_program_pkg::program_trace != null)
        flg_tb_program_pkg::program_trace.update_reference(env, rob[0].prog_index);
      if (rob[0].op.kind == KIND_STORE) begin
        stored = env.reference.check(rob[0].op.va, rob[0].op.size, 1'b1);
        store_commit_cycle[{
          stored.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}
        }] = cycle;
        last_store_commit = cycle;

        // Hand each committed store of the drain stream to the harness
        if (env.knobs.test == "drain_fill_stream") begin
          stream_commit_index.push_back(rob[0].prog_index);
        end
      end
      note_written(rob[0].op);
      note_committed_singlehart(rob[0]);
      note_flush_commit(rob[0]);
      note_sweep_commit(rob[0]);
      if (rob[0].op.timed) timed_committed++;
      lq_count += rob[0].has_lq;
      sq_count += rob[0].has_sq;
      committed++;
      committed_ops++;
      void'(rob.pop_front());
    end
    commit_lq_count = COMMIT_COUNT_WIDTH'(lq_count);
    commit_sq_count = COMMIT_COUNT_WIDTH'(sq_count);
  endfunction

  // Dispatch up to the width from the workload
  function automatic void dispatch();
    int lq_room;
    int sq_room;
    int slot_count;
    lq_room = int'(lq_free_count);
    sq_room = int'(sq_free_count);
    slot_count = 0;
    if (!dispatch_ready || (csr_gate && csr_steps.size() > 0)) return;
    if (!first_after_reset && env.knobs.full_issue == 0 && !chance(env.knobs.dispatch_pct)) return;
    while (slot_count < env.knobs.width && fetch_index < env.workload.ops.size() && rob.size() < RobLimit) begin
      rob_entry_t entry;
      prog_op_t   op;
      op = env.workload.ops[fetch_index];
      if (op.barrier && (rob.size() > 0 || slot_count > 0)) break;
      if (op.barrier && race_dispatch_held()) break;
      if (op.csr_group != 0) begin
        dispatch_csr_op(op);
        continue;
      end
      if (takes_lq(op.kind) && lq_room == 0) break;
      if (takes_sq(op.kind) && sq_room == 0) break;
      if (slot_count > 0 && env.knobs.full_issue == 0 && !chance(75)) break;
      entry = '{op: op, default: '0};
      entry.prog_index = fetch_index;
      entry.rob_id = next_rob_id;
      entry.has_lq = takes_lq(op.kind);
      entry.has_sq = takes_sq(op.kind);
      entry.lq_pos = lq_expect;
      entry.sq_pos = sq_expect;
      entry.dispatch_cycle = cycle;
      entry.issue_pipe = -1;
      if (entry.has_lq) begin
        lq_expect = advance(lq_expect, 1, LQ_ENTRIES, LqIndexWidth);
        lq_room--;
      end
      if (entry.has_sq) begin
        sq_expect = advance(sq_expect, 1, SQ_ENTRIES, SqIndexWidth);
        sq_room--;
      end
      dispatch_pc_drive[slot_count] = op.pc;
      dispatch_valid[slot_count] = 1'b1;
      dispatch_kind[slot_count] = op.kind;
      dispatch_rob_id[slot_count] = entry.rob_id;
      dispatch_dest[slot_count] = entry.rob_id;
      dispatch_size[slot_count] = op.size;
      dispatch_unsigned[slot_count] = op.is_unsigned;
      dispatch_fence_pred[slot_count] = op.pred;
      dispatch_fence_succ[slot_count] = op.succ;
      dispatch_fence_tso[slot_count] = op.tso;
      dispatch_amo_op[slot_count] = op.amo_op;
      dispatch_aq[slot_count] = op.aq;
      dispatch_rl[slot_count] = op.rl;
      rob.push_back(entry);
      discarded_at.delete(entry.rob_id);
      if (trace)
        $display(
            "[%0d] dispatch slot %0d %s lq %0h sq %0h",
            cycle,
            slot_count,
            describe(
                rob.size() - 1
            ),
            entry.lq_pos,
            entry.sq_pos
        );
      next_rob_id += ROB_ID_WIDTH'(1 + urange(0, env.knobs.rob_gap));
      fetch_index++;
      slot_count++;
    end
    dispatch_histogram[slot_count]++;
    if (window_open && slot_count < env.knobs.width) begin
      window_lq_full += lq_room == 0;
      window_sq_full += sq_room == 0;
    end
  endfunction

  // An operation that follows a leader counts its operand delay from the leader's result
  function automatic bit operand_ready(int slot);
    longint from;
    from = rob[slot].dispatch_cycle;
    if (rob[slot].op.after_leader) begin
      if (!done_at.exists(rob[slot].op.leader)) return 1'b0;
      if (done_at[rob[slot].op.leader] > from) from = done_at[rob[slot].op.leader];
    end
    return cycle >= from + 1 + longint'(rob[slot].op.operand_delay);
  endfunction

  // Pick a random issuable load for one pipe
  function automatic int pick_load(int pipe);
    int candidates[$];
    foreach (rob[i]) begin
      if (!(rob[i].op.kind inside {KIND_LOAD, KIND_LR}) || rob[i].issued) continue;
      if (rob[i].op.pipe >= 0 && rob[i].op.pipe != pipe) continue;
      if (rob[i].op.kind == KIND_LR && pipe != 0) continue;
      if (race_gated(i)) continue;
      if (rob[i].op.issue_gap >= 0) begin
        // A gap load left at the head after a flush has nothing to follow
        if (i > 0 && (!rob[i-1].issued || cycle < rob[i-1].issue_cycle + longint'(rob[i].op.issue_gap)))
          continue;
        if (cycle >= rob[i].dispatch_cycle + 1) return i;
        continue;
      end
      if (!operand_ready(i)) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    foreach (candidates[i]) if (rob[candidates[i]].op.urgent) return candidates[i];
    foreach (candidates[i]) if (rob[candidates[i]].op.eager) return candidates[i];

    // Pick oldest first when the core must not hold issue, because a random pick strands old loads and fills the LQ
    if (env.knobs.full_issue != 0) return candidates[0];
    return candidates[urange(0, candidates.size()-1)];
  endfunction

  // Classify a store and the load behind it once both have issued
  function automatic void note_pair(rob_entry_t store, rob_entry_t load);
    longint distance;
    bit data_present;
    bit data_absent;
    if (env.knobs.test != "store_load_distance" || load.prog_index != store.prog_index + 1) return;
    distance = load.issue_cycle - store.issue_cycle;
    data_present = store.data_issued && store.data_cycle < store.issue_cycle &&
        store.data_cycle < load.issue_cycle;
    data_absent = !store.data_issued;
    distance_pairs++;
    if (distance == longint'(env.knobs.distance) && load.issue_pipe == env.knobs.pipe &&
        (env.knobs.data_ready != 0 ? data_present : data_absent)) begin
      distance_hits++;
      distance_loads[load.prog_index] = 1'b1;
    end
    if (trace)
      $display(
          "[%0d] pair at distance %0d, data present %0d absent %0d",
          cycle,
          distance,
          data_present,
          data_absent
      );
  endfunction

  // Mark the lines a committed operation may write
  // A drained line stays marked until the block is granted it again. A line whose store may still sit
  // in the store buffer also stays marked across a grant, because that store can write the new copy.
  function automatic void note_written(prog_op_t op);
    access_result_t first;
    access_result_t last;
    logic [PA_WIDTH-1:0] line;
    bit drains;

    // Forget pending stores once a fence has emptied the store buffer
    drains = op.kind inside {KIND_FENCE_I, KIND_SFENCE} ||
        (op.kind == KIND_FENCE && !op.tso && (op.pred[0] || op.pred[2]) &&
         (op.succ[1] || op.succ[3]));
    if (drains) undrained_lines.delete();
    // Count an LR as a writer, because a GetM of its own installs the line in M and the block
    // then writes it back like a written line
    if (!(op.kind inside {KIND_STORE, KIND_SC, KIND_AMO, KIND_LR})) return;

    // Mark both lines of a split store
    first = env.reference.check(op.va, op.size, 1'b1);
    last  = env.reference.check(op.va + VA_WIDTH'(size_bytes(op.size) - 1), SIZE_BYTE, 1'b1);
    if (!first.fault) begin
      line = {first.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
      written_lines[line] = 1'b1;
      undrained_lines[line] = 1'b1;
    end
    if (!last.fault) begin
      line = {last.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
      written_lines[line] = 1'b1;
      undrained_lines[line] = 1'b1;
    end
  endfunction

  // Called by the harness when a Get leaves the block
  function automatic void note_miss();
    miss_sent_cycle = cycle;
  endfunction

  // Flush from the latest issued load still waiting, never the head
  function automatic bit flush_after_miss();
    int chosen;
    if (env.knobs.miss_flush == 0 || miss_sent_cycle == 0 || cycle > miss_sent_cycle + 2)
      return 1'b0;
    if (miss_flushes >= env.workload.ops.size() / 4 || !chance(50)) return 1'b0;
    chosen = -1;
    for (int i = 1; i < rob.size(); i++) begin
      if (rob[i].op.kind != KIND_LOAD || !rob[i].issued || rob[i].done) continue;
      if (cycle < rob[i].issue_cycle + 3) continue;
      if (chosen < 0 || rob[i].issue_cycle > rob[chosen].issue_cycle) chosen = i;
    end
    if (chosen < 0) return 1'b0;
    for (int i = chosen; i < rob.size(); i++)
    flushed_missing_loads += rob[i].op.kind == KIND_LOAD && rob[i].issued && !rob[i].done;
    miss_flushes++;
    miss_sent_cycle = 0;
    flush_from(chosen, 1'b0);
    return 1'b1;
  endfunction

  // Called by the harness for each walk request and each faulting walk answer
  function automatic void note_walk(logic [VPN_WIDTH-1:0] vpn, bit faulted);
    if (faulted) begin
      walk_fault_cycle[vpn] = cycle;
    end else if (rewalk_after.exists(vpn)) begin
      rewalks++;
      rewalk_after.delete(vpn);
    end
  endfunction

  // Flush a load once the L2 TLB has answered its page with a fault, either while it waits
  // or after it has claimed the fault, so that the re-fetched load must fault by itself
  function automatic bit flush_after_fault();
    logic [VPN_WIDTH-1:0] vpn;
    int low;
    if (env.knobs.fault_flush == 0) return 1'b0;
    low = first_flushable() > 1 ? first_flushable() : 1;
    for (int i = low; i < rob.size(); i++) begin
      if (rob[i].op.kind != KIND_LOAD || !rob[i].issued || fault_flushed.exists(rob[i].prog_index))
        continue;
      vpn = rob[i].op.va[VA_WIDTH-1:PAGE_OFFSET_WIDTH];
      if (!walk_fault_cycle.exists(vpn) || walk_fault_cycle[vpn] < rob[i].issue_cycle) continue;

      // Choose once whether to flush at the answer or after the load has claimed the fault
      if (!fault_flush_plan.exists(rob[i].prog_index))
        fault_flush_plan[rob[i].prog_index] = chance(env.knobs.fault_flush);
      if (!fault_flush_plan[rob[i].prog_index] && !rob[i].done) continue;
      if (rob[i].done) fault_flushes_claimed++;
      else fault_flushes_waiting++;
      fault_flushed[rob[i].prog_index] = 1'b1;
      rewalk_after[vpn] = cycle;
      flush_from(i, 1'b0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit overlapping(prog_op_t first, prog_op_t second);
    return first.va < second.va + VA_WIDTH'(size_bytes(second.size)) &&
        second.va < first.va + VA_WIDTH'(size_bytes(first.size));
  endfunction

  // Flush younger loads in the cycle an older store address completes, when one of them
  // has read the store's bytes, so the flush meets the ordering check of that store
  function automatic bit flush_at_violation();
    if (env.knobs.violation_flush == 0) return 1'b0;
    for (int i = 0; i < rob.size(); i++) begin
      if (rob[i].op.kind != KIND_STORE || !rob[i].issued || cycle != rob[i].issue_cycle + 3)
        continue;
      for (int j = i + 1; j < rob.size(); j++) begin
        if (rob[j].op.kind != KIND_LOAD || !rob[j].issued || !overlapping(rob[i].op, rob[j].op))
          continue;
        if (!chance(env.knobs.violation_flush)) return 1'b0;
        violation_flushes++;
        for (int k = j; k < rob.size(); k++) begin
          violation_flushed_loads += rob[k].op.kind == KIND_LOAD && rob[k].issued &&
              overlapping(rob[i].op, rob[k].op);
        end
        flush_from(urange(i + 1, j), 1'b0);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void issue();
    int slot;
    int candidates[$];
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (window_open && !ld_issue_ready[p]) window_ready_low++;
      if (!ld_issue_ready[p]) continue;
      slot = pick_load(p);
      if (window_open && slot < 0) window_no_load++;
      if (slot < 0) continue;
      if (rob[slot].op.issue_gap < 0 && env.knobs.full_issue == 0 && !rob[slot].op.urgent && !rob[slot].op.eager &&
          !chance(
              80
          ))
        continue;
      rob[slot].issued = 1'b1;
      rob[slot].issue_cycle = cycle;
      rob[slot].issue_pipe = p;
      note_probe_issue(slot);
      if (rob[slot].op.issue_gap >= 0 && slot > 0 && (rob[slot].op.issue_gap == 0 || rob[slot-1].issue_pipe == p) &&
          cycle == rob[slot-1].issue_cycle + longint'(rob[slot].op.issue_gap)) begin
        exact_gap_issues++;
        rob[slot].paired   = 1'b1;
        rob[slot-1].paired = 1'b1;
      end
      if (rob[slot].op.timed) window_open = 1'b1;
      if (recent_store.issued) note_pair(recent_store, rob[slot]);
      if (trace)
        $display("[%0d] issue pipe %0d %s lq %0h", cycle, p, describe(slot), rob[slot].lq_pos);
      ld_issue_valid[p] = 1'b1;
      ld_issue_lq_index[p] = LqIndexWidth'(rob[slot].lq_pos % (1 << LqIndexWidth));
      ld_issue_base[p] = rob[slot].op.base;
      ld_issue_offset[p] = rob[slot].op.offset;
    end

    // Store address
    if (sta_issue_ready) begin
      candidates.delete();
      slot = -1;
      foreach (rob[i]) begin
        if (!(rob[i].op.kind inside {KIND_STORE, KIND_SFENCE, KIND_SC, KIND_AMO}) || rob[i].issued || !operand_ready(
                i
            ))
          continue;
        if (rob[i].op.gap_from_next) begin
          if (i + 1 < rob.size() && rob[i+1].issued &&
              cycle >= rob[i+1].issue_cycle + longint'(rob[i].op.issue_gap))
            slot = i;
          continue;
        end
        candidates.push_back(i);
      end
      foreach (candidates[i]) if (slot < 0 && rob[candidates[i]].op.urgent) slot = candidates[i];
      foreach (candidates[i]) if (slot < 0 && rob[candidates[i]].op.eager) slot = candidates[i];
      if (slot < 0 && candidates.size() > 0 && (env.knobs.full_issue != 0 || chance(85)))
        slot = candidates[urange(0, candidates.size()-1)];
      if (slot >= 0) begin
        rob[slot].issued = 1'b1;
        rob[slot].issue_cycle = cycle;
        note_probe_issue(slot);
        sta_issue_valid = 1'b1;
        sta_issue_sq_index = SqIndexWidth'(rob[slot].sq_pos % (1 << SqIndexWidth));
        sta_issue_base = rob[slot].op.base;
        sta_issue_offset = rob[slot].op.offset;
        if (rob[slot].op.timed) window_open = 1'b1;
        recent_store = rob[slot];
        if (slot + 1 < rob.size() && rob[slot+1].issued) note_pair(rob[slot], rob[slot+1]);
        if (trace)
          $display("[%0d] address issue %s sq %0h", cycle, describe(slot), rob[slot].sq_pos);
      end
    end

    // Store data
    if (std_issue_ready) begin
      candidates.delete();
      foreach (rob[i]) begin
        if (!(rob[i].op.kind inside {KIND_STORE, KIND_SFENCE, KIND_SC, KIND_AMO}) || rob[i].data_issued)
          continue;
        if (cycle < rob[i].dispatch_cycle + 1 + longint'(rob[i].op.data_delay)) continue;
        candidates.push_back(i);
      end
      slot = -1;
      foreach (candidates[i]) if (slot < 0 && rob[candidates[i]].op.urgent) slot = candidates[i];
      foreach (candidates[i]) if (slot < 0 && rob[candidates[i]].op.eager) slot = candidates[i];
      if (slot < 0 && candidates.size() > 0 && (env.knobs.full_issue != 0 || chance(85)))
        slot = candidates[urange(0, candidates.size()-1)];
      if (slot >= 0) begin
        rob[slot].data_issued = 1'b1;
        rob[slot].data_cycle  = cycle;
        if (recent_store.prog_index == rob[slot].prog_index) recent_store = rob[slot];
        std_issue_valid = 1'b1;
        std_issue_sq_index = SqIndexWidth'(rob[slot].sq_pos % (1 << SqIndexWidth));
        std_issue_data = rob[slot].op.data;
        if (trace)
          $display("[%0d] data issue %s data %h", cycle, describe(slot), rob[slot].op.data);
      end
    end
  endfunction

  function automatic void drive_csr();
    if (csr_waiting || csr_steps.size() == 0) return;
    csr_valid = 1'b1;
    csr_write = csr_steps[0].write;
    csr_addr = csr_steps[0].addr;
    csr_wdata = csr_steps[0].wdata;
    csr_waiting = 1'b1;
    csr_sent_cycle = cycle;
    note_csr_sent(csr_steps[0]);
  endfunction

  function automatic void idle_inputs();
    dispatch_pc_drive = '0;
    `include "flg_tb_idle_inputs.svh"
  endfunction

  // Drive this cycle's inputs from the registered outputs
  function automatic void drive();
    bit flushing;
    idle_inputs();
    priv = env.workload.ctx.priv;
    satp_mode = env.workload.ctx.mode;
    satp_asid = env.workload.ctx.asid;
    status_sum = env.workload.ctx.sum;
    status_mxr = env.workload.ctx.mxr;
    status_mprv = env.workload.ctx.mprv;
    status_mpp = env.workload.ctx.mpp;

    if (rst) begin
      if (!was_reset) clear_state();
      was_reset = 1'b1;
      oldest_rob_id = next_rob_id;
      return;
    end

    // First cycle after reset
    if (was_reset) begin
      was_reset = 1'b0;
      first_after_reset = 1'b1;
      if (!dispatch_ready || ld_issue_ready != '1 || !sta_issue_ready || !std_issue_ready) begin
        error("a ready output is low in the first cycle after reset");
      end
      plan_csr_steps(cycle < 20);
      plan_singlehart_steps();
    end

    if (!tails_known) begin
      lq_expect   = int'(lq_tail);
      sq_expect   = int'(sq_tail);
      tails_known = 1'b1;
      start_sweep_heads();
    end else begin
      if (int'(lq_tail) != lq_expect)
        error($sformatf("lq_tail %0h, expected %0h", lq_tail, lq_expect));
      if (int'(sq_tail) != sq_expect)
        error($sformatf("sq_tail %0h, expected %0h", sq_tail, sq_expect));
    end

    oldest_rob_id = rob.size() > 0 ? rob[0].rob_id : next_rob_id;
    sweep_cycle_start();
    flush_cycle_start();
    drive_csr();
    flushing = decide_flush();
    if (!flushing) begin
      commit();
      dispatch();
    end
    check_reset_probe_dispatch();
    issue();
    first_after_reset = 1'b0;
  endfunction

  // Run the workload cycle by cycle
  initial begin
    idle_inputs();
    finished = 1'b0;
    next_rob_id = '0;
    fetch_index = 0;
    was_reset = 1'b1;
    wait (env != null);
    trace = $test$plusargs("trace");
    sweep_on = env.knobs.test inside {"lq_sweep", "sq_sweep"};
    foreach (env.workload.ops[i]) timed_total += env.workload.ops[i].timed;
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #4;
      observe();
      if (timed_committed >= timed_total) window_open = 1'b0;
      if (!rst && fetch_index >= env.workload.ops.size() && rob.size() == 0 && csr_steps.size() == 0)
        finished = 1'b1;
      else finished = 1'b0;
      if (cycle % 2000 == 0) begin
        $display("[%0d] committed %0d of %0d operations, %0d in flight", cycle, committed_ops,
                 env.workload.ops.size(), rob.size());
      end
    end
  end

  function automatic void print_latency(string label, int kind, int target);
    if (latency_count[kind] == 0) begin
      $display("TARGET %s: not observed (target %s)", label, target > 0 ? $sformatf("%0d", target)
               : "above 4");
      return;
    end
    $display("TARGET %s: %0d cycles (min %0d, max %0d, %0d loads, target %s)", label,
             latency_sum[kind] / latency_count[kind], latency_min[kind], latency_max[kind],
             latency_count[kind], target > 0 ? $sformatf("%0d", target) : "above 4");
  endfunction

  // Summary at the end of a run
  function automatic void summarize();
    $display("core: %0d operations committed, %0d flushes, %0d traps, %0d flush requests answered",
             committed_ops, flushes, traps, answered_requests);
    $display("core: %0d store completions later than the fourth cycle", late_completions);
    $display("core: dispatch cycles with 1, 2 and 3 operations: %0d, %0d, %0d",
             dispatch_histogram[1], dispatch_histogram[2], dispatch_histogram[3]);
    if (env.knobs.width == DISPATCH_WIDTH && env.knobs.dispatch_pct == 100 && dispatch_histogram[DISPATCH_WIDTH] == 0) begin
      error("no cycle dispatched three operations");
    end
    if (env.knobs.test == "latency") begin
      print_latency("load-to-use latency, way-predicted hit", 1, 4);
      print_latency("load-to-use latency, way mispredict", 6, 5);
      print_latency("load-to-use latency, forwarded load", 3, 4);
      if (latency_count[1] == 0 || latency_min[1] != 4 || latency_max[1] != 4)
        error("hit latency is not 4 cycles");
      if (latency_count[6] == 0) error("no way mispredict was produced");
      else if (latency_min[6] != 5 || latency_max[6] != 5)
        error("mispredict latency is not 5 cycles");
      if (latency_count[3] == 0) error("no load was forwarded");
      else if (latency_min[3] != 4 || latency_max[3] != 4)
        error("forwarded load latency is not 4 cycles");
    end
    if (env.knobs.test == "bank_pairs") begin
      print_latency("pipe 0 of a bank conflict", 8, 4);
      print_latency("pipe 1 of a bank conflict, replayed", 9, 0);
      print_latency("pipe 0 sharing a row", 10, 4);
      print_latency("pipe 1 sharing a row", 11, 4);
      $display("core: %0d pairs issued in one cycle", exact_gap_issues);
      if (exact_gap_issues == 0)
        error("no pair issued in one cycle, so the scenario was not exercised");
      if (latency_count[8] > 0 && latency_max[8] != 4) error("pipe 0 lost a bank conflict");
      if (latency_count[9] > 0 && latency_min[9] <= 4)
        error("pipe 1 won a bank conflict against a different set");
      if (latency_count[10] > 0 && latency_max[10] != 4) error("pipe 0 did not share its row");
      if (latency_count[11] > 0 && latency_max[11] != 4) error("pipe 1 did not share its row");

      // Six of the twelve rounds put two loads of one bank in different sets on both pipes, and
      // the other six put one address on both pipes. A load is measured only when its
      // pair issues in one cycle, and the test's seed issues all twelve pairs together. Ask for
      // four of each kind, to leave room for two pairs of each that a stall splits apart.
      if (latency_count[8] < 4)
        error($sformatf(
              "%0d bank-conflict pairs issued in one cycle, fewer than 4, so pipe 0 of a bank conflict was not measured",
              latency_count[8]
              ));
      if (latency_count[9] < 4)
        error($sformatf(
              "%0d bank-conflict pairs issued in one cycle, fewer than 4, so pipe 1 of a bank conflict was not measured",
              latency_count[9]
              ));
      if (latency_count[10] < 4)
        error($sformatf(
              "%0d row-sharing pairs issued in one cycle, fewer than 4, so pipe 0 sharing a row was not measured",
              latency_count[10]
              ));
      if (latency_count[11] < 4)
        error($sformatf(
              "%0d row-sharing pairs issued in one cycle, fewer than 4, so pipe 1 sharing a row was not measured",
              latency_count[11]
              ));
    end
    if (env.knobs.test == "store_load_distance") begin
      $display("core: %0d store and load pairs, %0d at distance %0d on pipe %0d with data %0s",
               distance_pairs, distance_hits, env.knobs.distance, env.knobs.pipe,
               env.knobs.data_ready != 0 ? "present" : "absent");
      $display("core: %0d flush requests for %0d rounds, %0d for a load at the distance",
               answered_requests, env.knobs.rounds, distance_flushes);
      if (distance_hits < env.knobs.rounds / 3)
        error($sformatf(
              "only %0d pairs met the distance, so the scenario was not exercised", distance_hits));

      // A load issued at most one cycle before its store is still in a pipe when the store
      // address resolves, so it must forward or replay there and never be flushed
      if (env.knobs.distance >= -1 && env.knobs.violation_flush == 0 && distance_flushes != 0)
        error($sformatf(
              "%0d loads at distance %0d were flushed by the ordering check",
              distance_flushes,
              env.knobs.distance
              ));
    end
    if (timed_total > 0) begin
      $display(
          "core: in the timed part, %0d pipe cycles with issue ready low, %0d with no load to offer",
          window_ready_low, window_no_load);
      $display("core: in the timed part, dispatch held by a full LQ in %0d cycles, full SQ in %0d",
               window_lq_full, window_sq_full);
    end
    if (env.knobs.violation_flush != 0) begin
      $display(
          "core: %0d flushes as a store address completed, %0d overlapping younger loads discarded",
          violation_flushes, violation_flushed_loads);
      if (violation_flushed_loads < 20)
        error(
            "too few overlapping loads were flushed as their store completed, so the scenario was not exercised");
    end
    if (env.knobs.miss_flush != 0) begin
      $display("core: %0d flushes after a miss went out, %0d waiting loads discarded",
               miss_flushes, flushed_missing_loads);
      if (flushed_missing_loads < 20)
        error(
            "too few loads were flushed with a miss in flight, so the scenario was not exercised");
    end
    if (env.knobs.fault_flush != 0) begin
      $display(
          "core: %0d loads flushed after the walk of their page faulted, %0d of them after claiming the fault",
          fault_flushes_waiting + fault_flushes_claimed, fault_flushes_claimed);
      $display(
          "core: %0d walks of a flushed load's page after its flush, %0d re-fetched loads trapped",
          rewalks, refetched_faults);
      if (fault_flushes_claimed == 0 || rewalks == 0)
        error({
              "no flushed load had claimed its fault before a new walk of the page, ",
              "so the scenario was not exercised"
              });
      if (refetched_faults != fault_flushes_waiting + fault_flushes_claimed)
        error("some re-fetched loads did not trap");
    end
    if (env.knobs.test == "sfence_younger") begin
      $display("core: %0d completed younger loads discarded by fence flushes",
               fence_squashed_loads);
      if (fence_squashed_loads == 0)
        error("no younger load completed before its fence, so the scenario was not exercised");
    end
    if (env.knobs.test inside {"mispredict_forward", "mispredict_fault"}) begin
      print_latency("mispredict path with WAYPRED_EN clear", 4, 5);
      if (latency_count[4] == 0 || latency_min[4] != 5)
        error("the leading load did not take the mispredict path");
      if (latency_count[5] + latency_count[7] == 0) error("no following load was measured");
      $display("core: %0d following loads issued one cycle behind on the same pipe",
               exact_gap_issues);
      if (exact_gap_issues == 0)
        error("no following load issued one cycle behind, so the scenario was not exercised");
    end
    if (env.knobs.test == "mispredict_bank" && env.knobs.waypred_off == 0) begin
      print_latency("load-to-use latency, way mispredict with bank conflicts behind it", 6, 5);
      print_latency("load-to-use latency, predicted hit with bank conflicts behind it", 1, 4);
      $display("core: %0d loads issued at their gap", exact_gap_issues);
      if (latency_count[1] + latency_count[6] != env.knobs.rounds)
        error($sformatf(
              "%0d lead loads for %0d rounds", latency_count[1] + latency_count[6], env.knobs.rounds
              ));
      if (latency_count[6] < env.knobs.rounds / 4)
        error("fewer lead loads mispredicted than a quarter of the rounds");
      else if (latency_min[6] != 5 || latency_max[6] != 5)
        error("a mispredicted lead load did not write back in t+5");
      if (latency_count[1] > 0 && (latency_min[1] != 4 || latency_max[1] != 4))
        error("a lead load that hit in its predicted way did not write back in t+4");
      if (exact_gap_issues < env.knobs.rounds)
        error("fewer loads issued at their gap than rounds, so the scenario was not exercised");
    end
    if (env.knobs.test == "mispredict_bank" && env.knobs.waypred_off != 0) begin
      print_latency("mispredict path with WAYPRED_EN clear, bank conflicts behind it", 4, 5);
      $display("core: %0d loads issued at their gap", exact_gap_issues);
      if (latency_count[4] != env.knobs.rounds)
        error($sformatf("%0d lead loads for %0d rounds", latency_count[4], env.knobs.rounds));
      else if (latency_min[4] != 5 || latency_max[4] != 5)
        error("a lead load on the mispredict path did not write back in t+5");
      if (exact_gap_issues < env.knobs.rounds)
        error("fewer loads issued at their gap than rounds, so the scenario was not exercised");
    end
    summarize_singlehart();
    summarize_race();
    summarize_sweep();
    summarize_flush();
    summarize_corner();
  endfunction

endmodule

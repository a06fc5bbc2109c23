// Behavioral core of one hart for the multi-hart tops

module flg_tb_mh_core
  import flg_pkg::*;
  import flg_tb_pkg::*;
  import flg_tb_mh_pkg::*;
#(
    parameter  int HART         = 0,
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
    input  logic                    evt_lq_mark,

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
    output logic [          XLEN-1:0] csr_wdata
);

  typedef struct {
    mh_op_t op;
    int pc;
    logic [VA_WIDTH-1:0] va;
    logic [ROB_ID_WIDTH-1:0] rob_id;
    bit has_lq;
    bit has_sq;
    int lq_pos;
    int sq_pos;
    longint dispatch_cycle;
    longint address_cycle;
    longint data_cycle;
    bit issued;
    longint issue_cycle;
    bit data_issued;
    logic [XLEN-1:0] store_value;
    bit done;
    longint done_cycle;
    bit completed;
    longint completed_cycle;
    bit completion_fault;
    logic [CAUSE_WIDTH-1:0] completion_cause;
    logic [XLEN-1:0] completion_tval;
    bit fault;
    logic [CAUSE_WIDTH-1:0] cause;
    logic [XLEN-1:0] tval;
    logic [XLEN-1:0] data;
    bit resolved;
    bit mispredicted;
    bit predicted_taken;
  } rob_entry_t;

  typedef struct {
    logic [ROB_ID_WIDTH-1:0] rob_id;
    longint answer_cycle;
  } flush_request_t;

  localparam int RobLimit = 64;

  flg_hart_ctl ctl;
  rob_entry_t rob[$];
  flush_request_t flush_requests[$];
  int fetch_pc;
  int lq_expect;
  int sq_expect;
  bit tails_known;
  bit was_reset;
  int pmp_setup_step;
  logic [ROB_ID_WIDTH-1:0] next_rob_id;
  longint cycle;
  longint start_cycle;
  int generation;
  bit store_address_issued;
  longint last_mark_cycle = -1;

  // Position arithmetic
  function automatic int advance(int position, int entries, int index_width);
    int index;
    int wrap;
    index = position % (1 << index_width);
    wrap  = (position >> index_width) & 1;
    index++;
    if (index == entries) begin
      index = 0;
      wrap ^= 1;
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
    foreach (rob[i]) if (!rob[i].op.is_branch && rob[i].rob_id == rob_id) return i;
    return -1;
  endfunction

  function automatic string describe(int slot);
    return $sformatf(
        "hart %0d rob %0d (%s %s va %h, case line %0d)",
        HART,
        rob[slot].rob_id,
        rob[slot].op.is_branch ? "BRANCH" : rob[slot].op.kind.name(),
        rob[slot].op.size.name(),
        rob[slot].va,
        rob[slot].op.source_line
    );
  endfunction

  function automatic void error(string text);
    mh.cycle = cycle;
    mh.error(text);
  endfunction

  // An SC or AMO has finished once both its completion and its writeback have arrived
  function automatic bit finished(int slot);
    if (!rob[slot].done || rob[slot].done_cycle >= cycle) return 1'b0;
    if (!(rob[slot].op.kind inside {KIND_SC, KIND_AMO})) return 1'b1;
    return rob[slot].completed && rob[slot].completed_cycle < cycle;
  endfunction

  // Check that the completion and the writeback of an SC or AMO report the same fault
  function automatic void check_atomic_fault(int slot);
    if (!(rob[slot].op.kind inside {KIND_SC, KIND_AMO})) return;
    // An error answer to the AMO's own GetM comes only when it runs, so only its writeback
    // reports the access fault
    if (rob[slot].op.kind == KIND_AMO && !rob[slot].completion_fault && rob[slot].fault &&
        rob[slot].cause == CAUSE_STORE_ACCESS)
      return;
    if (rob[slot].completion_fault != rob[slot].fault ||
        (rob[slot].fault && (rob[slot].completion_cause != rob[slot].cause ||
                             rob[slot].completion_tval != rob[slot].tval)))
      error($sformatf(
            "%s completed with fault %0d cause %0d tval %h but wrote back fault %0d cause %0d tval %h",
            describe(
                slot
            ),
            rob[slot].completion_fault,
            rob[slot].completion_cause,
            rob[slot].completion_tval,
            rob[slot].fault,
            rob[slot].cause,
            rob[slot].tval
            ));
  endfunction

  // Value of a register as the operation at slot sees it, when known
  function automatic bit register_value(int slot, int index, output logic [XLEN-1:0] value);
    value = '0;
    if (index < 0) return 1'b1;
    for (int i = slot - 1; i >= 0; i--) begin
      if (rob[i].op.is_branch || rob[i].op.dest != index) continue;
      if (!rob[i].done || rob[i].fault) return 1'b0;
      value = rob[i].data;
      return 1'b1;
    end
    value = ctl.registers[index];
    return 1'b1;
  endfunction

  function automatic void idle_inputs();
    `include "flg_tb_idle_inputs.svh"
  endfunction

  // Check the outputs of the ending cycle
  function automatic void observe();
    int slot;
    if (rst) return;

    // Writebacks
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!wb_valid[p]) continue;
      slot = find_rob(wb_rob_id[p]);
      if (slot < 0) begin
        error($sformatf(
              "hart %0d pipe %0d writeback for rob %0d, not in flight", HART, p, wb_rob_id[p]));
        continue;
      end
      if (!takes_lq(rob[slot].op.kind)) error($sformatf("writeback for %s", describe(slot)));
      else if (rob[slot].done) error($sformatf("second writeback for %s", describe(slot)));
      if (rob[slot].op.kind inside {KIND_LR, KIND_SC, KIND_AMO} && p != 0)
        error($sformatf("writeback of %s on pipe %0d", describe(slot), p));

      // An atomic executes only as the oldest operation
      if (rob[slot].op.kind inside {KIND_LR, KIND_SC, KIND_AMO} && !wb_exception[p]) begin
        for (int i = 0; i < slot; i++) begin
          if (!rob[i].op.is_branch) begin
            error($sformatf("%s wrote back while %s was older", describe(slot), describe(i)));
            break;
          end
        end
      end
      if (wb_dest[p] != rob[slot].rob_id)
        error($sformatf("writeback dest %0d for %s", wb_dest[p], describe(slot)));
      if (int'(wb_lq_index[p]) != rob[slot].lq_pos % (1 << LqIndexWidth))
        error($sformatf("writeback LQ index %0d for %s", wb_lq_index[p], describe(slot)));
      if (rob[slot].op.kind == KIND_AMO && !wb_exception[p]) ctl.atomic_writebacks.push_back(cycle);
      rob[slot].done = 1'b1;
      rob[slot].done_cycle = cycle;
      rob[slot].fault = wb_exception[p];
      rob[slot].cause = wb_cause[p];
      rob[slot].tval = wb_tval[p];
      rob[slot].data = wb_data[p];
    end

    // Store completion, which an SC or AMO may also report
    if (st_done_valid) begin
      slot = find_rob(st_done_rob_id);
      if (slot < 0)
        error($sformatf("hart %0d completion for rob %0d, not in flight", HART, st_done_rob_id));
      else begin
        if (!takes_sq(rob[slot].op.kind)) error($sformatf("completion for %s", describe(slot)));
        if (rob[slot].completed) error($sformatf("second completion for %s", describe(slot)));
        if (int'(st_done_sq_index) != rob[slot].sq_pos % (1 << SqIndexWidth))
          error($sformatf("completion SQ index %0d for %s", st_done_sq_index, describe(slot)));
        rob[slot].completed = 1'b1;
        rob[slot].completed_cycle = cycle;
        rob[slot].completion_fault = st_done_exception;
        rob[slot].completion_cause = st_done_cause;
        rob[slot].completion_tval = st_done_tval;
        if (rob[slot].op.kind inside {KIND_SC, KIND_AMO}) begin
          if (rob[slot].done)
            error($sformatf("completion after the writeback of %s", describe(slot)));
        end else begin
          rob[slot].done = 1'b1;
          rob[slot].done_cycle = cycle;
          rob[slot].fault = st_done_exception;
          rob[slot].cause = st_done_cause;
          rob[slot].tval = st_done_tval;
        end
      end
    end

    // Flush requests
    if (evt_lq_mark) last_mark_cycle = cycle;
    if (flush_req_valid) begin
      slot = find_rob(flush_req_rob_id);
      if (slot < 0)
        error($sformatf("hart %0d flush request for rob %0d, not in flight", HART, flush_req_rob_id
              ));
      else begin
        if (flush_req_younger_only || rob[slot].op.kind != KIND_LOAD)
          error($sformatf(
                "flush request for %s, younger only %0d", describe(slot), flush_req_younger_only));

        // Only a load that has written back can be named to re-execute
        if (!flush_req_younger_only && !rob[slot].done)
          error($sformatf("re-execute request for %s before its writeback", describe(slot)));

        // Without a store address there is no ordering violation, so a load re-executes
        // only after a mark, which evt_lq_mark reports
        if (!flush_req_younger_only && !store_address_issued &&
            last_mark_cycle < rob[slot].issue_cycle)
          error($sformatf(
                "re-execute request for %s with no evt_lq_mark since its issue", describe(slot)));
        flush_requests.push_back('{rob_id: flush_req_rob_id,
                                 answer_cycle: cycle + longint'(urange(1, 4))});
        ctl.flush_requests++;
      end
    end
  endfunction

  // Flush from ROB slot onward and fetch again from the given code index
  function automatic void flush_from(int slot, int restart_pc);
    int lq_restore;
    int sq_restore;
    logic [ROB_ID_WIDTH-1:0] first_id;
    lq_restore = lq_expect;
    sq_restore = sq_expect;
    first_id   = next_rob_id;
    for (int i = rob.size() - 1; i >= slot; i--) begin
      if (rob[i].has_lq) lq_restore = rob[i].lq_pos;
      if (rob[i].has_sq) sq_restore = rob[i].sq_pos;
      first_id = rob[i].rob_id;
    end
    flush_valid = 1'b1;
    flush_rob_id = first_id;
    flush_lq_tail = (LqIndexWidth + 1)'(lq_restore);
    flush_sq_tail = (SqIndexWidth + 1)'(sq_restore);
    lq_expect = lq_restore;
    sq_expect = sq_restore;
    for (int i = rob.size() - 1; i >= slot; i--) begin
      for (int r = flush_requests.size() - 1; r >= 0; r--)
      if (flush_requests[r].rob_id == rob[i].rob_id) flush_requests.delete(r);
      rob.delete(i);
    end
    next_rob_id = first_id;
    fetch_pc = restart_pc;
    ctl.flushes++;
  endfunction

  // Resolve branches whose register is known
  function automatic void resolve_branches();
    logic [XLEN-1:0] value;
    bit taken;
    foreach (rob[i]) begin
      if (!rob[i].op.is_branch || rob[i].resolved) continue;
      if (!register_value(i, rob[i].op.source, value)) continue;
      taken = rob[i].op.branch_on_zero ? value == 0 : value != 0;
      rob[i].resolved = 1'b1;
      rob[i].done = 1'b1;
      rob[i].done_cycle = cycle;
      rob[i].mispredicted = taken != rob[i].predicted_taken;
    end
  endfunction

  function automatic bit decide_flush();
    int chosen;
    int slot;
    if (nonspec_busy) return 1'b0;

    // Answer the oldest due flush request
    chosen = -1;
    for (int r = flush_requests.size() - 1; r >= 0; r--) begin
      if (flush_requests[r].answer_cycle > cycle) continue;
      slot = find_rob(flush_requests[r].rob_id);
      if (slot < 0) flush_requests.delete(r);
      else if (chosen < 0 || slot < chosen) chosen = slot;
    end

    // A mispredicted branch older than the request goes first
    foreach (rob[i]) begin
      if (chosen >= 0 && i >= chosen) break;
      if (!rob[i].op.is_branch || !rob[i].mispredicted) continue;
      rob[i].mispredicted = 1'b0;
      ctl.mispredicts++;
      slot = rob[i].predicted_taken ? rob[i].pc + 1 : rob[i].op.target;
      rob[i].predicted_taken = !rob[i].predicted_taken;
      if (i + 1 < rob.size()) begin
        flush_from(i + 1, slot);
        return 1'b1;
      end
      fetch_pc = slot;
      return 1'b0;
    end
    if (chosen >= 0) begin
      for (int r = flush_requests.size() - 1; r >= 0; r--)
      if (flush_requests[r].rob_id == rob[chosen].rob_id) flush_requests.delete(r);
      flush_from(chosen, rob[chosen].pc);
      return 1'b1;
    end

    // Trap on a faulting head and go on after it
    if (rob.size() > 0 && !rob[0].op.is_branch && finished(0) && rob[0].fault) begin
      check_atomic_fault(0);
      report(0);
      ctl.traps++;
      flush_from(0, rob[0].pc + 1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pass a committed or trapping operation to the checkers
  function automatic void report(int slot);
    mh_commit_t item;
    item.hart = HART;
    item.op = rob[slot].op;
    item.op.va = rob[slot].va;
    item.pa = '0;
    item.result = rob[slot].data;
    item.store_value = rob[slot].store_value;
    item.fault = rob[slot].fault;
    item.cause = rob[slot].cause;
    item.tval = rob[slot].tval;
    item.cycle = cycle;
    if (item.fault) ctl.trap_log.push_back(item);
    if (item.op.kind == KIND_STORE && !item.fault) ctl.store_commits.push_back(cycle);
    mh.cycle = cycle;
    mh.commit(item);
  endfunction

  // Commit completed heads in order
  function automatic void commit();
    int lq_count;
    int sq_count;
    lq_count = 0;
    sq_count = 0;
    while (rob.size() > 0) begin
      bit ready;
      if (rob[0].op.is_branch) begin
        if (!rob[0].resolved || rob[0].mispredicted) break;
        void'(rob.pop_front());
        continue;
      end
      if (rob[0].has_lq && lq_count == 3) break;
      if (rob[0].has_sq && sq_count == 3) break;
      ready = finished(0) && !rob[0].fault;
      if (rob[0].op.kind inside {KIND_STORE, KIND_SC, KIND_AMO}) ready &= rob[0].data_issued;
      if (flush_req_valid && flush_req_rob_id == rob[0].rob_id) ready = 1'b0;
      foreach (flush_requests[r]) if (flush_requests[r].rob_id == rob[0].rob_id) ready = 1'b0;
      if (!ready) break;
      check_atomic_fault(0);
      report(0);
      if (rob[0].op.dest != NO_REGISTER) ctl.registers[rob[0].op.dest] = rob[0].data;
      lq_count += rob[0].has_lq;
      sq_count += rob[0].has_sq;
      ctl.committed++;
      void'(rob.pop_front());
    end
    commit_lq_count = COMMIT_COUNT_WIDTH'(lq_count);
    commit_sq_count = COMMIT_COUNT_WIDTH'(sq_count);
  endfunction

  // Dispatch up to the width in code order, following predicted branches
  function automatic void dispatch();
    int lq_room;
    int sq_room;
    int slot_count;
    int branches;
    if (!dispatch_ready || !ctl.run || cycle < start_cycle || pmp_setup_step < 2) return;
    lq_room = int'(lq_free_count);
    sq_room = int'(sq_free_count);
    slot_count = 0;
    branches = 0;
    while (slot_count < DISPATCH_WIDTH && fetch_pc < ctl.code.size() && rob.size() < RobLimit &&
           branches < 4) begin
      rob_entry_t entry;
      mh_op_t op;
      op = ctl.code[fetch_pc];
      entry = '{op: op, default: '0};
      entry.pc = fetch_pc;
      entry.rob_id = next_rob_id;
      entry.dispatch_cycle = cycle;
      next_rob_id++;
      if (op.is_branch) begin
        entry.predicted_taken = op.predict_taken;
        rob.push_back(entry);
        fetch_pc = op.predict_taken ? op.target : fetch_pc + 1;
        branches++;
        continue;
      end
      if (takes_lq(op.kind) && lq_room == 0 || takes_sq(op.kind) && sq_room == 0) begin
        next_rob_id--;
        break;
      end
      entry.va = op.location >= 0 ? ctl.location_va[op.location] + VA_WIDTH'(op.offset) : op.va;
      entry.has_lq = takes_lq(op.kind);
      entry.has_sq = takes_sq(op.kind);
      entry.lq_pos = lq_expect;
      entry.sq_pos = sq_expect;
      entry.address_cycle = cycle + 1 + longint'(urange(0, ctl.issue_delay) + op.delay);
      entry.data_cycle = cycle + 1 + longint'(urange(0, ctl.issue_delay));
      if (entry.has_lq) begin
        lq_expect = advance(lq_expect, LQ_ENTRIES, LqIndexWidth);
        lq_room--;
      end
      if (entry.has_sq) begin
        sq_expect = advance(sq_expect, SQ_ENTRIES, SqIndexWidth);
        sq_room--;
      end
      dispatch_valid[slot_count] = 1'b1;
      dispatch_kind[slot_count] = op.kind;
      dispatch_rob_id[slot_count] = entry.rob_id;
      dispatch_dest[slot_count] = entry.rob_id;
      dispatch_size[slot_count] = op.size;
      dispatch_unsigned[slot_count] = op.is_unsigned;
      dispatch_amo_op[slot_count] = op.amo_op;
      dispatch_aq[slot_count] = op.aq;
      dispatch_rl[slot_count] = op.rl;
      dispatch_fence_pred[slot_count] = op.pred;
      dispatch_fence_succ[slot_count] = op.succ;
      dispatch_fence_tso[slot_count] = op.tso;
      rob.push_back(entry);
      fetch_pc++;
      slot_count++;
    end
  endfunction

  function automatic logic [XLEN-1:0] base_of(int slot, output logic [OFFSET_IMM_WIDTH-1:0] offset);
    offset = chance(30) ? '0 : OFFSET_IMM_WIDTH'($urandom);
    return rob[slot].va - sext_offset(offset);
  endfunction

  // Issue ready operations, in random order among the ready ones
  function automatic void issue();
    int candidates[$];
    int slot;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] unused;
    logic [OFFSET_IMM_WIDTH-1:0] offset;

    // Loads and LR
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!ld_issue_ready[p]) continue;
      candidates.delete();
      foreach (rob[i]) begin
        if (rob[i].op.is_branch || rob[i].issued) continue;
        if (!(rob[i].op.kind inside {KIND_LOAD, KIND_LR})) continue;
        if (rob[i].op.kind == KIND_LR && p != 0) continue;
        if (rob[i].op.pipe >= 0 && rob[i].op.pipe != p) continue;
        if (cycle < rob[i].address_cycle) continue;
        if (!register_value(i, rob[i].op.address_dependence, unused)) continue;
        candidates.push_back(i);
      end
      if (candidates.size() == 0 || !chance(85)) continue;
      slot = candidates[urange(0, candidates.size()-1)];
      rob[slot].issued = 1'b1;
      rob[slot].issue_cycle = cycle;
      ld_issue_valid[p] = 1'b1;
      ld_issue_lq_index[p] = LqIndexWidth'(rob[slot].lq_pos % (1 << LqIndexWidth));
      ld_issue_base[p] = base_of(slot, offset);
      ld_issue_offset[p] = offset;
    end

    // Store address
    if (sta_issue_ready) begin
      candidates.delete();
      foreach (rob[i]) begin
        if (rob[i].op.is_branch || rob[i].issued) continue;
        if (!(rob[i].op.kind inside {KIND_STORE, KIND_SC, KIND_AMO})) continue;
        if (cycle < rob[i].address_cycle) continue;
        if (!register_value(i, rob[i].op.address_dependence, unused)) continue;
        candidates.push_back(i);
      end
      if (candidates.size() > 0 && chance(85)) begin
        slot = candidates[urange(0, candidates.size()-1)];
        rob[slot].issued = 1'b1;
        store_address_issued = 1'b1;
        sta_issue_valid = 1'b1;
        sta_issue_sq_index = SqIndexWidth'(rob[slot].sq_pos % (1 << SqIndexWidth));
        sta_issue_base = base_of(slot, offset);
        sta_issue_offset = offset;
      end
    end

    // Store data, once its source register and any dependence are known
    if (std_issue_ready) begin
      candidates.delete();
      foreach (rob[i]) begin
        if (rob[i].op.is_branch || rob[i].data_issued) continue;
        if (!(rob[i].op.kind inside {KIND_STORE, KIND_SC, KIND_AMO})) continue;
        if (cycle < rob[i].data_cycle) continue;
        if (!register_value(i, rob[i].op.source, unused)) continue;
        if (!register_value(i, rob[i].op.data_dependence, unused)) continue;
        candidates.push_back(i);
      end
      if (candidates.size() > 0 && chance(85)) begin
        slot = candidates[urange(0, candidates.size()-1)];
        void'(register_value(slot, rob[slot].op.source, value));
        rob[slot].store_value = value + rob[slot].op.immediate;
        rob[slot].data_issued = 1'b1;
        std_issue_valid = 1'b1;
        std_issue_sq_index = SqIndexWidth'(rob[slot].sq_pos % (1 << SqIndexWidth));
        std_issue_data = rob[slot].store_value;
      end
    end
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
      rob.delete();
      flush_requests.delete();
      tails_known = 1'b0;
      was_reset = 1'b1;
      pmp_setup_step = 0;
      oldest_rob_id = next_rob_id;
      return;
    end

    // Open all of memory to S and U through the last PMP entry after every
    // reset, as boot firmware does, because no matching entry denies them
    if (pmp_setup_step < 2) begin
      csr_valid = 1'b1;
      csr_write = 1'b1;
      csr_addr  = pmp_setup_step == 0 ? CSR_PMPADDR0 + 12'd15 : CSR_PMPCFG2;
      csr_wdata = pmp_setup_step == 0 ? 64'h003F_FFFF_FFFF_FFFF : 64'h1F00_0000_0000_0000;
      pmp_setup_step++;
    end
    if (was_reset) begin
      was_reset = 1'b0;
      if (!dispatch_ready || ld_issue_ready != '1 || !sta_issue_ready || !std_issue_ready)
        error($sformatf("hart %0d ready output low in the first cycle after reset", HART));
    end

    // Check the registered tails
    if (!tails_known) begin
      lq_expect   = int'(lq_tail);
      sq_expect   = int'(sq_tail);
      tails_known = 1'b1;
    end else begin
      if (int'(lq_tail) != lq_expect)
        error($sformatf("hart %0d lq_tail %0h, expected %0h", HART, lq_tail, lq_expect));
      if (int'(sq_tail) != sq_expect)
        error($sformatf("hart %0d sq_tail %0h, expected %0h", HART, sq_tail, sq_expect));
    end

    oldest_rob_id = next_rob_id;
    foreach (rob[i]) begin
      if (!rob[i].op.is_branch) begin
        oldest_rob_id = rob[i].rob_id;
        break;
      end
    end
    resolve_branches();
    flushing = decide_flush();
    if (!flushing) begin
      commit();
      dispatch();
    end
    issue();

    // Report an idle core once its code has committed
    if (ctl.run && cycle >= start_cycle && fetch_pc >= ctl.code.size() && rob.size() == 0) begin
      ctl.run = 1'b0;
      ctl.busy = 1'b0;
      ctl.finish_cycle = cycle;
    end
  endfunction

  // Run cycle by cycle
  initial begin
    idle_inputs();
    priv = PRIV_M;
    satp_mode = SATP_MODE_BARE;
    satp_asid = '0;
    status_sum = 1'b0;
    status_mxr = 1'b0;
    status_mprv = 1'b0;
    status_mpp = PRIV_M;
    oldest_rob_id = '0;
    next_rob_id = '0;
    was_reset = 1'b1;
    wait (mh != null && env != null);
    ctl = mh.harts[HART];
    forever begin
      @(negedge clk);
      cycle++;
      if (ctl.generation != generation) begin
        generation = ctl.generation;
        start_cycle = cycle + longint'(ctl.start_delay);
        ctl.start_cycle = start_cycle;
        fetch_pc = 0;
      end
      drive();
      #4;
      observe();
    end
  end

endmodule

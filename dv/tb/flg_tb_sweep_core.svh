// Queue index sweep checks

  localparam int SweepHistory = 8;

  typedef struct {
    longint at;
    bit by_core;
    logic [ROB_ID_WIDTH-1:0] dest;
  } sweep_pass_t;

  typedef struct {
    longint at;
    logic [ROB_ID_WIDTH-1:0] dest;
    bit cancelled;
  } sweep_wake_t;

  bit sweep_on;
  bit sweep_conflicted[logic [ROB_ID_WIDTH-1:0]];
  int late_data_writebacks;
  rob_entry_t sweep_committed_stores[$];
  sweep_pass_t sweep_passes[LOAD_PIPES][SweepHistory];
  sweep_wake_t sweep_wakes[LOAD_PIPES][SweepHistory];
  longint sweep_snooped[logic [PA_WIDTH-1:0]];
  int sweep_lq_head;
  int sweep_sq_head;
  int sweep_sq_in_flight;

  // Tallies by LQ index
  int replayed_at_index[LQ_ENTRIES];
  int first_cycle_replayed_at_index[LQ_ENTRIES];
  int later_replayed_at_index[LQ_ENTRIES];
  int named_at_index[LQ_ENTRIES];
  int replayed_by_pipe[LOAD_PIPES];
  int first_cycle_loads;
  int both_pipes_replaying;
  int back_to_back_replays;
  int lq_wrap_commits;
  int oldest_flushes;
  int youngest_flushes;
  int oldest_flushes_wrapped;
  int youngest_flushes_at_end;
  int edge_flushed[int];
  int named_requests;
  int named_across_wrap;

  // Tallies by SQ index
  int forwarded_at_index[SQ_ENTRIES];
  int forwarded_from_oldest;
  int forwarded_from_youngest;
  int forwarded_across_wrap;
  int timed_forwards;
  int timed_forwards_at_four;
  int sq_full_cycles;
  int sq_wrap_commits;
  int committed_waiting_max;

  function automatic int lq_index(int position);
    return position % (1 << LqIndexWidth);
  endfunction

  function automatic int sq_index(int position);
    return position % (1 << SqIndexWidth);
  endfunction

  // Byte range of a non-split access by physical address
  function automatic bit sweep_overlap(prog_op_t first, prog_op_t second, output bit covers);
    access_result_t a;
    access_result_t b;
    longint a_low;
    longint b_low;
    longint a_high;
    longint b_high;
    a = env.reference.check(first.va, first.size, 1'b1);
    b = env.reference.check(second.va, second.size, 1'b0);
    covers = 1'b0;
    if (a.fault || b.fault) return 1'b0;
    a_low = longint'(a.pa);
    b_low = longint'(b.pa);
    a_high = a_low + size_bytes(first.size);
    b_high = b_low + size_bytes(second.size);
    covers = a_low <= b_low && b_high <= a_high;
    return a_low < b_high && b_low < a_high;
  endfunction

  // Called by the harness for each accepted snoop
  function automatic void note_sweep_snoop(logic [PA_WIDTH-1:0] line);
    sweep_snooped[line] = cycle;
  endfunction

  function automatic void reset_sweep();
    foreach (sweep_passes[p, i]) sweep_passes[p][i].at = -1;
    foreach (sweep_wakes[p, i]) sweep_wakes[p][i].at = -1;
    sweep_conflicted.delete();
    sweep_committed_stores.delete();
  endfunction

  // Count the SQ operations in flight before this cycle's commit and dispatch
  function automatic void sweep_cycle_start();
    if (!sweep_on) return;
    sweep_sq_in_flight = 0;
    foreach (rob[i]) sweep_sq_in_flight += rob[i].has_sq;
  endfunction

  // A load pass on pipe p in cycle c is one that the core issued or one that took the pipe
  // while its ready output was low
  function automatic bit find_pass(int p, longint at, output sweep_pass_t pass);
    pass = sweep_passes[p][at % SweepHistory];
    return pass.at == at;
  endfunction

  function automatic bit find_wake(int p, longint at, logic [ROB_ID_WIDTH-1:0] dest,
                                   output sweep_wake_t wake);
    wake = sweep_wakes[p][at % SweepHistory];
    return wake.at == at && wake.dest == dest;
  endfunction

  // Check a wakeup against the pass two cycles earlier on its pipe
  function automatic void check_sweep_wake(int p, int slot);
    sweep_pass_t pass;
    sweep_wake_t earlier;
    logic [ROB_ID_WIDTH-1:0] dest;
    dest = wakeup_dest[p];

    // A way mispredict or a wait found on a mispredict wakes the load again a cycle later
    if (find_wake(p, cycle - 1, dest, earlier)) return;
    if (!find_pass(p, cycle - 2, pass)) begin
      error($sformatf("pipe %0d woke %s with no load pass two cycles before", p, describe(slot)));
      return;
    end
    if (pass.by_core && pass.dest != dest) begin
      error($sformatf(
            "pipe %0d woke %s, but the core issued rob %0d on that pipe two cycles before",
            p,
            describe(
                slot
            ),
            pass.dest
            ));
    end else if (!pass.by_core && rob[slot].issue_cycle >= cycle - 2) begin
      error($sformatf(
            "pipe %0d woke %s from a replay pass in cycle %0d, not after its issue in %0d",
            p,
            describe(
                slot
            ),
            cycle - 2,
            rob[slot].issue_cycle
            ));
    end
  endfunction

  // An older store to the load's bytes whose address reached the SQ, or whose data was issued,
  // around the AG and TLB stages of the load's last pass (t, four cycles before the writeback)
  function automatic bit late_store_data(int slot);
    longint pass;
    bit unused;
    rob_entry_t older[$];
    pass = cycle - 4;
    older = sweep_committed_stores;
    for (int i = 0; i < slot; i++) older.push_back(rob[i]);
    foreach (older[i]) begin
      if (older[i].op.kind != KIND_STORE || !sweep_overlap(older[i].op, rob[slot].op, unused)) continue;
      if (older[i].data_issued && older[i].data_cycle >= pass - 1 && older[i].data_cycle <= pass + 1)
        return 1'b1;
      if (older[i].issued && older[i].issue_cycle >= pass - 3 && older[i].issue_cycle <= pass - 1)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keep the last stores to commit, which a load in a pipe may still have met
  function automatic void note_sweep_commit(rob_entry_t entry);
    if (!sweep_on || entry.op.kind != KIND_STORE) return;
    sweep_committed_stores.push_back(entry);
    if (sweep_committed_stores.size() > 16) void'(sweep_committed_stores.pop_front());
  endfunction

  // Check a writeback against an uncancelled wakeup two cycles earlier, and tally loads written
  // back after a later pass
  function automatic void check_sweep_writeback(int p, int slot);
    sweep_wake_t wake;
    int latency;
    int index;
    if (rob[slot].op.kind != KIND_LOAD || rob[slot].fault) return;
    if ((!find_wake(p, cycle - 2, wb_dest[p], wake) || wake.cancelled) && late_store_data(slot)) begin
      late_data_writebacks++;
      if (trace) $display("[%0d] writeback of %s without a wakeup, its store resolved or got its data late",
                          cycle, describe(slot));
      if (env.workload.wake_strict != 0)
        error($sformatf(
              "pipe %0d wrote back %s without a wakeup, its store resolved or got its data during the pass",
              p,
              describe(
                  slot
              )
              ));
    end else if (!find_wake(p, cycle - 2, wb_dest[p], wake) || wake.cancelled) begin
      error($sformatf(
            "pipe %0d wrote back %s without an uncancelled wakeup two cycles before",
            p,
            describe(
                slot
            )
            ));
    end
    latency = int'(cycle - rob[slot].issue_cycle);
    if (latency < 4)
      error($sformatf("%s wrote back in t+%0d, before t+4", describe(slot), latency));
    if (latency <= 5) return;
    index = lq_index(rob[slot].lq_pos);
    replayed_at_index[index]++;
    replayed_by_pipe[p]++;
    if (rob[slot].issue_cycle == rob[slot].dispatch_cycle + 1) first_cycle_replayed_at_index[index]++;
    else later_replayed_at_index[index]++;
  endfunction

  // A load read from the SQ at its writeback, and a fully forwarded one that must take t+4 or t+5
  function automatic void check_sweep_forward(int slot);
    int youngest;
    int oldest_sq;
    int younger_stores;
    bit covers;
    bit settled;
    bit across;
    bit unused;
    int latency;
    if (rob[slot].op.kind != KIND_LOAD || rob[slot].fault) return;
    youngest = -1;
    settled = 1'b1;
    across = 1'b0;
    for (int i = 0; i < slot; i++) begin
      if (rob[i].op.kind != KIND_STORE || !sweep_overlap(rob[i].op, rob[slot].op, unused)) continue;
      if (youngest >= 0 && sq_index(rob[youngest].sq_pos) > sq_index(rob[i].sq_pos)) across = 1'b1;
      youngest = i;
      if (!rob[i].done || rob[i].done_cycle >= rob[slot].issue_cycle) settled = 1'b0;
    end
    if (youngest < 0 || !sweep_overlap(rob[youngest].op, rob[slot].op, covers) || !covers) return;
    forwarded_at_index[sq_index(rob[youngest].sq_pos)]++;
    forwarded_across_wrap += across;
    oldest_sq = -1;
    younger_stores = 0;
    foreach (rob[i]) begin
      if (!rob[i].has_sq) continue;
      if (oldest_sq < 0) oldest_sq = i;
      if (i > youngest && rob[i].dispatch_cycle < rob[slot].issue_cycle) younger_stores++;
    end
    forwarded_from_oldest += oldest_sq == youngest;
    forwarded_from_youngest += younger_stores == 0;
    if (!settled || !rob[youngest].data_issued || rob[youngest].data_cycle + 2 > rob[slot].issue_cycle)
      return;
    latency = int'(cycle - rob[slot].issue_cycle);
    if (sweep_conflicted.exists(rob[slot].rob_id)) return;
    timed_forwards++;
    timed_forwards_at_four += latency == 4;
    if (latency > 5)
      error($sformatf(
            "%s wrote back in t+%0d, but its bytes were all in the SQ entry of rob %0d",
            describe(
                slot
            ),
            latency,
            rob[youngest].rob_id
            ));
  endfunction

  // A re-execute request must name a load that an older store resolved over after its issue,
  // or one whose line a snoop took after its issue
  function automatic void check_sweep_request(int slot);
    access_result_t named;
    logic [PA_WIDTH-1:0] line;
    bit unused;
    int oldest;
    named_requests++;
    named_at_index[lq_index(rob[slot].lq_pos)]++;
    oldest = -1;
    foreach (rob[i]) if (oldest < 0 && rob[i].has_lq) oldest = i;
    named_across_wrap += lq_index(rob[slot].lq_pos) < lq_index(rob[oldest].lq_pos);
    for (int i = 0; i < slot; i++) begin
      if (rob[i].op.kind != KIND_STORE || !rob[i].issued) continue;
      if (rob[i].issue_cycle <= rob[slot].issue_cycle || !sweep_overlap(rob[i].op, rob[slot].op, unused))
        continue;
      return;
    end
    named = env.reference.check(rob[slot].op.va, rob[slot].op.size, 1'b0);
    line  = {named.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
    if (sweep_snooped.exists(line) && sweep_snooped[line] >= rob[slot].issue_cycle) return;
    error($sformatf(
          "re-execute request for %s, issued in %0d, with no older store resolving over it since",
          describe(
              slot
          ),
          rob[slot].issue_cycle
          ));
  endfunction

  function automatic void observe_sweep();
    int slot;
    int lq_count;
    int sq_count;
    sweep_pass_t pass;
    if (!sweep_on) return;
    if (rst) begin
      reset_sweep();
      return;
    end
    if (!tails_known) return;

    // Every pass is seen on evt_load_issue a cycle later
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (find_pass(p, cycle - 1, pass) && pass.by_core && !evt_load_issue[p])
        error($sformatf("pipe %0d took rob %0d but evt_load_issue stayed low", p, pass.dest));
      if (evt_load_issue[p] && !find_pass(p, cycle - 1, pass) && !first_after_reset)
        error($sformatf("evt_load_issue on pipe %0d with neither an issue nor a replay slot", p));
    end

    // Loads that may have lost a bank or tag port in any stage of their first pass, or that a
    // way mispredict of the load ahead of them cancelled
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!evt_bank_conflict[p] && !evt_way_mispredict[p]) continue;
      for (int back = 1; back <= 4; back++) begin
        if (find_pass(p, cycle - back, pass) && pass.by_core) sweep_conflicted[pass.dest] = 1'b1;
      end
    end

    // Cancels of the previous cycle's wakeups
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!cancel_valid[p]) continue;
      slot = int'((cycle - 1) % SweepHistory);
      if (sweep_wakes[p][slot].at == cycle - 1 && sweep_wakes[p][slot].dest == cancel_dest[p]) begin
        sweep_wakes[p][slot].cancelled = 1'b1;
      end
    end

    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!wb_valid[p]) continue;
      slot = find_rob(wb_rob_id[p]);
      if (slot < 0) continue;
      check_sweep_writeback(p, slot);
      if (env.knobs.test == "sq_sweep") check_sweep_forward(slot);
    end

    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!wakeup_valid[p]) continue;
      slot = find_rob(wakeup_dest[p]);
      if (slot < 0) continue;
      check_sweep_wake(p, slot);
      sweep_wakes[p][cycle % SweepHistory] = '{at: cycle, dest: wakeup_dest[p], cancelled: 1'b0};
    end

    if (flush_req_valid && !flush_req_younger_only && env.knobs.test == "lq_sweep") begin
      slot = find_rob(flush_req_rob_id);
      if (slot >= 0) check_sweep_request(slot);
    end

    // Passes of this cycle
    for (int p = 0; p < LOAD_PIPES; p++) begin
      sweep_passes[p][cycle % SweepHistory].at = -1;
      if (ld_issue_valid[p]) begin
        slot = -1;
        foreach (rob[i]) if (rob[i].issued && rob[i].issue_cycle == cycle && rob[i].issue_pipe == p) slot = i;
        if (slot < 0) continue;
        sweep_passes[p][cycle % SweepHistory] = '{at: cycle, by_core: 1'b1, dest: rob[slot].rob_id};
        sweep_conflicted.delete(rob[slot].rob_id);
        first_cycle_loads += rob[slot].issue_cycle == rob[slot].dispatch_cycle + 1;
      end else if (!ld_issue_ready[p]) begin
        sweep_passes[p][cycle % SweepHistory] = '{at: cycle, by_core: 1'b0, dest: '0};
        if (find_pass(p, cycle - 1, pass) && !pass.by_core) back_to_back_replays++;
      end
    end
    both_pipes_replaying += ld_issue_ready == '0;

    // Commits that take the last and the first entry of a queue together
    lq_count = int'(commit_lq_count);
    sq_count = int'(commit_sq_count);
    if (lq_count > 0 && lq_index(sweep_lq_head) + lq_count > LQ_ENTRIES) lq_wrap_commits++;
    if (sq_count > 0 && sq_index(sweep_sq_head) + sq_count > SQ_ENTRIES) sq_wrap_commits++;
    sweep_lq_head = advance(sweep_lq_head, lq_count, LQ_ENTRIES, LqIndexWidth);
    sweep_sq_head = advance(sweep_sq_head, sq_count, SQ_ENTRIES, SqIndexWidth);

    // A full SQ, and committed stores that wait in it for room in the store buffer
    sq_full_cycles += sq_free_count == 0;
    if (SQ_ENTRIES - int'(sq_free_count) - sweep_sq_in_flight > committed_waiting_max)
      committed_waiting_max = SQ_ENTRIES - int'(sq_free_count) - sweep_sq_in_flight;
  endfunction

  // Set the queue heads from the tails that the block shows after a reset
  function automatic void start_sweep_heads();
    sweep_lq_head = int'(lq_tail);
    sweep_sq_head = int'(sq_tail);
  endfunction

  // Flush from the oldest or the youngest live LQ entry, mostly when it sits at either end of
  // the queue or the live entries wrap
  function automatic bit sweep_flush();
    int oldest;
    int youngest;
    int chosen;
    bit wrapped;
    if (env.workload.edge_flush == 0) return 1'b0;
    oldest = -1;
    youngest = -1;
    for (int i = first_flushable(); i < rob.size(); i++) begin
      if (!rob[i].has_lq) continue;
      if (oldest < 0) oldest = i;
      youngest = i;
    end
    if (oldest < 0) return 1'b0;
    wrapped = lq_index(rob[oldest].lq_pos) > lq_index(rob[youngest].lq_pos);
    chosen = -1;
    if (env.workload.edge_kind == 1) oldest = -1;
    if (env.workload.edge_kind == 2) youngest = -1;
    if (oldest >= 0 && (wrapped || lq_index(rob[oldest].lq_pos) inside {0, LQ_ENTRIES - 1}) &&
        !edge_flushed.exists(rob[oldest].prog_index) && chance(5 * env.workload.edge_flush))
      chosen = oldest;
    else if (youngest >= 0 && lq_index(rob[youngest].lq_pos) inside {0, LQ_ENTRIES - 1} &&
             !edge_flushed.exists(rob[youngest].prog_index) && chance(5 * env.workload.edge_flush))
      chosen = youngest;
    else if (int'($urandom_range(999)) < env.workload.edge_flush)
      chosen = oldest < 0 || (youngest >= 0 && chance(50)) ? youngest : oldest;
    if (chosen < 0 || rob[chosen].op.check_kind == CHECK_SWEEP_CLOSE) return 1'b0;
    edge_flushed[rob[chosen].prog_index] = 1;
    if (chosen == oldest) begin
      oldest_flushes++;
      oldest_flushes_wrapped += wrapped;
    end
    if (chosen == youngest) begin
      youngest_flushes++;
      youngest_flushes_at_end += lq_index(rob[youngest].lq_pos) inside {0, LQ_ENTRIES - 1};
    end
    flush_from(chosen, 1'b0);
    return 1'b1;
  endfunction

  function automatic int missing_indices(int counts[], int entries, output string list);
    int missing;
    missing = 0;
    list = "";
    for (int i = 0; i < entries; i++) begin
      if (counts[i] > 0) continue;
      missing++;
      if (missing <= 8) list = {list, $sformatf(" %0d", i)};
    end
    return missing;
  endfunction

  function automatic void summarize_sweep();
    string list;
    int missing;
    int replayed_first[];
    int replayed_later[];
    int replayed[];
    int forwarded[];
    if (!sweep_on) return;
    replayed = new[LQ_ENTRIES];
    replayed_first = new[LQ_ENTRIES];
    replayed_later = new[LQ_ENTRIES];
    foreach (replayed_later[i]) replayed_later[i] = later_replayed_at_index[i];
    forwarded = new[SQ_ENTRIES];
    foreach (replayed[i]) replayed[i] = replayed_at_index[i];
    foreach (replayed_first[i]) replayed_first[i] = first_cycle_replayed_at_index[i];
    foreach (forwarded[i]) forwarded[i] = forwarded_at_index[i];
    $display("sweep: %0d loads issued in the cycle after dispatch, replays written back on pipes 0 and 1: %0d, %0d",
             first_cycle_loads, replayed_by_pipe[0], replayed_by_pipe[1]);
    $display("sweep: %0d cycles with both pipes taken by replays, %0d replay passes back to back on a pipe",
             both_pipes_replaying, back_to_back_replays);
    $display("sweep: %0d LQ and %0d SQ commits across the end of the queue", lq_wrap_commits, sq_wrap_commits);
    $display("sweep: %0d writebacks without a wakeup, the older store resolved or got its data during the pass",
             late_data_writebacks);
    if (env.knobs.test == "lq_sweep") begin
      missing = missing_indices(replayed, LQ_ENTRIES, list);
      $display("sweep: LQ indices without a replayed load: %0d%s", missing, list);
      if (missing > 0) error($sformatf("%0d LQ indices saw no replayed load", missing));
      missing = missing_indices(replayed_first, LQ_ENTRIES, list);
      $display("sweep: LQ indices without a replayed load issued in the cycle after dispatch: %0d%s", missing, list);
      if (missing > 0)
        error($sformatf("%0d LQ indices saw no replayed load issued in the cycle after dispatch", missing));
      missing = missing_indices(replayed_later, LQ_ENTRIES, list);
      $display("sweep: LQ indices without a replayed load issued later: %0d%s", missing, list);
      if (missing > 0) error($sformatf("%0d LQ indices saw no replayed load issued later", missing));
      $display("sweep: %0d re-execute requests, at index 0 %0d, at index %0d %0d",
               named_requests, named_at_index[0], LQ_ENTRIES - 1, named_at_index[LQ_ENTRIES-1]);
      $display("sweep: %0d re-execute requests named a load past the end of the LQ from its oldest entry",
               named_across_wrap);
      if (named_at_index[0] == 0 || named_at_index[LQ_ENTRIES-1] == 0 || named_across_wrap == 0)
        error("no re-execute request named a load at one end of the LQ or past its wrap");
      if (both_pipes_replaying == 0 || back_to_back_replays == 0)
        error("replays never took both pipes at once or one pipe twice in a row");
      if (lq_wrap_commits == 0) error("no commit took the last and first LQ entries together");
      if (env.workload.edge_flush != 0) begin
        $display("sweep: %0d flushes from the oldest LQ entry, %0d with the live entries wrapped",
                 oldest_flushes, oldest_flushes_wrapped);
        $display("sweep: %0d flushes from the youngest LQ entry, %0d at an end of the queue",
                 youngest_flushes, youngest_flushes_at_end);
        if (env.workload.edge_kind != 1 && oldest_flushes_wrapped == 0)
          error("no flush from the oldest LQ entry met live entries across the end of the LQ");
        if (env.workload.edge_kind != 2 && youngest_flushes_at_end == 0)
          error("no flush from the youngest LQ entry met an end of the LQ");
      end
    end
    if (env.knobs.test == "sq_sweep") begin
      missing = missing_indices(forwarded, SQ_ENTRIES, list);
      $display("sweep: SQ indices that no load forwarded from: %0d%s", missing, list);
      if (missing > 0) error($sformatf("no load forwarded from %0d SQ indices", missing));
      $display("sweep: loads forwarded from the oldest SQ entry %0d, from the youngest %0d, across the wrap %0d",
               forwarded_from_oldest, forwarded_from_youngest, forwarded_across_wrap);
      if (forwarded_from_oldest == 0 || forwarded_from_youngest == 0 || forwarded_across_wrap == 0)
        error("no load forwarded from the oldest or youngest SQ entry or across the wrap");
      $display("sweep: %0d loads with every byte settled in one SQ entry, %0d written back in t+4",
               timed_forwards, timed_forwards_at_four);
      if (timed_forwards == 0) error("no load found its bytes settled in the SQ");
      $display("sweep: %0d cycles with the SQ full, at most %0d committed stores waiting in the SQ",
               sq_full_cycles, committed_waiting_max);
      if (sq_full_cycles == 0) error("the SQ never filled");
      if (committed_waiting_max < 8) error("committed stores never backed up behind a full store buffer");
      if (sq_wrap_commits == 0) error("no commit took the last and first SQ entries together");
    end
  endfunction

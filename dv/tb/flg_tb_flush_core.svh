// Flushes with the LQ and MSHRs full

  localparam int FullFlushMin = 5;

  bit queues_full;
  longint last_store_commit;
  int full_cycles;
  int full_flushes[3];
  int full_flushed_waiting;
  int full_flushes_after_store;
  int full_snoops;
  int full_flushes_during_getm;
  int getms_in_flight;
  longint last_full_flush;
  bit flushed_waiting_loads[int];
  int reexecuted_loads;

  // Note whether the LQ and every MSHR are full in this cycle
  function automatic void flush_cycle_start();
    queues_full = lq_free_count == 0 && int'(evt_mshr_busy) == env.knobs.mshrs;
    if (env.knobs.test == "flush_full" && !rst) full_cycles += queues_full;
  endfunction

  // Called by the harness for each accepted snoop
  function automatic void note_flush_snoop();
    full_snoops += queues_full;
  endfunction

  // Flush from the oldest, the youngest or a middle live load, chosen at random, in a cycle
  // with the LQ and every MSHR full
  function automatic bit flush_when_full();
    int live[$];
    int kind;
    int chosen;
    if (env.workload.full_flush == 0 || !queues_full) return 1'b0;

    // Take every full cycle with a store-buffer GetM in flight, which are rare
    if (getms_in_flight == 0 && int'($urandom_range(999)) >= env.workload.full_flush) return 1'b0;
    for (int i = first_flushable(); i < rob.size(); i++) begin
      if (rob[i].op.kind == KIND_LOAD) live.push_back(i);
    end
    if (live.size() < 3) return 1'b0;
    kind = urange(0, 2);
    case (kind)
      0: chosen = live[0];
      1: chosen = live[live.size()-1];
      default: chosen = live[urange(1, live.size() - 2)];
    endcase
    full_flushes[kind]++;
    for (int i = chosen; i < rob.size(); i++) begin
      if (rob[i].op.kind == KIND_LOAD && rob[i].issued && !rob[i].done) begin
        full_flushed_waiting++;
        flushed_waiting_loads[rob[i].prog_index] = 1'b1;
      end
    end
    full_flushes_after_store += last_store_commit > 0 && cycle - last_store_commit <= 32;
    full_flushes_during_getm += getms_in_flight > 0;
    last_full_flush = cycle;
    if (trace)
      $display("[%0d] flush with the LQ and MSHRs full from the %s live load %s", cycle,
               kind == 0 ? "oldest" : (kind == 1 ? "youngest" : "middle"), describe(chosen));
    flush_from(chosen, 1'b0);
    return 1'b1;
  endfunction

  // Count the loads that a full-queue flush discarded while they waited and that commit later,
  // each with its value checked
  function automatic void note_flush_commit(rob_entry_t entry);
    if (entry.op.kind != KIND_LOAD || !flushed_waiting_loads.exists(entry.prog_index)) return;
    reexecuted_loads++;
    flushed_waiting_loads.delete(entry.prog_index);
  endfunction

  function automatic void summarize_flush();
    if (env.knobs.test != "flush_full") return;
    $display("flush: %0d cycles with the LQ and all %0d MSHRs full, %0d snoops accepted in them",
             full_cycles, env.knobs.mshrs, full_snoops);
    $display("flush: flushes with both full from the oldest, youngest and a middle live load: %0d, %0d, %0d",
             full_flushes[0], full_flushes[1], full_flushes[2]);
    $display("flush: %0d issued loads discarded before writeback, %0d flushes within 32 cycles of a store commit",
             full_flushed_waiting, full_flushes_after_store);
    $display("flush: %0d flushes with a store-buffer GetM in flight, %0d discarded loads executed again and checked at commit",
             full_flushes_during_getm, reexecuted_loads);
    if (full_cycles == 0) error("the LQ and the MSHRs were never full together");
    if (full_flushes[0] < FullFlushMin || full_flushes[1] < FullFlushMin || full_flushes[2] < FullFlushMin)
      error($sformatf("fewer than %0d flushes of some kind with the LQ and MSHRs full", FullFlushMin));
    if (full_flushed_waiting < 20) error("too few loads waiting for their data were flushed");
    if (full_flushes_after_store == 0) error("no flush came while committed stores were draining");
    if (full_flushes_during_getm == 0) error("no flush came while a store-buffer GetM was in flight");
    if (reexecuted_loads < 20) error("too few discarded loads were executed again and committed");
    if (full_snoops == 0) error("no snoop came while the LQ and MSHRs were full");
  endfunction

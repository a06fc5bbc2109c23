// Dependence predictor reference

  // One dispatched load or store as the predictor saw it
  typedef struct {
    logic [ROB_ID_WIDTH-1:0] rob_id;
    int prog_index;
    bit is_store;
    int pc_index;
    int set;
    bit fuzzy;
    bit near_training;
    bit set_unknown;
    longint dispatch_cycle;
    int tied_store;
    bit tie_known;
    bit tied;
    int producer;
    bit flushed_by_producer;
    bit named;
    bit expect_flush;
    bit done_seen;
    bit gone;
    longint address_cycle;
    longint data_cycle;
  } mdp_record_t;

  mdp_record_t mdp_records[int];
  int mdp_ssit[int];
  bit mdp_fuzzy_pc[int];
  int mdp_lfst[int];
  int mdp_next_set;
  int mdp_serial;
  longint mdp_windows[$][2];
  longint mdp_next_clear;
  longint mdp_recent_trainings[$];
  int mdp_recent_training_pcs[$];
  longint mdp_expected_waits[longint];
  bit mdp_fuzzy_cycle[longint];
  longint mdp_last_flush;
  longint mdp_cycles_compared;
  longint mdp_cycles_skipped;
  longint mdp_waits_matched;
  int mdp_tied_loads;
  int mdp_untied_pairs;
  int mdp_expected_flushes;
  int mdp_pipe_trainings;
  int mdp_seen_flushes;
  int mdp_clears;
  int mdp_periodic_clears;
  bit mdp_in_reset;
  int mdp_store_checks;
  int mdp_clear_serial;
  int mdp_known_untied;
  int mdp_stale_ties;
  bit mdp_numbers_unknown;
  bit mdp_stale_pc[int];
  longint mdp_renumbered[int];

  // SSIT index: the 11-bit fields of the PC above bit 0, folded with XOR
  function automatic int mdp_index(logic [XLEN-1:0] pc);
    logic [10:0] folded;
    folded = pc[11:1] ^ pc[22:12] ^ pc[33:23] ^ pc[44:34] ^ pc[55:45] ^ {3'b000, pc[63:56]};
    return int'(folded);
  endfunction

  function automatic bit mdp_active();
    return env != null && (env.knobs.test == "mdp_directed" || env.workload.mdp_model != 0);
  endfunction

  // Forget every set, as a clear or a reset does
  function automatic void mdp_clear_tables();
    mdp_ssit.delete();
    mdp_lfst.delete();
    mdp_fuzzy_pc.delete();
    mdp_stale_pc.delete();
    mdp_renumbered.delete();
    mdp_next_set = 0;
    mdp_numbers_unknown = 1'b0;
    mdp_clears++;
    mdp_clear_serial = mdp_serial;
  endfunction

  // A dispatch near a clear may or may not see it. Either way a set trained from it holds
  // the same PCs, so only the tie is left undecided.
  function automatic bit mdp_near_clear(longint at);
    if (mdp_next_clear > 0 && at >= mdp_next_clear - 5) return 1'b1;
    foreach (mdp_windows[i]) if (at >= mdp_windows[i][0] && at <= mdp_windows[i][1]) return 1'b1;
    return 1'b0;
  endfunction

  // A dispatch in a cycle that writes the SSIT finds no set, which changes what a later
  // training joins. A PC that has no set and is not being trained finds none either way.
  // Each training keeps the PCs of its load and store, or -1 for one the model could not name.
  function automatic bit mdp_near_training(longint at, int pc_index);
    foreach (mdp_recent_trainings[i]) begin
      if (at < mdp_recent_trainings[i] || at > mdp_recent_trainings[i] + 6) continue;
      if (mdp_ssit.exists(pc_index)) return 1'b1;
      for (int k = 2 * i; k < 2 * i + 2; k++)
      if (mdp_recent_training_pcs[k] inside {-1, pc_index}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void mdp_window(longint first, longint last);
    longint window[2];
    window[0] = first;
    window[1] = last;
    mdp_windows.push_back(window);
  endfunction

  function automatic int mdp_find(logic [ROB_ID_WIDTH-1:0] rob_id);
    foreach (mdp_records[serial])
    if (!mdp_records[serial].gone && mdp_records[serial].rob_id == rob_id) return serial;
    return -1;
  endfunction

  // Record the loads and stores dispatched in this cycle, in program order
  function automatic void mdp_dispatch(longint now);
    mdp_record_t record;
    foreach (core.rob[slot]) begin
      if (core.rob[slot].dispatch_cycle != now || core.rob[slot].op.csr_group != 0) continue;
      if (!(core.rob[slot].op.kind inside {KIND_LOAD, KIND_STORE})) continue;
      record = '{default: 0};
      record.rob_id = core.rob[slot].rob_id;
      record.prog_index = core.rob[slot].prog_index;
      record.is_store = core.rob[slot].op.kind == KIND_STORE;
      record.pc_index = mdp_index(core.rob[slot].op.pc);
      record.dispatch_cycle = now;
      record.near_training = mdp_near_training(now, record.pc_index);
      record.fuzzy = record.near_training || mdp_near_clear(now) ||
          mdp_fuzzy_pc.exists(record.pc_index);
      record.set_unknown = record.fuzzy;
      record.set = mdp_ssit.exists(record.pc_index) ? mdp_ssit[record.pc_index] : -1;
      record.tied_store = -1;
      record.producer = -1;
      record.address_cycle = -1;
      record.data_cycle = -1;

      // A store of a set becomes the last one that loads of the set wait for
      if (record.is_store && record.set >= 0) mdp_lfst[record.set] = mdp_serial;

      // Name the store that a directed load reads from
      if (!record.is_store && core.rob[slot].op.check_kind == CHECK_MDP_PAIR) begin
        for (int older = slot - 1; older >= 0; older--) begin
          if (core.rob[older].op.kind == KIND_STORE &&
              core.overlapping(core.rob[older].op, core.rob[slot].op)) begin
            record.producer = mdp_find(core.rob[older].rob_id);
            break;
          end
        end
      end
      if (!record.is_store && record.set >= 0 && mdp_lfst.exists(record.set))
        record.tied_store = mdp_lfst[record.set];
      mdp_records[mdp_serial] = record;
      mdp_serial++;
    end
  endfunction

  // Cycle in which a live store had both its address and its data issued, or -1
  function automatic longint mdp_store_ready_cycle(int serial);
    int slot;
    slot = core.find_rob(mdp_records[serial].rob_id);
    if (slot < 0 || core.rob[slot].prog_index != mdp_records[serial].prog_index) return 0;
    if (!core.rob[slot].issued || !core.rob[slot].data_issued) return -1;
    return core.rob[slot].issue_cycle > core.rob[slot].data_cycle ? core.rob[slot].issue_cycle :
        core.rob[slot].data_cycle;
  endfunction

  // Decide the tie of loads dispatched two cycles ago, and the waits the block must count
  function automatic void mdp_decide_ties(longint now);
    longint ready;
    int expected;
    bit fuzzy;
    expected = 0;
    fuzzy = mdp_fuzzy_cycle.exists(now - 2);
    foreach (mdp_records[serial]) begin
      if (mdp_records[serial].is_store || mdp_records[serial].dispatch_cycle != now - 2 ||
          mdp_records[serial].gone)
        continue;
      mdp_records[serial].tie_known = 1'b1;
      if (mdp_records[serial].fuzzy) fuzzy = 1'b1;
      if (!core.ctrl_value[CTRL_MDP_ENABLE_BIT] || mdp_records[serial].tied_store < 0) continue;

      // The store must still lack its address or data when the LFST is read
      if (!mdp_records.exists(mdp_records[serial].tied_store)) continue;
      ready = mdp_store_ready_cycle(mdp_records[serial].tied_store);
      if (mdp_records[mdp_records[serial].tied_store].fuzzy) fuzzy = 1'b1;

      // A set that may have taken a new number between the store's dispatch and the load's
      // leaves the store in the entry of the old number
      if (mdp_renumbered.exists(mdp_records[serial].pc_index) &&
          mdp_records[mdp_records[serial].tied_store].dispatch_cycle <=
          mdp_renumbered[mdp_records[serial].pc_index] + 6)
        fuzzy = 1'b1;
      if (ready >= 0 && ready < now - 2) continue;
      if (ready >= now - 2) fuzzy = 1'b1;
      mdp_records[serial].tied = 1'b1;
      expected++;
    end
    if (fuzzy || now - mdp_last_flush <= 2) begin
      mdp_cycles_skipped++;
      foreach (mdp_records[serial])
      if (!mdp_records[serial].is_store && mdp_records[serial].dispatch_cycle == now - 2)
        mdp_records[serial].fuzzy = 1'b1;
      return;
    end
    mdp_cycles_compared++;
    mdp_tied_loads += expected;
    mdp_count_cases(now);
    if (int'(evt_mdp_wait) != expected) begin
      env.error($sformatf(
                "evt_mdp_wait is %0d for the loads dispatched in cycle %0d, the predictor model ties %0d",
                evt_mdp_wait,
                now - 2,
                expected
                ));
      foreach (mdp_records[serial]) begin
        if (mdp_records[serial].is_store || mdp_records[serial].dispatch_cycle != now - 2) continue;
        $display("  load rob %0d pc index %0d set %0d tied to store %s", mdp_records[serial].rob_id,
                 mdp_records[serial].pc_index, mdp_records[serial].set,
                 mdp_records[serial].tied ? $sformatf("rob %0d dispatched in %0d",
                 mdp_records[mdp_records[serial].tied_store].rob_id,
                 mdp_records[mdp_records[serial].tied_store].dispatch_cycle) : "none");
      end
    end else mdp_waits_matched += expected;
  endfunction

  // Count the compared loads that the directed cases need: a load of a trained set left
  // untied, and a load tied through a set that it joined after a clear from a store
  // dispatched before that clear
  function automatic void mdp_count_cases(longint now);
    foreach (mdp_records[serial]) begin
      if (mdp_records[serial].is_store || mdp_records[serial].dispatch_cycle != now - 2 ||
          mdp_records[serial].gone || mdp_records[serial].set < 0)
        continue;
      if (!mdp_records[serial].tied) mdp_known_untied++;
      if (mdp_records[serial].tied && mdp_stale_pc.exists(mdp_records[serial].pc_index))
        mdp_stale_ties++;
    end
  endfunction

  // Train on an ordering flush: the flushed load and the store that found it join one set
  function automatic void mdp_train(longint now);
    int load_slot;
    int load_serial;
    int store_serial;
    load_slot = core.find_rob(flush_req_rob_id);
    load_serial = mdp_find(flush_req_rob_id);
    mdp_seen_flushes++;
    store_serial = -1;

    // Prefer the store in its fourth cycle, else the youngest older one issued since
    if (load_slot >= 0) begin
      for (int older = load_slot - 1; older >= 0 && store_serial < 0; older--) begin
        if (core.rob[older].op.kind == KIND_STORE && core.rob[older].issued &&
            core.rob[older].issue_cycle == now - 3 &&
            core.overlapping(core.rob[older].op, core.rob[load_slot].op))
          store_serial = mdp_find(core.rob[older].rob_id);
      end
    end
    if (load_slot >= 0) begin
      for (int older = load_slot - 1; older >= 0 && store_serial < 0; older--) begin
        if (core.rob[older].op.kind == KIND_STORE && core.rob[older].issued &&
            core.rob[older].issue_cycle >= now - 4 &&
            core.overlapping(core.rob[older].op, core.rob[load_slot].op))
          store_serial = mdp_find(core.rob[older].rob_id);
      end
    end
    if (load_serial >= 0) begin
      mdp_records[load_serial].named = 1'b1;

      // A load tied to its store must never be flushed by that store
      if (store_serial >= 0 && mdp_records[load_serial].tied && !mdp_records[load_serial].fuzzy &&
          mdp_records[load_serial].tied_store == store_serial) begin
        mdp_records[load_serial].flushed_by_producer = 1'b1;
        env.error($sformatf(
                  "load rob %0d was tied to the store that raised its ordering flush in cycle %0d",
                  flush_req_rob_id,
                  now
                  ));
      end
    end

    mdp_join(now, load_serial, store_serial, 1'b1);
  endfunction

  // Put a load and a store in one set, as a training presented in cycle now does. A training
  // that may or may not happen is not certain.
  function automatic void mdp_join(longint now, int load_serial, int store_serial, bit certain);
    int store_set;
    int load_set;
    int joined;
    bit stale;

    // Note the PCs this training writes
    mdp_recent_trainings.push_back(now);
    mdp_recent_training_pcs.push_back(load_serial < 0 ? -1 : mdp_records[load_serial].pc_index);
    mdp_recent_training_pcs.push_back(store_serial < 0 ? -1 : mdp_records[store_serial].pc_index);
    if (load_serial < 0) return;

    // Give both the smaller set, or a new one. A training whose sets are not known, or one near a
    // clear, may or may not take a new set number, so the numbers are unknown until the next clear.
    // Unknown numbers leave undecided a choice between two sets, and a set from before the last
    // clear, which a new number may match.
    if (store_serial >= 0) begin
      store_set = mdp_records[store_serial].set;
      load_set  = mdp_records[load_serial].set;
      stale = (store_set >= 0 && store_serial < mdp_clear_serial) ||
          (load_set >= 0 && load_serial < mdp_clear_serial) || mdp_stale_pc.size() > 0;
    end
    if (!certain || store_serial < 0 || mdp_records[store_serial].set_unknown ||
        mdp_records[load_serial].set_unknown || mdp_recent_trainings.size() > 2 ||
        mdp_near_clear(now) || mdp_fuzzy_pc.exists(mdp_records[store_serial].pc_index) ||
        mdp_fuzzy_pc.exists(mdp_records[load_serial].pc_index) ||
        (mdp_numbers_unknown && (stale || (store_set >= 0 && load_set >= 0)))) begin
      mdp_numbers_unknown = 1'b1;

      // Both writes of a training are queued or dropped together, so a pair that already
      // shares a set keeps sharing one, whatever its number
      if (store_serial >= 0 && mdp_ssit.exists(mdp_records[store_serial].pc_index) &&
          mdp_ssit.exists(mdp_records[load_serial].pc_index) &&
          mdp_ssit[mdp_records[store_serial].pc_index] ==
          mdp_ssit[mdp_records[load_serial].pc_index] &&
          !mdp_fuzzy_pc.exists(mdp_records[store_serial].pc_index) &&
          !mdp_fuzzy_pc.exists(mdp_records[load_serial].pc_index) && !mdp_near_clear(now)) begin
        mdp_renumbered[mdp_records[store_serial].pc_index] = now;
        mdp_renumbered[mdp_records[load_serial].pc_index] = now;
        if (core.trace) $display("[%0d] mdp model: training of a joined pair, number unknown", now);
        return;
      end
      mdp_fuzzy_pc[mdp_records[load_serial].pc_index] = 1'b1;
      if (store_serial >= 0) mdp_fuzzy_pc[mdp_records[store_serial].pc_index] = 1'b1;
      if (core.trace) $display("[%0d] mdp model: training undecided", now);
      return;
    end
    if (store_set < 0 && load_set < 0) begin
      joined = mdp_next_set;
      mdp_next_set = (mdp_next_set + 1) % 64;
    end else if (store_set < 0) joined = load_set;
    else if (load_set < 0) joined = store_set;
    else joined = store_set < load_set ? store_set : load_set;
    // Only a PC whose set changes is written, so one that a clear emptied stays empty
    if (store_set != joined) mdp_ssit[mdp_records[store_serial].pc_index] = joined;
    if (load_set != joined) mdp_ssit[mdp_records[load_serial].pc_index] = joined;
    if (core.trace)
      $display("[%0d] mdp model: store rob %0d (set %0d) and load rob %0d (set %0d) train set %0d",
               now, mdp_records[store_serial].rob_id, store_set, mdp_records[load_serial].rob_id,
               load_set, joined);

    // A load that joins the set of a store dispatched before the last clear takes a set
    // number that a training after the clear may also have handed out
    if (store_set >= 0 && store_serial < mdp_clear_serial && mdp_periodic_clears > 0)
      mdp_stale_pc[mdp_records[load_serial].pc_index] = 1'b1;
  endfunction

  // Bytes of two accesses that meet at the same page offset
  function automatic bit mdp_offset_overlap(prog_op_t first, prog_op_t second);
    logic [11:0] first_offset;
    logic [11:0] second_offset;
    first_offset  = first.va[11:0];
    second_offset = second.va[11:0];
    return {1'b0, first_offset} < {1'b0, second_offset} + 13'(size_bytes(second.size)) &&
        {1'b0, second_offset} < {1'b0, first_offset} + 13'(size_bytes(first.size));
  endfunction

  // Train on the in-pipe replay of a store whose address issued three cycles ago. A younger
  // load that the core issued in that cycle is in DATA when the store resolves and meets it on
  // its bytes. One issued a cycle earlier is in WB and meets it on the page offset. Pipe 0 goes
  // before pipe 1 and WB before DATA, and an ordering violation, which the model takes in the
  // cycle of its flush request, goes before both. A load whose tie is not known may have been
  // parked, so its training is not certain, and neither is any other training of that store.
  function automatic void mdp_pipe_train(longint now);
    int store_serial;
    int best_rank;
    int rank;
    int serial;
    int candidates[$];
    int ranks[$];
    bit certain;
    if (flush_req_valid && !flush_req_younger_only) return;
    for (int store = 0; store < core.rob.size(); store++) begin
      if (core.rob[store].op.kind != KIND_STORE || !core.rob[store].issued ||
          core.rob[store].issue_cycle != now - 3)
        continue;
      store_serial = mdp_find(core.rob[store].rob_id);
      if (store_serial < 0) continue;
      candidates.delete();
      ranks.delete();
      certain = 1'b1;
      for (int load = store + 1; load < core.rob.size(); load++) begin
        if (core.rob[load].op.kind != KIND_LOAD || !core.rob[load].issued) continue;
        if (core.rob[load].issue_cycle == now - 4 &&
            mdp_offset_overlap(core.rob[store].op, core.rob[load].op))
          rank = 2 * core.rob[load].issue_pipe;
        else if (core.rob[load].issue_cycle == now - 3 &&
                 core.overlapping(core.rob[store].op, core.rob[load].op))
          rank = 2 * core.rob[load].issue_pipe + 1;
        else continue;
        serial = mdp_find(core.rob[load].rob_id);
        if (serial < 0) continue;

        // A tied load is parked at issue, so it has no pass and does not train
        if (mdp_records[serial].tied && !mdp_records[serial].fuzzy) continue;
        if (mdp_records[serial].fuzzy || !mdp_records[serial].tie_known) certain = 1'b0;
        candidates.push_back(serial);
        ranks.push_back(rank);
      end
      if (candidates.size() == 0) continue;
      mdp_pipe_trainings++;
      if (!certain) begin
        foreach (candidates[i]) mdp_join(now, candidates[i], store_serial, 1'b0);
        continue;
      end
      best_rank = 0;
      foreach (ranks[i]) if (ranks[i] < ranks[best_rank]) best_rank = i;
      mdp_join(now, candidates[best_rank], store_serial, 1'b1);
    end
  endfunction

  // Check a directed load leaving the window, committed or discarded by a flush
  function automatic void mdp_retire(int serial, bit discarded);
    mdp_record_t record;
    record = mdp_records[serial];
    if (record.is_store || record.producer < 0 || record.fuzzy || !record.tie_known) return;
    if (record.tied || (discarded && !record.named)) return;

    // An untied load that completed before its store's address issued must be flushed
    mdp_untied_pairs++;
    if (!record.expect_flush) return;
    mdp_expected_flushes++;
    if (!record.named)
      env.error($sformatf(
                "load prog %0d was not tied by the predictor, completed before its store's address, and no ordering flush named it",
                record.prog_index
                ));
  endfunction

  // Follow a live load or store: the issue cycles of a store, the writeback of a directed load
  function automatic void mdp_follow(int serial, int slot);
    longint earliest;
    int store;
    if (mdp_records[serial].is_store) begin
      if (core.rob[slot].issued) mdp_records[serial].address_cycle = core.rob[slot].issue_cycle;
      if (core.rob[slot].data_issued) mdp_records[serial].data_cycle = core.rob[slot].data_cycle;
      return;
    end
    if (!core.rob[slot].done || mdp_records[serial].done_seen) return;
    mdp_records[serial].done_seen = 1'b1;

    // Did the load write back before its store's address issued
    store = mdp_records[serial].producer;
    if (store >= 0 && mdp_records.exists(store) &&
        (mdp_records[store].address_cycle < 0 ||
         mdp_records[store].address_cycle > core.rob[slot].done_cycle))
      mdp_records[serial].expect_flush = 1'b1;

    // A parked load replays only in the cycle after its store's third address cycle and its data
    store = mdp_records[serial].tied_store;
    if (!mdp_records[serial].tied || mdp_records[serial].fuzzy || !mdp_records.exists(store))
      return;
    if (mdp_records[store].address_cycle < 0 || mdp_records[store].data_cycle < 0) begin
      env.error($sformatf("tied %s wrote back before its store issued address and data",
                          core.describe(slot)));
      return;
    end
    earliest = mdp_records[store].address_cycle + 2;
    if (mdp_records[store].data_cycle > earliest) earliest = mdp_records[store].data_cycle;
    if (core.rob[slot].issue_cycle <= earliest - 2 && core.rob[slot].done_cycle < earliest + 5)
      env.error($sformatf(
                "tied %s issued in cycle %0d wrote back in cycle %0d, its store had address and data in %0d",
                core.describe(slot),
                core.rob[slot].issue_cycle,
                core.rob[slot].done_cycle,
                earliest
                ));
  endfunction

  // Follow the predictor's inputs and outputs cycle by cycle
  always @(posedge clk) begin
    longint now;
    int slot;
    int interval;
    if (mdp_active()) begin
      now = core.cycle;
      if (rst) begin
        if (!mdp_in_reset) mdp_clear_tables();
        mdp_in_reset = 1'b1;
        mdp_records.delete();
        mdp_window(now - 5, now + 5);
        mdp_next_clear = now + longint'(CTRL_MDP_CLEAR_RESET) * 1024;
        mdp_recent_trainings.delete();
        mdp_recent_training_pcs.delete();
      end else begin
        mdp_in_reset = 1'b0;

        // Clears by a write to lsuctrl and by the interval
        if (csr_valid && csr_write && csr_addr == CSR_LSU_CTRL) begin
          mdp_clear_tables();
          interval = int'(csr_wdata[CTRL_MDP_CLEAR_LSB+:CTRL_MDP_CLEAR_WIDTH]);
          mdp_next_clear = interval == 0 ? 0 : now + 1 + longint'(interval) * 1024;
          mdp_window(now - 2, now + 1);
        end else if (mdp_next_clear > 0 && now >= mdp_next_clear) begin
          mdp_clear_tables();
          mdp_periodic_clears++;
          interval = int'(core.ctrl_value[CTRL_MDP_CLEAR_LSB+:CTRL_MDP_CLEAR_WIDTH]);
          mdp_window(now - 5, now + 5);
          mdp_next_clear = interval == 0 ? 0 : now + longint'(interval) * 1024;
        end
        while (mdp_recent_trainings.size() > 0 && mdp_recent_trainings[0] < now - 12) begin
          void'(mdp_recent_trainings.pop_front());
          void'(mdp_recent_training_pcs.pop_front());
          void'(mdp_recent_training_pcs.pop_front());
        end

        mdp_dispatch(now);
        foreach (mdp_records[s])
        if (mdp_records[s].dispatch_cycle == now && mdp_records[s].fuzzy) mdp_fuzzy_cycle[now] = 1'b1;
        if (flush_valid) mdp_last_flush = now;
        mdp_decide_ties(now);
        if (flush_req_valid && !flush_req_younger_only) mdp_train(now);
        mdp_pipe_train(now);

        // A store completes in its fourth cycle whatever the predictor holds
        if (st_done_valid) begin
          slot = core.find_rob(st_done_rob_id);
          if (slot >= 0 && core.rob[slot].op.kind == KIND_STORE) begin
            mdp_store_checks++;
            if (now != core.rob[slot].issue_cycle + 3)
              env.error($sformatf("%s completed in cycle %0d, its address issued in %0d",
                                  core.describe(slot), now, core.rob[slot].issue_cycle));
          end
        end

        // Follow every load and store to its commit or discard
        // Keep records that have left for a while, because a load names its store's
        foreach (mdp_records[s]) begin
          if (mdp_records[s].gone) begin
            if (mdp_records[s].dispatch_cycle < now - 3000) mdp_records.delete(s);
            continue;
          end
          slot = core.find_rob(mdp_records[s].rob_id);
          if (slot >= 0 && core.rob[slot].prog_index == mdp_records[s].prog_index) mdp_follow(s, slot);
          else begin
            mdp_retire(s, flush_valid);
            mdp_records[s].gone = 1'b1;
          end
        end
      end
    end
  end

  function automatic void mdp_summary();
    if (!mdp_active()) return;
    $display(
        "mdp model: %0d cycles compared, %0d skipped near clears, trainings or flushes; %0d tied loads, %0d waits counted",
        mdp_cycles_compared, mdp_cycles_skipped, mdp_tied_loads, mdp_waits_matched);
    $display(
        "mdp model: %0d untied directed loads, %0d of them ran ahead of their store, %0d ordering flushes, %0d in-pipe trainings, %0d clears (%0d periodic), %0d store completions timed",
        mdp_untied_pairs, mdp_expected_flushes, mdp_seen_flushes, mdp_pipe_trainings, mdp_clears,
        mdp_periodic_clears, mdp_store_checks);
    if (mdp_cycles_compared < 20)
      env.error("fewer than 20 dispatch cycles compared with the predictor model");
    if (env.knobs.test != "mdp_directed") return;
    $display("mdp model: %0d compared loads of a trained set left untied, %0d tied through a set joined after a clear from a store dispatched before it",
             mdp_known_untied, mdp_stale_ties);

    // The two-pair and clear cases have checks of their own
    if (env.workload.mdp_case == "pairs") begin
      if (mdp_tied_loads < env.knobs.rounds / 2)
        env.error("fewer loads tied than half the rounds, so pair A was not trained");
      if (mdp_known_untied < env.knobs.rounds / 2)
        env.error("fewer loads of a trained set left untied than half the rounds, so pair B was not trained or never compared");
      return;
    end
    if (env.workload.mdp_case == "clear_wait") begin
      if (mdp_periodic_clears == 0) env.error("no periodic clear");
      if (mdp_stale_ties == 0)
        env.error("no load tied through a set joined after a clear from a store dispatched before it was compared");
      return;
    end

    // Each directed case must reach its outcome
    if (core.ctrl_value[CTRL_MDP_ENABLE_BIT] && mdp_tied_loads < env.knobs.rounds / 2)
      env.error("fewer loads tied than half the rounds, so the scenario was not exercised");
    if (!core.ctrl_value[CTRL_MDP_ENABLE_BIT] && mdp_expected_flushes < env.knobs.rounds / 2)
      env.error("fewer flushes with the predictor off than half the rounds");
    if (core.ctrl_value[CTRL_MDP_ENABLE_BIT] && mdp_expected_flushes == 0)
      env.error("no untied load ran ahead of its store, so no training was exercised");
    if (env.workload.mdp_interval > 0 && mdp_periodic_clears < 3)
      env.error($sformatf("only %0d periodic clears", mdp_periodic_clears));
    if (env.workload.mdp_interval > 0 && mdp_expected_flushes < mdp_periodic_clears)
      env.error($sformatf("%0d flushes of untied loads for %0d periodic clears",
                          mdp_expected_flushes, mdp_periodic_clears));
    if (env.workload.mdp_write_round >= 0 && mdp_expected_flushes < 2)
      env.error("no untied load flushed again after the lsuctrl write");
  endfunction

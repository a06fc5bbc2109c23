// Single-hart monitors: device accesses, quiet lines, predictor events and snoop filters

  import flg_tb_mem_pkg::*;

  int device_reads;
  int device_writes;
  int io_reads;
  int io_writes;
  int device_reads_of[int];
  int expected_store_errors;
  int quiet_requests;
  int io_busy_rob_id;
  longint mdp_waits;
  longint mdp_waits_phase[3];
  longint mdp_waits_after_clear;
  longint split_events;
  longint uncached_events;
  longint snoops_seen;
  longint snoops_to_loads;
  longint window_mdp_waits;
  int once_gets[logic [PA_WIDTH-1:0]];
  longint race_snoops_at_write;
  longint race_snoops_at_free;
  longint race_snoops_at_flush;
  longint race_snoops_to_loads;
  longint race_stores_at_write;
  longint race_stores_at_free;
  longint race_stores_to_loads;
  longint sb_full_searches;
  longint sb_snoops_held;
  longint sb_snoops_other;
  longint sb_snoops_covered;
  longint bank_searches[3];
  longint bank_changes[3];
  longint bank_lookup_changes[3];
  longint bank_skipped_changes[3];
  logic [2:0][LINE_ADDR_WIDTH-1:0] bank_operand_q;
  logic [2:0][LINE_ADDR_WIDTH-1:0] bank_lookup_q;
  bit bank_operand_known;

  // Loads that an older store resolving at the same page offset in another page meets in WB
  typedef struct {
    logic [ROB_ID_WIDTH-1:0] rob_id;
    int prog_index;
    longint issue_cycle;
  } offset_meet_t;

  offset_meet_t offset_meets[$];
  longint offset_wb_meets;
  longint offset_replays;
  longint offset_near_meets;

  // Page offsets of two accesses share a byte
  function automatic bit same_offset_bytes(prog_op_t first, prog_op_t second);
    logic [12:0] first_offset;
    logic [12:0] second_offset;
    first_offset  = {1'b0, first.va[11:0]};
    second_offset = {1'b0, second.va[11:0]};
    return first_offset < second_offset + 13'(size_bytes(second.size)) &&
        second_offset < first_offset + 13'(size_bytes(first.size));
  endfunction

  // A store address issued in cycle s resolves in s+2, when a load the core issued in s-1 is in
  // its WB stage. Note each such younger load whose bytes meet the store's at the page offset
  // only, and loads one or two cycles either side of that.
  function automatic void follow_page_offsets(longint now);
    access_result_t store_pa;
    access_result_t load_pa;
    longint distance;
    for (int store = 0; store < core.rob.size(); store++) begin
      if (core.rob[store].op.kind != KIND_STORE || !core.rob[store].issued ||
          core.rob[store].issue_cycle != now - 2)
        continue;
      store_pa = env.reference.check(core.rob[store].op.va, core.rob[store].op.size, 1'b1);
      for (int load = store + 1; load < core.rob.size(); load++) begin
        if (core.rob[load].op.kind != KIND_LOAD || !core.rob[load].issued) continue;
        if (!same_offset_bytes(core.rob[store].op, core.rob[load].op)) continue;
        load_pa = env.reference.check(core.rob[load].op.va, core.rob[load].op.size, 1'b0);
        if (load_pa.pa[PA_WIDTH-1:12] == store_pa.pa[PA_WIDTH-1:12]) continue;
        distance = core.rob[load].issue_cycle - (now - 3);
        if (distance >= -2 && distance <= 2) offset_near_meets++;
        if (distance != 0) continue;
        offset_wb_meets++;
        offset_meets.push_back('{
            rob_id: core.rob[load].rob_id,
            prog_index: core.rob[load].prog_index,
            issue_cycle: core.rob[load].issue_cycle
        });
      end
    end

    // A met load replays, so it never writes back in t+4
    for (int i = offset_meets.size() - 1; i >= 0; i--) begin
      int slot;
      slot = core.find_rob(offset_meets[i].rob_id);
      if (slot < 0 || core.rob[slot].prog_index != offset_meets[i].prog_index) begin
        offset_meets.delete(i);
        continue;
      end
      if (!core.rob[slot].done) continue;
      if (core.rob[slot].done_cycle == offset_meets[i].issue_cycle + 4)
        env.error($sformatf("%s wrote back in t+4, though an older store resolved at its page offset in its WB stage",
                            core.describe(slot)));
      else offset_replays++;
      offset_meets.delete(i);
    end
  endfunction

  function automatic logic [PA_WIDTH-1:0] line_of(logic [PA_WIDTH-1:0] pa);
    return {pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lane_mask(logic [PA_WIDTH-1:0] pa, int bytes);
    return BEAT_BYTES'(((1 << bytes) - 1) << pa[4:0]);
  endfunction

  // An uncached read must belong to the oldest operation, a load of that address that
  // has never read the device before
  function automatic void check_device_read();
    access_result_t expected;
    int prog_index;
    device_reads++;
    if (core.rob.size() == 0 || core.rob[0].op.csr_group != 0 ||
        core.rob[0].op.kind != KIND_LOAD || !core.rob[0].issued) begin
      env.error($sformatf("uncached read of %h while the oldest operation is not an issued load",
                          creq_addr));
      return;
    end
    prog_index = core.rob[0].prog_index;
    expected = env.reference.check(core.rob[0].op.va, core.rob[0].op.size, 1'b0);
    if ((expected.fault && !env.reference.in_error_range(expected.pa)) ||
        !pma_uncached(expected.pa) || creq_addr != expected.pa ||
        creq_mask != lane_mask(expected.pa, size_bytes(core.rob[0].op.size))) begin
      env.error($sformatf("uncached read of %h mask %h while the oldest is %s at pa %h",
                          creq_addr, creq_mask, core.describe(0), expected.pa));
    end
    if (core.uncached_stores.size() > 0)
      env.error($sformatf("uncached read of %h ahead of %0d older uncached stores", creq_addr,
                          core.uncached_stores.size()));
    if (device_reads_of.exists(prog_index)) begin
      env.error($sformatf("second device read for %s", core.describe(0)));
      device_reads_of[prog_index]++;
    end else device_reads_of[prog_index] = 1;
    io_busy_rob_id = int'(core.rob[0].rob_id);
    io_reads += pma_class(creq_addr) == PMA_IO;
  endfunction

  // An uncached write must be the next committed uncached store, in program order
  function automatic void check_device_write();
    uncached_store_t store;
    logic [BEAT_BYTES-1:0] mask;
    device_writes++;
    if (core.uncached_stores.size() == 0) begin
      env.error($sformatf("uncached write of %h with no committed uncached store waiting",
                          creq_addr));
      return;
    end
    store = core.uncached_stores.pop_front();
    mask  = lane_mask(store.pa, store.bytes);
    if (creq_addr != store.pa || creq_mask != mask)
      env.error($sformatf("uncached write of %h mask %h, expected %h mask %h (program op %0d)",
                          creq_addr, creq_mask, store.pa, mask, store.prog_index));
    for (int b = 0; b < store.bytes; b++) begin
      if (creq_data[8*(int'(store.pa[4:0])+b)+:8] != store.data[8*b+:8]) begin
        env.error($sformatf("uncached write of %h carries %h, expected %h in its lanes", creq_addr,
                            creq_data, store.data));
        break;
      end
    end
    expected_store_errors += store.error;
    io_writes += pma_class(creq_addr) == PMA_IO;
  endfunction

  // Does an issued, uncommitted load read this line
  function automatic bit load_in_flight(logic [PA_WIDTH-1:0] line);
    access_result_t expected;
    foreach (core.rob[i]) begin
      if (core.rob[i].op.csr_group != 0 || core.rob[i].op.kind != KIND_LOAD || !core.rob[i].issued)
        continue;
      expected = env.reference.check(core.rob[i].op.va, core.rob[i].op.size, 1'b0);
      if (expected.fault) continue;
      if (line_of(expected.pa) == line) return 1'b1;
      if (expected.split && line_of(expected.second_pa) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Does any uncommitted load, issued or not, read the line
  function automatic bit load_in_rob(logic [PA_WIDTH-1:0] line);
    access_result_t expected;
    foreach (core.rob[i]) begin
      if (core.rob[i].op.csr_group != 0 || core.rob[i].op.kind != KIND_LOAD) continue;
      expected = env.reference.check(core.rob[i].op.va, core.rob[i].op.size, 1'b0);
      if (expected.fault) continue;
      if (line_of(expected.pa) == line) return 1'b1;
      if (expected.split && line_of(expected.second_pa) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tag of a line in the store buffer's filter: line-address bit i folds onto tag bit i mod 12,
  // for i below 24
  function automatic logic [11:0] sb_filter_tag(logic [PA_WIDTH-1:0] pa);
    logic [11:0] folded;
    folded = '0;
    for (int i = 0; i < 24; i++) folded[i%12] ^= pa[LINE_OFFSET_WIDTH+i];
    return folded;
  endfunction

  // Can the filter search for a line that no store writes: only when a stored line has its tag,
  // because the store buffer holds no other line
  function automatic bit sb_filter_covers(logic [PA_WIDTH-1:0] pa);
    foreach (env.workload.held_lines[i])
    if (sb_filter_tag(env.workload.held_lines[i]) == sb_filter_tag(pa)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit held_line(logic [PA_WIDTH-1:0] pa);
    foreach (env.workload.held_lines[i]) if (env.workload.held_lines[i] == line_of(pa)) return 1'b1;
    return 1'b0;
  endfunction

  // Pick a workload line for the agent, one that no load in the ROB reads if the knob asks for it
  function automatic bit pick_agent_line(output logic [PA_WIDTH-1:0] line);
    if (env.workload.held_lines.size() > 0 && chance(env.workload.sb_held_pct)) begin
      line = env.workload.held_lines[$urandom_range(env.workload.held_lines.size() - 1)];
      return 1'b1;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      line = env.workload.filter_lines[$urandom_range(env.workload.filter_lines.size() - 1)];
      if (env.workload.snoop_idle_lines == 0 || !load_in_rob(line_of(line))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Does an issued, uncommitted load read the line of this store address
  function automatic bit store_meets_load(logic [VA_WIDTH-1:0] va);
    access_result_t expected;
    expected = env.reference.check(va, SIZE_BYTE, 1'b1);
    return !expected.fault && load_in_flight(line_of(expected.pa));
  endfunction

  // Invalidation window: the older and younger load of one round, the invalidation of their
  // line and what the block did about them, in core cycles (-1 until seen)
  int inval_older_index;
  int inval_last_index;
  logic [ROB_ID_WIDTH-1:0] inval_older_id;
  logic [ROB_ID_WIDTH-1:0] inval_younger_id;
  logic [PA_WIDTH-1:0] inval_line;
  bit inval_younger_seen;
  bit inval_marked;
  longint inval_older_done;
  longint inval_younger_done;
  longint inval_asked;
  longint inval_accepted;
  longint inval_answered;
  longint inval_younger_flush;
  longint inval_older_flush;
  int inval_rounds;
  int inval_after_both;
  int inval_before_older;
  int inval_other;

  // Open a round at the dispatch of its older load
  function automatic void open_inval_round();
    access_result_t expected;
    foreach (core.rob[i]) begin
      if (core.rob[i].op.check_kind != CHECK_INVAL_OLDER || core.rob[i].prog_index <= inval_last_index)
        continue;
      inval_older_index = core.rob[i].prog_index;
      inval_older_id = core.rob[i].rob_id;
      expected = env.reference.check(core.rob[i].op.va, SIZE_BYTE, 1'b0);
      inval_line = line_of(expected.pa);
      inval_younger_seen = 1'b0;
      inval_marked = 1'b0;
      inval_older_done = -1;
      inval_younger_done = -1;
      inval_asked = -1;
      inval_accepted = -1;
      inval_answered = -1;
      inval_younger_flush = -1;
      inval_older_flush = -1;
      return;
    end
  endfunction

  // Judge a round once its older load has committed
  function automatic void close_inval_round();
    inval_last_index = inval_older_index;
    inval_older_index = -1;
    inval_rounds++;
    if (inval_accepted < 0 || inval_younger_done < 0) begin
      inval_other++;
      return;
    end

    // Both loads had written back, so both are marked and nothing older exposes them
    if (inval_accepted > inval_older_done && inval_accepted > inval_younger_done) begin
      inval_after_both++;
      if (!inval_marked)
        env.error($sformatf("the invalidation of %h in cycle %0d marked no load", inval_line,
                            inval_accepted));
      if (inval_younger_flush >= 0 || inval_older_flush >= 0)
        env.error($sformatf(
                  "a load of %h was flushed although its line was invalidated in cycle %0d, after both loads wrote back (%0d and %0d)",
                  inval_line,
                  inval_accepted,
                  inval_older_done,
                  inval_younger_done
                  ));
      return;
    end

    // The younger load was marked before the older one completed, so that completion must flush it
    if (inval_younger_done < inval_accepted && inval_answered >= 0 &&
        inval_answered + 3 <= inval_older_done) begin
      inval_before_older++;
      if (!inval_marked)
        env.error($sformatf("the invalidation of %h in cycle %0d marked no load", inval_line,
                            inval_accepted));
      if (inval_younger_flush < 0 || inval_younger_flush > inval_older_done)
        env.error($sformatf(
                  "the younger load of %h, marked by the invalidation answered in cycle %0d, got no flush request by the older load's writeback in cycle %0d",
                  inval_line,
                  inval_answered,
                  inval_older_done
                  ));
      return;
    end
    inval_other++;
  endfunction

  // Follow one round, and ask for the invalidation a swept number of cycles after the younger
  // load writes back
  function automatic void follow_inval_window();
    int older;
    int younger;
    longint now;
    now = core.cycle;
    if (inval_older_index < 0) open_inval_round();
    if (inval_older_index < 0) return;

    older = core.find_rob(inval_older_id);
    if (older >= 0 && core.rob[older].prog_index != inval_older_index) older = -1;
    if (older >= 0 && core.rob[older].done && inval_older_done < 0)
      inval_older_done = core.rob[older].done_cycle;
    foreach (core.rob[i]) begin
      if (core.rob[i].prog_index != inval_older_index + 1 || inval_younger_flush >= 0) continue;
      inval_younger_id = core.rob[i].rob_id;
      inval_younger_seen = 1'b1;
      if (core.rob[i].done && inval_younger_done < 0) inval_younger_done = core.rob[i].done_cycle;
    end

    if (inval_asked < 0 && inval_younger_done >= 0 &&
        now >= inval_younger_done + longint'(inval_rounds % 16)) begin
      l2.agent_request(inval_line[PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b1);
      inval_asked = now;
    end
    if (snp_valid && snp_ready && snp_opcode == SNOOP_INVALIDATE && inval_asked >= 0 &&
        inval_accepted < 0 && line_of(snp_addr) == inval_line)
      inval_accepted = now;
    if (srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat &&
        inval_accepted >= 0 && inval_answered < 0 && line_of(srsp_addr) == inval_line)
      inval_answered = now;
    if (evt_lq_mark && inval_accepted >= 0) inval_marked = 1'b1;
    if (flush_req_valid && !flush_req_younger_only) begin
      if (inval_younger_seen && flush_req_rob_id == inval_younger_id && inval_younger_flush < 0)
        inval_younger_flush = now;
      if (flush_req_rob_id == inval_older_id && older >= 0 && inval_older_flush < 0)
        inval_older_flush = now;
    end
    if (older < 0) close_inval_round();
  endfunction

  always @(posedge clk) begin
    int slot;
    logic [PA_WIDTH-1:0] agent_line;
    if (rst) begin
      io_busy_rob_id = -1;
      inval_older_index = -1;
      inval_last_index = -1;
    end else if (env != null) begin
      env.cycle = cycle;
      mdp_waits += longint'(evt_mdp_wait);
      if (env.knobs.test == "mdp_clear") begin
        mdp_waits_phase[core.ctrl_program_writes.size()] += longint'(evt_mdp_wait);
        if (core.clear_window && cycle > 0) mdp_waits_after_clear += longint'(evt_mdp_wait);
      end
      if (core.window_open) window_mdp_waits += longint'(evt_mdp_wait);
      if (env.knobs.test == "inval_window") follow_inval_window();
      if (env.knobs.test == "page_copy") follow_page_offsets(cycle);
      uncached_events += longint'(evt_uncached);

      // Device accesses and lines that must see no request
      if (creq_valid && creq_ready) begin
        if (creq_opcode == REQ_UNCACHED_READ) check_device_read();
        if (creq_opcode == REQ_UNCACHED_WRITE) check_device_write();
        if (creq_opcode inside {REQ_GET_S, REQ_GET_M}) begin
          foreach (env.workload.once_lines[i])
          if (env.workload.once_lines[i] == creq_addr) once_gets[creq_addr]++;
          foreach (env.workload.quiet_lines[i]) begin
            if (line_of(env.workload.quiet_lines[i]) == creq_addr) begin
              quiet_requests++;
              env.error($sformatf("Get for line %h, which only faulting accesses name",
                                  creq_addr));
            end
          end
        end
      end

      // An I/O load keeps nonspec_busy high from its request to its writeback
      if (io_busy_rob_id >= 0) begin
        slot = core.find_rob(ROB_ID_WIDTH'(io_busy_rob_id));
        if (slot < 0 || core.rob[slot].done) io_busy_rob_id = -1;
        else if (!nonspec_busy && !(creq_valid && creq_ready))
          env.error($sformatf("nonspec_busy low while %s waits for the device", core.describe(slot
                    )));
      end

      // Take the workload's lines, held or dropped, from the hart at the agent rate
      if (env.workload.filter_agent != 0 && env.workload.filter_lines.size() > 0 &&
          int'($urandom_range(999)) < env.knobs.agent_rate && pick_agent_line(agent_line))
        l2.agent_request(agent_line[PA_WIDTH-1:LINE_OFFSET_WIDTH], chance(50));

      if (snp_valid && snp_ready && env.workload.filter_agent != 0) begin
        snoops_seen++;
        snoops_to_loads += load_in_flight(line_of(snp_addr));
        if (held_line(snp_addr)) sb_snoops_held++;
        else begin
          sb_snoops_other++;
          sb_snoops_covered += sb_filter_covers(snp_addr);
        end
      end
      sb_full_searches += longint'(evt_sb_full_search);

      // Snoops and store addresses in the cycles that LQ entries are written and freed
      if (env.workload.filter_race != 0) begin
        if (snp_valid && snp_ready && load_in_flight(line_of(snp_addr))) begin
          race_snoops_to_loads++;
          race_snoops_at_write += dispatch_valid != 0;
          race_snoops_at_free += commit_lq_count != 0;
          race_snoops_at_flush += flush_valid;
        end
        if (sta_issue_valid && sta_issue_ready && store_meets_load(sta_issue_base + sext_offset(
                sta_issue_offset
            ))) begin
          race_stores_to_loads++;
          race_stores_at_write += dispatch_valid != 0;
          race_stores_at_free += commit_lq_count != 0;
        end
      end
    end

    // Count the registered split event against the reset of the cycle before
    if (!reset_before) split_events += longint'(evt_split);
  end

  // Count each comparator bank's full searches and the cycles in which its lookup operand changes
  // Banks 0 and 1 are the LQ's loss and store-address lookups, bank 2 the store buffer's loss
  // lookup. The lookup line is what the comparators would see without the filter's hold.
  always @(posedge clk) begin
    logic [2:0] bank_pass;
    logic [2:0][LINE_ADDR_WIDTH-1:0] bank_operand;
    logic [2:0][LINE_ADDR_WIDTH-1:0] bank_lookup;
    bank_pass = {dut.u_sq.u_sb.lost_search, dut.u_lq.u_ordering.filter_search};
    bank_operand = {dut.u_sq.u_sb.lost_lookup, dut.u_lq.u_ordering.filter_operand};
    bank_lookup = {dut.u_sq.u_sb.coh.lost_line, dut.u_lq.u_ordering.filter_query_line};
    if (rst) bank_operand_known = 1'b0;
    else begin
      for (int bank = 0; bank < 3; bank++) begin
        bank_searches[bank] += longint'(bank_pass[bank]);
        if (bank_operand_known && bank_lookup[bank] != bank_lookup_q[bank])
          bank_lookup_changes[bank]++;
        if (bank_operand_known && bank_operand[bank] != bank_operand_q[bank]) begin
          bank_changes[bank]++;
          if (!bank_pass[bank]) begin
            bank_skipped_changes[bank]++;
            if (env != null && bank_skipped_changes[bank] <= 4)
              env.error($sformatf("comparator bank %0d changed its lookup operand in a cycle whose lookup the filter skipped",
                                  bank));
          end
        end
      end
      bank_operand_known = 1'b1;
    end
    bank_operand_q = bank_operand;
    bank_lookup_q  = bank_lookup;
  end

  function automatic string per_thousand(longint count, longint loads);
    return loads > 0 ? $sformatf("%0.1f", 1000.0 * real'(count) / real'(loads)) : "not measured";
  endfunction

  function automatic void print_singlehart_figures();
    string bank_prefix;
    string test;
    string predictor;
    longint end_cycle;
    longint phase_start;
    longint phase_end;
    int periods;
    int requests;
    test = env.knobs.test;
    $display("events: %0d split accesses, %0d uncached requests, %0d loads tied by the predictor",
             split_events, uncached_events, mdp_waits);
    if (test == "inval_window") begin
      $display(
          "invalidations: %0d rounds, %0d after both loads wrote back, %0d before the older load wrote back, %0d at other times",
          inval_rounds, inval_after_both, inval_before_older, inval_other);
      if (inval_rounds != env.knobs.rounds)
        env.error($sformatf("%0d of %0d rounds were judged", inval_rounds, env.knobs.rounds));
      if (inval_after_both < 4 || inval_before_older < 2)
        env.error("too few invalidations fell in either window, so the scenario was not exercised");
    end
    if (device_reads + device_writes > 0 || core.uncached_stores.size() > 0)
      $display("device: %0d reads, %0d writes, %0d uncached stores never sent, %0d store errors of %0d expected",
               device_reads, device_writes, core.uncached_stores.size(), store_errors,
               expected_store_errors);
    if (core.uncached_stores.size() > 0)
      env.error($sformatf("%0d committed uncached stores never reached the device",
                          core.uncached_stores.size()));

    // The L2 model's own count of I/O accesses must agree with the requests seen here
    if (l2.device_reads != io_reads || l2.device_writes != io_writes)
      env.error($sformatf("the L2 performed %0d I/O reads and %0d I/O writes, %0d and %0d were sent",
                          l2.device_reads, l2.device_writes, io_reads, io_writes));
    if (test == "io_mix") begin
      if (device_reads == 0 || device_writes == 0)
        env.error("no uncached read or write reached the device, so the scenario was not exercised");
      if (store_errors != longint'(expected_store_errors) + l2.put_errors_sent + l2.getm_errors_sent -
          atomic_getm_errors)
        env.error($sformatf(
                  "%0d store errors signalled, %0d uncached stores, %0d PutMs and %0d store GetMs met an error",
                  store_errors,
                  expected_store_errors,
                  l2.put_errors_sent,
                  longint'(l2.getm_errors_sent) - atomic_getm_errors
                  ));
      if (env.workload.io_errors != 0 && expected_store_errors == 0)
        env.error("no uncached store met an error, so the scenario was not exercised");
    end

    // Dependence predictor figures behind a slow store producer
    if (test inside {"slow_producer", "mdp_producer"}) begin
      predictor = core.ctrl_value[CTRL_MDP_ENABLE_BIT] ? "on" : "off";
      $display("TARGET replays per load behind a slow store producer, predictor %s: %s (no target)",
               predictor, per_load(window_replays, window_loads));
      $display(
          "TARGET ordering flushes per 1,000 loads behind a slow store producer, predictor %s: %s (no target)",
          predictor, per_thousand(core.window_ordering_requests, core.window_loads_committed));
      $display("mdp: %0d loads tied to a store in the timed part", window_mdp_waits);

      // No load is tied with the predictor off, and a trained loop ties its loads. The loads of
      // slow_producer meet their store's address in the pipe and replay there, which trains the
      // predictor as an ordering flush does.
      if (!core.ctrl_value[CTRL_MDP_ENABLE_BIT] && mdp_waits != 0)
        env.error($sformatf("%0d loads tied with MDP_EN clear", mdp_waits));
      if (core.ctrl_value[CTRL_MDP_ENABLE_BIT] && window_mdp_waits == 0)
        env.error("no load of the trained loop was tied to its store");
    end

    // Replays of loads that the WB-stage match meets at a page offset in another page
    if (test == "page_copy") begin
      $display(
          "TARGET replays per load from the early store match at equal page offsets in other pages: %s (%0d of %0d loads, no target)",
          per_load(offset_replays, loads_completed), offset_replays, loads_completed);
      $display("page offsets: %0d loads met in WB, %0d within two cycles of it",
               offset_wb_meets, offset_near_meets);
      if (offset_near_meets == 0)
        env.error("no load met an older store at its page offset in another page, so the scenario was not exercised");

      // Hold the early match to at most 2% of loads
      if (loads_completed == 0) env.error("no load completed, so replays per load were not measured");
      else if (offset_replays * 100 > loads_completed * 2)
        env.error($sformatf(
                  "%0d replays from the early store match at equal page offsets in other pages for %0d loads, more than 2%%",
                  offset_replays,
                  loads_completed
                  ));
    end

    // Predictor clears: by a write to lsuctrl, then every 1,024 cycles
    if (test == "mdp_clear") begin
      end_cycle = core.cycle;
      $display("mdp: loads tied per phase %0d, %0d, %0d; %0d tied after a write before retraining",
               mdp_waits_phase[0], mdp_waits_phase[1], mdp_waits_phase[2], mdp_waits_after_clear);
      if (core.ctrl_program_writes.size() != 2)
        env.error("the lsuctrl writes of the program did not both run");
      else begin
        phase_start = core.ctrl_program_writes[0];
        phase_end = core.ctrl_program_writes[1];
        requests = core.count_between(core.ordering_cycles, 0, phase_start);
        $display("mdp: phase 1 %0d ordering flushes, %0d in its second half", requests,
                 core.count_between(core.ordering_cycles, phase_start / 2, phase_start));
        if (mdp_waits_phase[0] == 0) env.error("no load waited for the predictor after training");
        if (core.count_between(core.ordering_cycles, phase_start / 2, phase_start) > 1)
          env.error("ordering flushes went on after the predictor was trained");
        requests = core.count_between(core.ordering_cycles, phase_start, phase_end);
        $display("mdp: phase 2 %0d ordering flushes after the write", requests);
        if (requests == 0)
          env.error("no ordering flush after the lsuctrl write, so the predictor was not cleared");
        if (mdp_waits_after_clear != 0)
          env.error("loads waited for the predictor between the lsuctrl write and retraining");
        requests = core.count_between(core.ordering_cycles, phase_end, end_cycle);
        periods = int'((end_cycle - phase_end) / 1024);
        $display("mdp: phase 3 %0d ordering flushes over %0d clear periods", requests, periods);
        if (periods < 3) env.error("the periodic phase was shorter than three clear periods");
        else if (requests < periods - 1)
          env.error("fewer retraining flushes than periodic clears");
      end
    end

    mdp_summary();

    // Each line of the split alias rounds is fetched once, by its first load or the split load
    if (env.workload.once_lines.size() > 0) begin
      int twice;
      int never;
      twice = 0;
      never = 0;
      foreach (env.workload.once_lines[i]) begin
        if (!once_gets.exists(env.workload.once_lines[i])) never++;
        else if (once_gets[env.workload.once_lines[i]] > 1) begin
          twice++;
          if (twice <= 4)
            env.error($sformatf("line %h was requested %0d times, once expected",
                                env.workload.once_lines[i], once_gets[env.workload.once_lines[i]]));
        end
      end
      $display("split alias: %0d lines, %0d requested more than once, %0d never requested",
               env.workload.once_lines.size(), twice, never);
      if (never > 0) env.error($sformatf("%0d lines of the rounds were never requested", never));
    end

    if (env.workload.filter_agent != 0) begin
      $display(
          "TARGET full LQ searches per snoop, agent over held and dropped lines: %s (target at most 0.25)",
          per_load(full_searches, snoops));
      $display("snoops: %0d accepted, %0d (%s) to a line that an issued load in flight reads",
               snoops_seen, snoops_to_loads, per_load(snoops_to_loads, snoops_seen));
      if (snoops_seen < 100) env.error("fewer than 100 snoops, so the scenario was not exercised");

      // A snoop to a line that a load in flight reads cannot skip the search
      if (snoops_to_loads != 0 && full_searches == 0)
        env.error($sformatf("%0d snoops reached lines of loads in flight and no full LQ search was counted",
                            snoops_to_loads));
      if (env.workload.snoop_limit != 0 && full_searches * 4 > snoops)
        env.error($sformatf("%0d full LQ searches for %0d snoops, more than the 25%% target",
                            full_searches, snoops));
    end

    // The store buffer searches for a snoop to a line that no store writes only when a stored
    // line has the same tag
    if (env.workload.filter_agent != 0 && env.workload.held_lines.size() > 0) begin
      $display(
          "TARGET full SB searches per snoop, stores to %0d lines: %s, bound %s from the filter's tags (no target)",
          env.workload.held_lines.size(), per_load(sb_full_searches, snoops_seen),
          per_load(sb_snoops_held + sb_snoops_covered, snoops_seen));
      $display("sb filter: %0d full searches, %0d snoops to stored lines, %0d to other lines of which %0d share a stored line's tag",
               sb_full_searches, sb_snoops_held, sb_snoops_other, sb_snoops_covered);
      if (sb_snoops_other < 100)
        env.error("fewer than 100 snoops to lines that no store writes, so the scenario was not exercised");
      if (sb_full_searches > sb_snoops_held + sb_snoops_covered)
        env.error($sformatf("%0d full SB searches, more than the %0d snoops to stored lines and %0d to lines with a stored tag",
                            sb_full_searches, sb_snoops_held, sb_snoops_covered));
      if (env.workload.sb_held_pct > 0 && sb_full_searches == 0)
        env.error($sformatf("%0d snoops to stored lines and no full SB search, so the scenario was not exercised",
                            sb_snoops_held));
    end
    // Comparator activity beside the full searches, as a figure of the filter tests
    bank_prefix = env.workload.filter_agent != 0 ? "TARGET " : "";
    $display("%scomparator operand changes (no target): LQ loss bank %0d for %0d full searches (%0d lookup changes), LQ store-address bank %0d for %0d (%0d), SB loss bank %0d for %0d (%0d), %0d in skipped cycles",
             bank_prefix, bank_changes[0], bank_searches[0],
             bank_lookup_changes[0], bank_changes[1], bank_searches[1], bank_lookup_changes[1],
             bank_changes[2], bank_searches[2], bank_lookup_changes[2],
             bank_skipped_changes[0] + bank_skipped_changes[1] + bank_skipped_changes[2]);
    if (bank_skipped_changes[0] + bank_skipped_changes[1] + bank_skipped_changes[2] != 0)
      env.error("a comparator bank's lookup operand changed in a cycle whose lookup the filter skipped");

    if (env.workload.filter_race != 0) begin
      $display(
          "filter races: %0d snoops to lines of loads in flight, %0d with an LQ write, %0d with an LQ free, %0d with a flush",
          race_snoops_to_loads, race_snoops_at_write, race_snoops_at_free, race_snoops_at_flush);
      $display(
          "filter races: %0d store addresses on lines of loads in flight, %0d with an LQ write, %0d with an LQ free",
          race_stores_to_loads, race_stores_at_write, race_stores_at_free);
      if (race_snoops_at_write < 20 || race_snoops_at_free < 20 || race_stores_at_write < 20 ||
          race_stores_at_free < 20)
        env.error("fewer than 20 of some kind of race, so the scenario was not exercised");
    end
  endfunction

  `include "flg_tb_mdp_sh.svh"

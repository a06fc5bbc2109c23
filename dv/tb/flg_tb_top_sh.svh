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

  // Pick a workload line for the agent, one that no load in the ROB reads if the knob asks for it
  function automatic bit pick_agent_line(output logic [PA_WIDTH-1:0] line);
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

  always @(posedge clk) begin
    int slot;
    logic [PA_WIDTH-1:0] agent_line;
    if (rst) io_busy_rob_id = -1;
    else if (env != null) begin
      env.cycle = cycle;
      mdp_waits += longint'(evt_mdp_wait);
      if (env.knobs.test == "mdp_clear") begin
        mdp_waits_phase[core.ctrl_program_writes.size()] += longint'(evt_mdp_wait);
        if (core.clear_window && cycle > 0) mdp_waits_after_clear += longint'(evt_mdp_wait);
      end
      if (core.window_open) window_mdp_waits += longint'(evt_mdp_wait);
      split_events += longint'(evt_split);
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
      end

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
  end

  function automatic string per_thousand(longint count, longint loads);
    return loads > 0 ? $sformatf("%0.1f", 1000.0 * real'(count) / real'(loads)) : "not measured";
  endfunction

  function automatic void print_singlehart_figures();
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
      if (store_errors != longint'(expected_store_errors))
        env.error($sformatf("%0d store errors signalled, %0d uncached stores met an error",
                            store_errors, expected_store_errors));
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
      // slow_producer meet their store's address in the pipe and replay there, so they train the
      // predictor only if an ordering flush happened.
      if (!core.ctrl_value[CTRL_MDP_ENABLE_BIT] && mdp_waits != 0)
        env.error($sformatf("%0d loads tied with MDP_EN clear", mdp_waits));
      if (core.ctrl_value[CTRL_MDP_ENABLE_BIT] && window_mdp_waits == 0 &&
          (test == "mdp_producer" || core.ordering_requests != 0))
        env.error("no load of the trained loop was tied to its store");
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

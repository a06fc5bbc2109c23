// Flush races and store-buffer drain in the behavioral core

  typedef struct {
    int named_index;
    logic [ROB_ID_WIDTH-1:0] named_id;
    logic [ROB_ID_WIDTH-1:0] older_id;
    bit older_known;
    int offset;
    int side;
    longint planned;
    longint predicted;
    longint flushed;
    bit named_discarded;
    bit older_discarded;
    longint named_issue;
    longint named_wake;
    longint named_cancel;
    longint named_done;
    longint older_issue;
    longint older_done;
    longint request;
    longint snoop_accepted;
    longint snoop_answered;
    bit owed;
    bit judged;
  } race_round_t;

  typedef struct {
    longint first_commit;
    longint last_commit;
    longint close_done;
    int lines;
    int losses;
    logic [PA_WIDTH-1:0] line_list[$];
  } drain_round_t;

  race_round_t race_rounds[$];
  bit race_released[int];
  int race_cells[3][int];
  int race_est = -1;
  int race_deadlines;
  int race_kept_rounds;
  int race_kept_on_time;
  int race_skipped;
  longint race_snoop_plan[logic [PA_WIDTH-1:0]];

  drain_round_t drain_rounds[$];
  bit drain_readback_pending;
  longint drain_max_cycles;
  real drain_max_share;
  int drain_loss_total;

  function automatic bit race_test();
    return env.knobs.test == "flush_race";
  endfunction

  function automatic bit drain_test();
    return env.knobs.test == "sb_drain_race";
  endfunction

  function automatic int race_round_of(int prog_index);
    for (int r = race_rounds.size() - 1; r >= 0; r--) begin
      if (race_rounds[r].named_index == prog_index) return r;
    end
    return -1;
  endfunction

  // ROB ids after a flush skip ahead, so a late output for a discarded operation cannot
  // pass for one of the operations dispatched again
  function automatic int rob_id_skip();
    return env.workload.rob_skip;
  endfunction

  // Start no drain round while the lines of the last fence are read back, because its stores
  // can go to the same lines. The harness sees the new read-back a cycle after the fence.
  function automatic bit race_dispatch_held();
    if (!drain_test() || drain_rounds.size() == 0) return 1'b0;
    return drain_readback_pending || cycle <= drain_rounds[drain_rounds.size()-1].close_done + 2;
  endfunction

  // Keep the gated older load of a round waiting until the testbench releases it
  function automatic bit race_gated(int slot);
    return rob[slot].op.check_kind == CHECK_RACE_GATED && !race_released.exists(rob[slot].prog_index);
  endfunction

  // Outputs that name an operation already discarded
  function automatic void check_discarded_outputs();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wb_valid[p] && discarded_at.exists(wb_rob_id[p]))
        error($sformatf("pipe %0d writeback for rob %0d, discarded in cycle %0d", p, wb_rob_id[p],
                        discarded_at[wb_rob_id[p]]));
      if (wakeup_valid[p] && discarded_at.exists(wakeup_dest[p]))
        error($sformatf("pipe %0d wakeup for dest %0d, discarded in cycle %0d", p, wakeup_dest[p],
                        discarded_at[wakeup_dest[p]]));

      // The flush cycle may still carry the cancel of the wakeup before it
      if (cancel_valid[p] && discarded_at.exists(cancel_dest[p]) &&
          discarded_at[cancel_dest[p]] != cycle)
        error($sformatf("pipe %0d cancel for dest %0d, discarded in cycle %0d", p, cancel_dest[p],
                        discarded_at[cancel_dest[p]]));
    end
    if (st_done_valid && discarded_at.exists(st_done_rob_id))
      error($sformatf("store completion for rob %0d, discarded in cycle %0d", st_done_rob_id,
                      discarded_at[st_done_rob_id]));
  endfunction

  // Flush at the planned cycle of the open round, from the side that the sweep gives it
  function automatic bit race_flush();
    int r;
    int slot;
    int side;
    if (!race_test() || race_rounds.size() == 0) return 1'b0;
    r = race_rounds.size() - 1;
    if (race_rounds[r].planned != cycle || race_rounds[r].flushed != -1) return 1'b0;
    side = race_rounds[r].side;
    slot = -1;
    case (side)
      0: if (race_rounds[r].older_known) slot = find_rob(race_rounds[r].older_id);
      1: slot = find_rob(race_rounds[r].named_id);
      default: begin
        slot = find_rob(race_rounds[r].named_id);
        if (slot >= 0) slot++;
      end
    endcase
    if (slot < 0) begin
      race_rounds[r].flushed = -2;
      race_skipped++;
      return 1'b0;
    end
    race_rounds[r].flushed = cycle;
    race_rounds[r].named_discarded = side <= 1;
    race_rounds[r].older_discarded = side == 0;
    if (trace) $display("[%0d] race flush of round %0d, side %0d", cycle, r, side);
    flush_from(slot, 1'b0);
    return 1'b1;
  endfunction

  // Open a round when its named load is dispatched, and take its place in the sweep
  function automatic void open_race_round(int slot);
    race_round_t round;
    int sweep;
    int offsets;
    round = '{default: -1};
    round.named_index = rob[slot].prog_index;
    round.named_id = rob[slot].rob_id;
    round.older_known = 1'b0;
    round.named_discarded = 1'b0;
    round.older_discarded = 1'b0;
    round.owed = 1'b0;
    round.judged = 1'b0;
    if (slot > 0 && rob[slot-1].prog_index == round.named_index - 1 &&
        rob[slot-1].op.check_kind inside {CHECK_RACE_OLDER, CHECK_RACE_GATED}) begin
      round.older_id = rob[slot-1].rob_id;
      round.older_known = 1'b1;
    end
    sweep = race_rounds.size();
    offsets = env.workload.race_offsets.size();
    round.offset = env.workload.race_offsets[sweep%offsets];
    round.side = (sweep / offsets) % env.workload.race_sides;
    if (env.workload.race_sides == 2) round.side++;
    race_rounds.push_back(round);
  endfunction

  // Cycle from which the flush of a round is counted: the store's completion, the older load's
  // writeback, or the named load's issue
  function automatic longint race_event(race_round_t round);
    case (env.workload.race_case)
      "violation", "exposed": return round.older_done >= 0 ? round.older_done : round.predicted;
      default: return round.named_issue;
    endcase
  endfunction

  function automatic void judge_race_round(int r);
    race_round_t round;
    longint relation;
    round = race_rounds[r];
    if (round.judged) return;
    race_rounds[r].judged = 1'b1;
    if (round.flushed < 0 || race_event(round) < 0) return;
    relation = round.flushed - race_event(round);
    race_cells[round.side][int'(relation)]++;
    if (round.side != 2) return;

    // A load the flush kept must still behave as its case says
    race_kept_rounds++;
    case (env.workload.race_case)
      "violation", "exposed": race_kept_on_time += round.request >= 0;
      "forward": race_kept_on_time += round.named_done == round.named_issue + 4;
      "miss": race_kept_on_time += round.named_cancel == round.named_issue + 3;
      "mispredict", "bank": race_kept_on_time += round.named_done == round.named_issue + 5;
      default: ;
    endcase
  endfunction

  // Follow the open round through this cycle's outputs
  function automatic void observe_race();
    int r;
    int slot;
    race_round_t round;
    if (!race_test()) return;

    foreach (rob[i]) begin
      if (rob[i].op.check_kind != CHECK_RACE_NAMED || rob[i].dispatch_cycle != cycle) continue;
      if (race_round_of(rob[i].prog_index) >= 0) continue;
      if (race_rounds.size() > 0) judge_race_round(race_rounds.size() - 1);
      open_race_round(i);
    end
    if (race_rounds.size() == 0) return;
    r = race_rounds.size() - 1;
    round = race_rounds[r];

    // Plan the flush from the anchor of the case
    if (round.planned < 0) begin
      slot = round.older_known ? find_rob(round.older_id) : -1;
      if (slot >= 0 && rob[slot].issued && rob[slot].issue_cycle == cycle) begin
        round.older_issue = cycle;
        if (env.workload.race_case == "violation") round.predicted = cycle + 3;
        if (env.workload.race_case == "exposed")
          round.predicted = cycle + longint'(race_est < 0 ? 20 + env.knobs.l2_latency : race_est);
        if (round.predicted >= 0) round.planned = round.predicted + round.offset;
      end
      slot = find_rob(round.named_id);
      if (slot >= 0 && rob[slot].issued && rob[slot].issue_cycle == cycle) begin
        round.named_issue = cycle;
        if (!(env.workload.race_case inside {"violation", "exposed"}))
          round.planned = cycle + round.offset;
      end
      if (round.planned >= 0 && round.planned <= cycle) round.planned = cycle + 1;
    end

    // Outputs for the first instance of the named load and for its older operation
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wakeup_valid[p] && wakeup_dest[p] == round.named_id && round.named_wake < 0)
        round.named_wake = cycle;
      if (cancel_valid[p] && cancel_dest[p] == round.named_id && round.named_cancel < 0)
        round.named_cancel = cycle;
      if (wb_valid[p] && wb_rob_id[p] == round.named_id && round.named_done < 0)
        round.named_done = cycle;
      if (wb_valid[p] && round.older_known && wb_rob_id[p] == round.older_id &&
          env.workload.race_case == "exposed" && round.older_done < 0) begin
        round.older_done = cycle;
        if (round.older_issue >= 0) race_est = int'(cycle - round.older_issue);
      end
    end
    if (st_done_valid && round.older_known && st_done_rob_id == round.older_id &&
        round.older_done < 0)
      round.older_done = cycle;
    if (flush_req_valid && !flush_req_younger_only && flush_req_rob_id == round.named_id &&
        round.request < 0) begin
      round.request = cycle;

      // Answer the request only after the planned flush, so the sweep keeps its flush point
      foreach (flush_requests[i]) begin
        if (flush_requests[i].rob_id == round.named_id && round.planned >= cycle &&
            flush_requests[i].answer_cycle <= round.planned)
          flush_requests[i].answer_cycle = round.planned + 1;
      end
    end

    // The flush request is due by the completion of the store, or the writeback of the older
    // load, unless the named load was discarded by then
    if (round.older_done == cycle && !(round.named_discarded && round.flushed <= cycle)) begin
      case (env.workload.race_case)
        "violation": begin
          if (round.named_done >= 0 && round.named_done <= round.older_issue + 2) begin
            race_deadlines++;
            if (round.request < 0) begin
              round.owed = 1'b1;
              error($sformatf(
                    "rob %0d read the bytes of rob %0d before its address resolved in cycle %0d, and no flush request named it by the store's completion in cycle %0d",
                    round.named_id, round.older_id, round.older_issue + 2, cycle));
            end
          end
        end
        "exposed": begin
          if (round.named_done >= 0 && round.snoop_accepted > round.named_done &&
              round.snoop_answered >= 0 && round.older_issue >= round.snoop_answered &&
              cycle >= round.snoop_answered + 3) begin
            race_deadlines++;
            if (round.request < 0) begin
              round.owed = 1'b1;
              error($sformatf(
                    "rob %0d, marked by the invalidation answered in cycle %0d, got no flush request by the writeback of the older load rob %0d in cycle %0d",
                    round.named_id, round.snoop_answered, round.older_id, cycle));
            end
          end
        end
        default: ;
      endcase
    end
    race_rounds[r] = round;
  endfunction

  // The core never has to commit a load whose flush request was due
  function automatic void check_race_commit(int slot);
    int r;
    if (!race_test() || rob[slot].op.check_kind != CHECK_RACE_NAMED) return;
    r = race_round_of(rob[slot].prog_index);
    if (r < 0 || race_rounds[r].named_id != rob[slot].rob_id || !race_rounds[r].owed) return;
    error($sformatf("%s commits without the flush request that was due for it", describe(slot)));
  endfunction

  // Called by the harness for a snoop of the open round's line
  function automatic void note_race_snoop(bit answered);
    int r;
    r = race_rounds.size() - 1;
    if (r < 0) return;
    if (!answered && race_rounds[r].snoop_accepted < 0) race_rounds[r].snoop_accepted = cycle;
    if (answered && race_rounds[r].snoop_answered < 0) race_rounds[r].snoop_answered = cycle;
  endfunction

  // Drain rounds: the stores and the closing atomic or fence
  function automatic void note_drain_commit(int slot);
    access_result_t stored;
    logic [PA_WIDTH-1:0] line;
    drain_round_t opened;
    bit known;
    int r;
    if (!drain_test() || rob[slot].op.check_kind != CHECK_DRAIN_STORE) return;
    if (rob[slot].op.barrier || drain_rounds.size() == 0) begin
      opened.first_commit = cycle;
      opened.close_done = -1;
      opened.lines = 0;
      opened.losses = 0;
      drain_rounds.push_back(opened);
    end
    r = drain_rounds.size() - 1;
    drain_rounds[r].last_commit = cycle;
    stored = env.reference.check(rob[slot].op.va, rob[slot].op.size, 1'b1);
    line = {stored.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
    known = 1'b0;
    foreach (drain_rounds[r].line_list[i]) known |= drain_rounds[r].line_list[i] == line;
    if (!known) begin
      drain_rounds[r].line_list.push_back(line);
      drain_rounds[r].lines++;
      if (chance(env.workload.drain_snoop_pct)) race_snoop_plan[line] = cycle + longint'(urange(0, 8));
    end
  endfunction

  // Called by the harness for every snoop accepted
  function automatic void note_drain_snoop(logic [PA_WIDTH-1:0] line);
    int r;
    r = drain_rounds.size() - 1;
    if (!drain_test() || r < 0 || drain_rounds[r].close_done >= 0) return;
    foreach (drain_rounds[r].line_list[i]) begin
      if (drain_rounds[r].line_list[i] == line) begin
        drain_rounds[r].losses++;
        drain_loss_total++;
      end
    end
  endfunction

  // A fence that waits for the store buffer completes, and an atomic starts only once the
  // buffer is empty, so either closes the drain of the round
  function automatic void observe_drain();
    int r;
    int slot;
    longint drained;
    longint bound;
    bit closed;
    if (!drain_test() || rst) return;
    r = drain_rounds.size() - 1;
    if (r < 0 || drain_rounds[r].close_done >= 0) return;
    closed = 1'b0;
    if (rob.size() > 0 && rob[0].op.check_kind == CHECK_DRAIN_CLOSE) begin
      if (rob[0].op.kind == KIND_AMO && nonspec_busy) closed = 1'b1;
      if (rob[0].op.kind == KIND_FENCE && st_done_valid && st_done_rob_id == rob[0].rob_id)
        closed = 1'b1;
    end
    if (!closed) return;
    drain_rounds[r].close_done = cycle;
    drained = cycle - drain_rounds[r].last_commit;
    bound = longint'(drain_rounds[r].lines + drain_rounds[r].losses) *
        longint'(env.workload.drain_bound_round);
    if (drained > drain_max_cycles) drain_max_cycles = drained;
    if (real'(drained) / real'(bound) > drain_max_share) drain_max_share = real'(drained) / real'(bound);
    $display("[%0d] drain round %0d: %0s after %0d cycles, %0d lines, %0d snoops to them, bound %0d",
             cycle, r, rob[0].op.kind == KIND_AMO ? "atomic started" : "fence completed", drained,
             drain_rounds[r].lines, drain_rounds[r].losses, bound);
    if (drained > bound)
      error($sformatf("the store buffer took %0d cycles to drain %0d lines with %0d losses, over the bound of %0d",
                      drained, drain_rounds[r].lines, drain_rounds[r].losses, bound));
  endfunction

  function automatic void summarize_race();
    int required;
    int missing;
    if (race_test()) begin
      if (race_rounds.size() > 0) judge_race_round(race_rounds.size() - 1);
      $display("race: %0d rounds of %s, %0d planned flushes skipped, %0d due flush requests checked",
               race_rounds.size(), env.workload.race_case, race_skipped, race_deadlines);
      for (int side = 0; side < 3; side++) begin
        foreach (race_cells[side][relation])
        $display("race: side %0d, flush %0d cycles after the event: %0d rounds", side, relation,
                 race_cells[side][relation]);
      end
      $display("race: %0d rounds kept the named load, %0d of them behaved as their case says",
               race_kept_rounds, race_kept_on_time);
      if (race_rounds.size() != env.knobs.rounds)
        error($sformatf("%0d of %0d rounds were opened", race_rounds.size(), env.knobs.rounds));
      missing = 0;
      for (int side = 3 - env.workload.race_sides; side < 3; side++) begin
        foreach (env.workload.race_required[i]) begin
          required = env.workload.race_required[i];
          if (!race_cells[side].exists(required) || race_cells[side][required] < env.workload.race_min)
            missing++;
        end
      end
      if (missing > 0)
        error($sformatf("%0d flush points were reached fewer than %0d times, so the scenario was not exercised",
                        missing, env.workload.race_min));
      if (race_kept_rounds == 0 || race_kept_on_time * 4 < race_kept_rounds * 3)
        error("too few kept loads behaved as their case says, so the scenario was not exercised");
      if (env.workload.race_case inside {"violation", "exposed"} && race_deadlines * 2 < race_rounds.size())
        error("too few rounds had a flush request due, so the scenario was not exercised");
    end
    if (drain_test()) begin
      $display("drain: %0d rounds, %0d snoops to buffered lines, longest drain %0d cycles, %0.3f of its bound",
               drain_rounds.size(), drain_loss_total, drain_max_cycles, drain_max_share);
      if (drain_rounds.size() != env.knobs.rounds)
        error($sformatf("%0d of %0d drain rounds were closed", drain_rounds.size(), env.knobs.rounds));
      foreach (drain_rounds[i])
      if (drain_rounds[i].close_done < 0) error($sformatf("drain round %0d never closed", i));
      if (drain_loss_total < env.knobs.rounds)
        error("too few snoops met buffered lines, so the scenario was not exercised");
    end
  endfunction

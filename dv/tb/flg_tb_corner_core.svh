// Exposed loads and SFENCE.VMA under flushes of younger operations

  typedef struct {
    int order_index;
    logic [PA_WIDTH-1:0] late_line;
    logic [PA_WIDTH-1:0] named_line;
    logic [ROB_ID_WIDTH-1:0] order_id;
    logic [ROB_ID_WIDTH-1:0] named_id;
    longint grant;
    longint planned;
    longint flushed;
    longint named_done;
    longint snoop_answered;
    longint completed;
    longint request;
    bit named_discarded;
    bit judged;
    bit owed;
  } expose_round_t;

  expose_round_t expose_rounds[$];
  int expose_estimate = -1;
  int expose_due;
  int expose_reached;
  int expose_offsets[4] = '{0, -1, 1, -2};

  typedef struct {
    logic [PA_WIDTH-1:0] pa;
    int bytes;
    logic [7:0] old_bytes[8];
    logic [7:0] new_bytes[8];
  } epoch_store_t;

  epoch_store_t epoch_stores[$];

  int sfence_index = -1;
  logic [ROB_ID_WIDTH-1:0] sfence_id;
  longint sfence_first_valid;
  longint sfence_done_cycle;
  longint sfence_last_flush;
  int sfence_handshakes;
  int sfence_wait_flushes;
  int sfence_taken_flushes;
  bit sfence_offered;
  bit sfence_taken;
  bit sfence_busy_reported;
  int sfence_reached;

  function automatic bit expose_test();
    return env.knobs.test == "fence_expose";
  endfunction

  function automatic int find_prog(int prog_index);
    foreach (rob[i]) if (rob[i].prog_index == prog_index) return i;
    return -1;
  endfunction

  function automatic logic [PA_WIDTH-1:0] line_of_op(prog_op_t op);
    access_result_t result;
    result = env.reference.check(op.va, op.size, 1'b0);
    return {result.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
  endfunction

  // Flush younger operations only. These flushes may come while nonspec_busy is high, because
  // they never discard the operation that raised it.
  function automatic bit corner_flush();
    int slot;
    int r;

    // Expose: flush from ld z at the planned cycle. Commit first, because the cycle before the
    // fence completes is often the one in which the load ahead of it commits.
    if (expose_test() && expose_rounds.size() > 0) begin
      r = expose_rounds.size() - 1;
      if (expose_rounds[r].planned == cycle && expose_rounds[r].flushed < 0) begin
        if (find_prog(expose_rounds[r].order_index + 2) <= 0 || find_prog(expose_rounds[r].order_index + 1) < 0 ||
            find_prog(expose_rounds[r].order_index) < 0) begin
          expose_rounds[r].flushed = -2;
          return 1'b0;
        end
        commit();
        slot = find_prog(expose_rounds[r].order_index + 2);
        if (slot <= 0) begin
          expose_rounds[r].flushed = -2;
          return 1'b1;
        end
        expose_rounds[r].flushed = cycle;
        if (trace) $display("[%0d] expose flush from %s", cycle, describe(slot));
        flush_from(slot, 1'b0);
        return 1'b1;
      end
    end

    // SFENCE.VMA: flush behind the head twice while its request waits, once after it is taken
    if (env.knobs.test == "sfence_hold" && sfence_index >= 0 && rob.size() > 1 &&
        rob[0].prog_index == sfence_index && sfence_done_cycle < 0 && cycle >= sfence_last_flush + 3) begin
      if (sfence_offered && sfence_wait_flushes < 2) sfence_wait_flushes++;
      else if (sfence_taken && sfence_taken_flushes < 1) sfence_taken_flushes++;
      else return 1'b0;
      sfence_last_flush = cycle;
      if (sfence_taken) $display("[%0d] flush behind SFENCE.VMA rob %0d, its request taken", cycle, rob[0].rob_id);
      else $display("[%0d] flush behind SFENCE.VMA rob %0d, its request waiting", cycle, rob[0].rob_id);
      flush_from(1, 1'b0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Called by the harness for the first beat of every grant
  function automatic void note_expose_grant(logic [PA_WIDTH-1:0] line);
    int r;
    int estimate;
    r = expose_rounds.size() - 1;
    if (!expose_test() || r < 0 || expose_rounds[r].grant >= 0 || line != expose_rounds[r].late_line)
      return;
    expose_rounds[r].grant = cycle;
    estimate = expose_estimate >= 0 ? expose_estimate : (env.workload.expose_kind == "fence" ? 9 : 6);
    expose_rounds[r].planned = cycle + longint'(estimate - 1 + expose_offsets[r%4]);
    if (expose_rounds[r].planned <= cycle) expose_rounds[r].planned = cycle + 1;
  endfunction

  // Called by the harness for each snoop answer of the named load's line
  function automatic void note_expose_snoop(logic [PA_WIDTH-1:0] line);
    int r;
    r = expose_rounds.size() - 1;
    if (!expose_test() || r < 0 || line != expose_rounds[r].named_line) return;
    if (expose_rounds[r].named_done >= 0 && expose_rounds[r].snoop_answered < 0)
      expose_rounds[r].snoop_answered = cycle;
  endfunction

  function automatic string expose_order_name();
    if (env.workload.expose_kind == "lr") return "lr.aq";
    if (env.workload.expose_kind == "amo") return "amoadd.d.aq";
    return "fence r,r";
  endfunction

  function automatic void judge_expose_round(int r);
    expose_round_t round;
    bit due;
    round = expose_rounds[r];
    expose_rounds[r].judged = 1'b1;
    due = round.completed >= 0 && round.named_done >= 0 && round.snoop_answered > round.named_done &&
        round.snoop_answered + 3 <= round.completed && !round.named_discarded;
    if (!due) return;
    expose_due++;
    if (round.flushed == round.completed - 1) expose_reached++;
    if (round.request >= 0) return;
    expose_rounds[r].owed = 1'b1;
    error($sformatf(
          "rob %0d, marked by the invalidation answered in cycle %0d, got no flush request when rob %0d (%s) completed in cycle %0d, with a flush from the load behind it in cycle %0d",
          round.named_id, round.snoop_answered, round.order_id, expose_order_name(), round.completed,
          round.flushed));
  endfunction

  function automatic void observe_expose();
    int r;
    int slot;
    expose_round_t round;

    // Open a round when its fence or atomic is dispatched
    foreach (rob[i]) begin
      if (rob[i].op.check_kind != CHECK_EXPOSE_ORDER || rob[i].dispatch_cycle != cycle) continue;
      if (expose_rounds.size() > 0 && expose_rounds[$].order_index == rob[i].prog_index) continue;
      round = '{default: -1};
      round.order_index = rob[i].prog_index;
      round.order_id = rob[i].rob_id;
      round.named_discarded = 1'b0;
      round.judged = 1'b0;
      round.owed = 1'b0;
      round.late_line = rob[i].op.kind inside {KIND_LR, KIND_AMO} ? line_of_op(rob[i].op) :
          line_of_op(env.workload.ops[rob[i].prog_index - 1]);
      round.named_line = line_of_op(env.workload.ops[rob[i].prog_index + 1]);
      expose_rounds.push_back(round);
    end
    if (expose_rounds.size() == 0) return;
    r = expose_rounds.size() - 1;
    round = expose_rounds[r];

    // Follow the named load, the fence or atomic and the requests
    slot = find_prog(round.order_index + 1);
    if (slot >= 0 && round.named_done < 0) round.named_id = rob[slot].rob_id;
    if (slot < 0 && round.named_done >= 0 && round.completed < 0) round.named_discarded = 1'b1;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!wb_valid[p]) continue;
      if (slot >= 0 && wb_rob_id[p] == rob[slot].rob_id && round.named_done < 0) round.named_done = cycle;
      if (env.workload.expose_kind != "fence" && wb_rob_id[p] == round.order_id && round.completed < 0)
        round.completed = cycle;
    end
    if (env.workload.expose_kind == "fence" && st_done_valid && st_done_rob_id == round.order_id &&
        round.completed < 0)
      round.completed = cycle;
    if (flush_req_valid && !flush_req_younger_only && slot >= 0 && flush_req_rob_id == rob[slot].rob_id &&
        round.request < 0)
      round.request = cycle;
    if (round.completed == cycle && round.grant >= 0) expose_estimate = int'(cycle - round.grant);
    expose_rounds[r] = round;
    if (!round.judged && round.completed >= 0 && cycle >= round.completed + 2) judge_expose_round(r);
  endfunction

  // Called by the harness in every cycle with the SFENCE.VMA request and nonspec_busy
  function automatic void note_sfence_port(bit valid, bit ready, bit busy);
    if (rst) begin
      sfence_index = -1;
      sfence_offered = 1'b0;
      return;
    end
    if (sfence_offered && !valid)
      error($sformatf("sfence_req_valid fell before sfence_req_ready took the request of rob %0d",
                      sfence_id));
    if (valid) begin
      if (rob.size() == 0 || rob[0].op.kind != KIND_SFENCE) error("sfence_req_valid without an SFENCE.VMA at the head");
      else if (rob[0].prog_index != sfence_index) begin
        sfence_index = rob[0].prog_index;
        sfence_id = rob[0].rob_id;
        sfence_first_valid = cycle;
        sfence_done_cycle = -1;
        sfence_handshakes = 0;
        sfence_wait_flushes = 0;
        sfence_taken_flushes = 0;
        sfence_taken = 1'b0;
        sfence_busy_reported = 1'b0;
      end
    end
    if (valid && ready) begin
      sfence_handshakes++;
      sfence_taken = 1'b1;
      if (sfence_handshakes > 1)
        error($sformatf("SFENCE.VMA rob %0d sent its request %0d times", sfence_id, sfence_handshakes));
    end
    if (sfence_index >= 0 && sfence_done_cycle < 0 && cycle > sfence_first_valid && !busy &&
        !(st_done_valid && st_done_rob_id == sfence_id) && !sfence_busy_reported) begin
      sfence_busy_reported = 1'b1;
      error($sformatf("nonspec_busy low while SFENCE.VMA rob %0d waits, requested in cycle %0d",
                      sfence_id, sfence_first_valid));
    end
    sfence_offered = valid && !ready;
  endfunction

  function automatic void observe_sfence_hold();
    if (env.knobs.test != "sfence_hold" || sfence_index < 0 || !st_done_valid || st_done_rob_id != sfence_id)
      return;
    sfence_done_cycle = cycle;
    if (sfence_handshakes != 1)
      error($sformatf("SFENCE.VMA rob %0d completed after %0d requests", sfence_id, sfence_handshakes));
    if (sfence_wait_flushes >= 2) sfence_reached++;
    $display("[%0d] SFENCE.VMA rob %0d done, requested in cycle %0d, %0d flushes while it waited, %0d after it was taken",
             cycle, sfence_id, sfence_first_valid, sfence_wait_flushes, sfence_taken_flushes);
  endfunction

  function automatic void observe_corner();
    if (rst) return;
    if (expose_test()) observe_expose();
    observe_sfence_hold();
  endfunction

  // Record, before its commit, a store of the younger epoch
  function automatic void note_epoch_store(prog_op_t op);
    epoch_store_t store;
    access_result_t result;
    result = env.reference.check(op.va, op.size, 1'b1);
    store.pa = result.pa;
    store.bytes = size_bytes(op.size);
    for (int i = 0; i < store.bytes; i++) begin
      store.old_bytes[i] = env.reference.read_byte(result.pa + PA_WIDTH'(i));
      store.new_bytes[i] = op.data[8*i+:8];
    end
    epoch_stores.push_back(store);
  endfunction

  // The core never has to commit a load whose flush request was due
  function automatic void check_corner_commit(int slot);
    int r;
    if (rob[slot].op.check_kind == CHECK_EPOCH_YOUNGER) note_epoch_store(rob[slot].op);
    if (!expose_test() || rob[slot].op.check_kind != CHECK_EXPOSE_NAMED) return;
    for (r = expose_rounds.size() - 1; r >= 0; r--) if (expose_rounds[r].order_index + 1 == rob[slot].prog_index) break;
    if (r < 0) return;
    if (!expose_rounds[r].judged) judge_expose_round(r);
    if (expose_rounds[r].owed && expose_rounds[r].named_id == rob[slot].rob_id)
      error($sformatf("%s commits without the flush request that was due for it", describe(slot)));
  endfunction

  function automatic void summarize_corner();
    if (expose_test()) begin
      $display("expose: %0d rounds of %s, %0d with a marked load due a flush request, %0d of them with a flush from the load behind it one cycle before the %s completed",
               expose_rounds.size(), expose_order_name(), expose_due, expose_reached, expose_order_name());
      if (expose_rounds.size() != env.knobs.rounds)
        error($sformatf("%0d of %0d rounds were opened", expose_rounds.size(), env.knobs.rounds));
      if (expose_reached < env.workload.min_reached)
        error($sformatf("only %0d rounds flushed one cycle before the completion with a marked load due, %0d asked for",
                        expose_reached, env.workload.min_reached));
    end
    if (env.knobs.test == "sfence_hold") begin
      $display("sfence: %0d of %0d SFENCE.VMA took two flushes of younger operations while their request waited",
               sfence_reached, env.knobs.rounds);
      if (sfence_reached < env.workload.min_reached)
        error($sformatf("only %0d SFENCE.VMA took two flushes while their request waited, %0d asked for",
                        sfence_reached, env.workload.min_reached));
    end
  endfunction

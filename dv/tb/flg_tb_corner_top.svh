// Error answers, exposed loads, fence epochs and SFENCE.VMA under flushes

  // Far beyond any wait for a free replay slot, so only a load that lost its answer trips it
  localparam int ErrorWritebackBound = 400;

  int error_prog = -1;
  logic [ROB_ID_WIDTH-1:0] error_id;
  logic [PA_WIDTH-1:0] error_line;
  longint error_answer;
  longint error_done;
  int error_requests;
  bit error_late_reported;
  bit error_round_reached;
  int error_rounds;
  int error_answered;
  int error_written;
  int error_reached;
  longint error_wait_max;
  logic [LOAD_PIPES-1:0] issue_taken_before;

  int expose_asked = -1;

  int epoch_round = -1;
  longint epoch_older_grant;
  longint epoch_error_answer;
  longint epoch_snoop_answer[3];
  bit epoch_round_reached;
  int epoch_rounds;
  int epoch_errors_before_grant;
  int epoch_reached;
  int epoch_lines_checked;
  bit epoch_checked[int];

  // Follow the load whose answer carries an error
  task automatic follow_error_load();
    int slot;
    access_result_t result;
    bit answered;
    slot = -1;
    foreach (core.rob[i]) if (core.rob[i].op.check_kind == CHECK_ERROR_LOAD) slot = i;
    if (slot >= 0 && core.rob[slot].prog_index != error_prog && core.rob[slot].issued) begin
      error_prog = core.rob[slot].prog_index;
      error_id = core.rob[slot].rob_id;
      result = env.reference.check(core.rob[slot].op.va, core.rob[slot].op.size, 1'b0);
      error_line = line_of(result.pa);
      error_answer = -1;
      error_done = -1;
      error_requests = 0;
      error_late_reported = 1'b0;
      error_round_reached = 1'b0;
      error_rounds++;
    end
    if (error_prog < 0) return;
    env.cycle = core.cycle;

    // Count the requests for its line
    if (creq_valid && creq_ready && line_of(creq_addr) == error_line &&
        creq_opcode inside {REQ_GET_S, REQ_GET_M, REQ_UNCACHED_READ}) begin
      error_requests++;
      if (error_requests > 1)
        env.error($sformatf("request %0d for line %h of rob %0d, whose first request was answered with an error in cycle %0d",
                            error_requests, error_line, error_id, error_answer));
    end

    // Note the answer
    answered = cresp_valid && cresp_ready && cresp_error && !cresp_beat && error_answer < 0;
    if (env.workload.error_kind == "uncached") answered &= cresp_opcode == RESP_UNCACHED_DATA;
    else answered &= get_lines.exists(int'(cresp_id)) && get_lines[int'(cresp_id)] == error_line;
    if (answered) begin
      error_answer = core.cycle;
      error_answered++;
    end

    // Writeback within the bound
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wb_valid[p] && wb_rob_id[p] == error_id && error_done < 0) begin
        error_done = core.cycle;
        error_written++;
        if (error_answer >= 0 && core.cycle - error_answer > error_wait_max)
          error_wait_max = core.cycle - error_answer;
      end
    end
    if (error_answer >= 0 && error_done < 0 && !error_late_reported &&
        core.cycle - error_answer > ErrorWritebackBound) begin
      error_late_reported = 1'b1;
      env.error($sformatf("rob %0d got its error answer in cycle %0d and wrote nothing back in %0d cycles, nonspec_busy %0d",
                          error_id, error_answer, ErrorWritebackBound, nonspec_busy));
      finish_run("");
    end

    // A replay pass that enters right behind a core load, which mispredicts with WAYPRED_EN clear
    if (error_answer >= 0 && error_answer < core.cycle && error_done < 0 && !error_round_reached) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (issue_taken_before[p] && !ld_issue_ready[p]) error_round_reached = 1'b1;
      end
      if (error_round_reached) error_reached++;
    end
    for (int p = 0; p < LOAD_PIPES; p++) issue_taken_before[p] = ld_issue_valid[p] && ld_issue_ready[p];
  endtask

  // Invalidate the named load's line once it has written back, and report grants and snoop answers
  task automatic follow_expose();
    int r;
    r = core.expose_rounds.size() - 1;
    if (r >= 0 && expose_asked != r && core.expose_rounds[r].named_done >= 0) begin
      l2.agent_request(core.expose_rounds[r].named_line[PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b1);
      expose_asked = r;
    end
    if (cresp_valid && cresp_ready && !cresp_error && !cresp_beat && get_lines.exists(int'(cresp_id)) &&
        cresp_opcode inside {RESP_DATA_S, RESP_DATA_E, RESP_DATA_M, RESP_UPGRADE})
      core.note_expose_grant(get_lines[int'(cresp_id)]);
    if (srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat)
      core.note_expose_snoop(line_of(srsp_addr));
  endtask

  // Hold the older epoch's grant, then read the younger epoch's lines once the failing GetM is answered
  task automatic follow_epoch();
    logic [PA_WIDTH-1:0] line;
    logic [2*BEAT_WIDTH-1:0] held;
    bit visible;
    bit changed;
    int base;
    env.cycle = core.cycle;
    if (creq_valid && creq_ready && creq_opcode == REQ_GET_M) begin
      foreach (env.workload.epoch_older_lines[r]) begin
        if (env.workload.epoch_older_lines[r] != creq_addr || r == epoch_round) continue;
        epoch_round = r;
        epoch_older_grant = -1;
        epoch_error_answer = -1;
        epoch_snoop_answer = '{default: -1};
        epoch_round_reached = 1'b0;
        epoch_rounds++;
        l2.get_hold_until[creq_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]] = l2.cycle + 64'(env.workload.grant_hold);
        $display("[%0d] epoch round %0d: GetM for %h, its grant held for %0d cycles", core.cycle, r, creq_addr,
                 env.workload.grant_hold);
      end
    end
    if (epoch_round < 0) return;
    base = 3 * epoch_round;

    if (cresp_valid && cresp_ready && !cresp_beat && get_lines.exists(int'(cresp_id))) begin
      line = get_lines[int'(cresp_id)];
      if (!cresp_error && line == env.workload.epoch_older_lines[epoch_round] && epoch_older_grant < 0)
        epoch_older_grant = core.cycle;
      if (cresp_error && line == env.workload.epoch_error_lines[epoch_round] && epoch_error_answer < 0) begin
        epoch_error_answer = core.cycle;
        if (epoch_older_grant < 0)
          $display("[%0d] epoch round %0d: failing GetM answered, older grant still held", core.cycle, epoch_round);
        else $display("[%0d] epoch round %0d: failing GetM answered after the older grant", core.cycle, epoch_round);
        if (epoch_older_grant < 0) begin
          epoch_errors_before_grant++;
          for (int i = 0; i < 3; i++)
          l2.agent_request(env.workload.epoch_younger_lines[base+i][PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b0);
        end
      end
    end

    if (srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat && epoch_error_answer >= 0) begin
      for (int i = 0; i < 3; i++) begin
        if (line_of(srsp_addr) != env.workload.epoch_younger_lines[base+i] || epoch_snoop_answer[i] >= 0) continue;
        epoch_snoop_answer[i] = core.cycle;
        if (epoch_older_grant < 0 && !epoch_round_reached) begin
          epoch_round_reached = 1'b1;
          epoch_reached++;
        end
      end
    end

    // Compare each younger line once the other agent holds it
    for (int i = 0; i < 3; i++) begin
      line = env.workload.epoch_younger_lines[base+i];
      if (epoch_snoop_answer[i] < 0 || l2.line_txn.exists(line[PA_WIDTH-1:LINE_OFFSET_WIDTH])) continue;
      held = l2.backdoor_read_line(line[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
      foreach (core.epoch_stores[s]) begin
        if (epoch_checked.exists(s) || line_of(core.epoch_stores[s].pa) != line) continue;
        epoch_checked[s] = 1'b1;
        epoch_lines_checked++;
        visible = 1'b1;
        changed = 1'b0;
        for (int b = 0; b < core.epoch_stores[s].bytes; b++) begin
          visible &= held[8*(int'(core.epoch_stores[s].pa[5:0])+b)+:8] == core.epoch_stores[s].new_bytes[b];
          changed |= core.epoch_stores[s].new_bytes[b] != core.epoch_stores[s].old_bytes[b];
        end
        if (visible && changed && (epoch_older_grant < 0 || epoch_older_grant > epoch_snoop_answer[i]))
          env.error($sformatf(
                    "the younger epoch's store to %h was in the snoop answer of cycle %0d, while the older epoch's store to %h still waited for its grant",
                    core.epoch_stores[s].pa, epoch_snoop_answer[i], env.workload.epoch_older_lines[epoch_round]));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      error_prog = -1;
      expose_asked = -1;
      epoch_round = -1;
    end
    if (env != null) begin
      if (env.knobs.test == "sfence_hold") core.note_sfence_port(sfence_req_valid, sfence_req_ready, nonspec_busy);
      if (!rst && env.knobs.test == "error_cancel") follow_error_load();
      if (!rst && env.knobs.test == "fence_expose") follow_expose();
      if (!rst && env.knobs.test == "epoch_error") follow_epoch();
    end
  end

  function automatic void print_corner_figures();
    if (env.knobs.test == "error_cancel") begin
      $display("errors: %0d %s loads, %0d answered with an error, %0d written back, at most %0d cycles after the answer",
               error_rounds, env.workload.error_kind, error_answered, error_written, error_wait_max);
      $display("errors: %0d answered loads saw a replay pass enter right behind a mispredicting load before their writeback",
               error_reached);
      // A lost writeback ends the run, so the later rounds never ran
      if (error_late_reported) return;
      if (error_answered != env.knobs.rounds)
        env.error($sformatf("%0d of %0d error loads were answered", error_answered, env.knobs.rounds));
      if (error_reached < env.workload.min_reached)
        env.error($sformatf("only %0d answered loads saw a replay pass behind a mispredicting load, %0d asked for",
                            error_reached, env.workload.min_reached));
    end
    if (env.knobs.test == "epoch_error") begin
      $display("epochs: %0d rounds, %0d failing GetMs answered before the older grant, %0d rounds with a younger line read back before it, %0d stores compared",
               epoch_rounds, epoch_errors_before_grant, epoch_reached, epoch_lines_checked);
      if (epoch_reached < env.workload.min_reached)
        env.error($sformatf("only %0d rounds read a younger line back before the older grant, %0d asked for",
                            epoch_reached, env.workload.min_reached));
    end
  endfunction

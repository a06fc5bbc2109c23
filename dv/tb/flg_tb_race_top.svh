// Snoops of the flush race and store-buffer drain scenarios

  logic [PA_WIDTH-1:0] race_line_asked;
  int race_asked_round = -1;
  int race_released_round = -1;
  longint race_ask_cycle;

  function automatic logic [PA_WIDTH-1:0] race_named_line(int r);
    int slot;
    access_result_t result;
    slot = -1;
    foreach (core.rob[i]) if (core.rob[i].prog_index == core.race_rounds[r].named_index) slot = i;
    if (slot < 0) return '0;
    result = env.reference.check(core.rob[slot].op.va, core.rob[slot].op.size, 1'b0);
    return {result.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
  endfunction

  // Invalidate the named load's line once it has written back, and release the older load of
  // the same bytes three cycles after the snoop answer, or 400 cycles after the request
  function automatic void follow_exposed_round();
    int r;
    int older;
    r = core.race_rounds.size() - 1;
    if (r < 0) return;
    if (race_asked_round != r && core.race_rounds[r].named_done >= 0) begin
      race_line_asked = race_named_line(r);
      if (race_line_asked != '0) begin
        l2.agent_request(race_line_asked[PA_WIDTH-1:LINE_OFFSET_WIDTH], 1'b1);
        race_asked_round = r;
        race_ask_cycle = core.cycle;
      end
    end
    if (race_asked_round == r) begin
      if (snp_valid && snp_ready && line_of(snp_addr) == race_line_asked) core.note_race_snoop(1'b0);
      if (srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat &&
          line_of(srsp_addr) == race_line_asked)
        core.note_race_snoop(1'b1);
    end
    if (race_released_round == r) return;
    if ((race_asked_round == r && core.race_rounds[r].snoop_answered >= 0 &&
         core.cycle >= core.race_rounds[r].snoop_answered + 3) ||
        (race_asked_round == r && core.cycle > race_ask_cycle + 400)) begin
      older = core.race_rounds[r].named_index - 1;
      core.race_released[older] = 1'b1;
      race_released_round = r;
    end
  endfunction

  // Ask the other agent for the lines that committed drain stores wait to write
  function automatic void follow_drain_snoops();
    logic [PA_WIDTH-1:0] due[$];
    foreach (core.race_snoop_plan[line]) if (core.race_snoop_plan[line] <= core.cycle) due.push_back(line);
    foreach (due[i]) begin
      l2.agent_request(due[i][PA_WIDTH-1:LINE_OFFSET_WIDTH], chance(70));
      core.race_snoop_plan.delete(due[i]);
    end
    if (snp_valid && snp_ready) core.note_drain_snoop(line_of(snp_addr));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      race_asked_round = -1;
      race_released_round = -1;
    end else if (env != null) begin
      if (env.knobs.test == "flush_race" && env.workload.race_case == "exposed") follow_exposed_round();
      if (env.knobs.test == "sb_drain_race") begin
        follow_drain_snoops();
        core.drain_readback_pending = fence_checks.size() > 0;
      end
    end
  end

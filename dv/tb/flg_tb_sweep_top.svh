// Snoops of the queue index sweep scenarios

  // Take the scenario's lines from the hart now and then, and tell the core of every snoop
  always @(posedge clk) begin
    logic [PA_WIDTH-1:0] line;
    if (!rst && env != null && core.sweep_on) begin
      if (snp_valid && snp_ready) core.note_sweep_snoop(line_of(snp_addr));
      if (env.workload.sweep_snoop_lines.size() > 0 &&
          int'($urandom_range(999)) < env.workload.sweep_snoop) begin
        line = env.workload.sweep_snoop_lines[$urandom_range(env.workload.sweep_snoop_lines.size() - 1)];
        l2.agent_request(line[PA_WIDTH-1:LINE_OFFSET_WIDTH], chance(70));
      end
    end
  end

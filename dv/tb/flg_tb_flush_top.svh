// Snoops of the full-queue flush scenario

  // Tell the core of every snoop accepted
  always @(posedge clk) begin
    if (!rst && env != null && env.knobs.test == "flush_full" && snp_valid && snp_ready)
      core.note_flush_snoop();
  end

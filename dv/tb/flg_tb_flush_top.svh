// Snoops and acknowledgements of the full-queue flush scenario

  int acks_after_full_flush;

  // Tell the core of every snoop accepted and of the GetMs in flight, and count grant
  // acknowledgements that follow a full-queue flush
  always @(posedge clk) begin
    if (!rst && env != null && env.knobs.test == "flush_full") begin
      if (snp_valid && snp_ready) core.note_flush_snoop();
      core.getms_in_flight = getm_line.size();
      if (srsp_valid && srsp_ready && srsp_opcode == SRESP_GRANT_ACK && core.last_full_flush > 0 &&
          cycle - core.last_full_flush <= 300)
        acks_after_full_flush++;
    end
  end

  // Every grant is acknowledged within the L2 model's limit, which stops the run otherwise, and
  // the drain check finds none left open
  function automatic void summarize_flush_acks();
    if (env.knobs.test != "flush_full") return;
    $display("flush: %0d grants acknowledged within 300 cycles of a full-queue flush, longest acknowledgement %0d cycles after the last beat (limit %0d)",
             acks_after_full_flush, l2.ack_wait_peak, l2.grant_ack_limit);
    if (acks_after_full_flush < 20)
      env.error("too few grants were acknowledged after a full-queue flush");
    if (env.knobs.drain_check == 0) env.error("the final memory and open grants were not checked");
    if (env.workload.store_lines.size() < 10)
      env.error("too few stored lines for the final memory check");
  endfunction

// Store buffer drain checker

module flg_sb_drain_checker
  import flg_pkg::*;
#(
    parameter int SB_ENTRIES = 16
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic [SB_ENTRIES-1:0]                 entry_valid,
    input logic [SB_ENTRIES-1:0]                 entry_uncached,
    input logic [SB_ENTRIES-1:0][           2:0] entry_state,
    input logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] older,
    input logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] pending_banks,
    input logic                                  outside_wait
);

  // Follow the oldest cached entry, which no fence or older store holds back
  localparam logic [2:0] StateLost = 3'd5;
  localparam int LossBound = DATA_BANKS + 3;
  localparam int StepBound = 32;

  logic [        SB_ENTRIES-1:0] oldest;
  logic [        SB_ENTRIES-1:0] oldest_q;
  logic [$clog2(SB_ENTRIES)-1:0] oldest_index;
  logic [                   2:0] state_q;
  logic [        DATA_BANKS-1:0] banks_q;
  logic [                   3:0] losses;
  logic [                   5:0] own_cycles;
  logic                          same;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      oldest[entry] = entry_valid[entry] && !entry_uncached[entry];
      for (int other = 0; other < SB_ENTRIES; other++)
      if (entry_valid[other] && older[other][entry]) oldest[entry] = 1'b0;
    end
    oldest_index = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (oldest[entry]) oldest_index = oldest_index | $clog2(SB_ENTRIES)'(entry);
    same = oldest != '0 && oldest == oldest_q;
  end

  // Count the oldest entry's losses of its line, and its cycles without a change of state or of
  // its unwritten banks, apart from cycles in which the L1 or the miss handling holds it back
  always_ff @(posedge clk) begin
    oldest_q <= oldest;
    state_q  <= entry_state[oldest_index];
    banks_q  <= pending_banks[oldest_index];
    if (rst || !same) losses <= '0;
    else if (entry_state[oldest_index] == StateLost && state_q != StateLost && losses != 4'hf)
      losses <= losses + 1'b1;
    if (rst || !same || entry_state[oldest_index] != state_q ||
        pending_banks[oldest_index] != banks_q)
      own_cycles <= '0;
    else if (!outside_wait && own_cycles != 6'h3f) own_cycles <= own_cycles + 1'b1;
  end

  // Each grant for an entry that may drain keeps its line until the entry has used it or 63
  // cycles have passed, and written banks stay written, so the oldest entry loses its line
  // at most once a bank and twice more before its first such grant
  a_oldest_losses :
  assert property (@(posedge clk) disable iff (rst) losses < 4'(LossBound))
  else $error("oldest store-buffer entry lost its line %0d times", losses);

  a_oldest_progress :
  assert property (@(posedge clk) disable iff (rst) own_cycles < 6'(StepBound))
  else $error("oldest store-buffer entry made no progress for %0d cycles of its own", own_cycles);

endmodule

bind flg_sb flg_sb_drain_checker #(
    .SB_ENTRIES(SB_ENTRIES)
) u_drain_checker (
    .clk(clk),
    .rst(rst),
    .entry_valid(entry_valid),
    .entry_uncached(entry_uncached),
    .entry_state(entry_state),
    .older(older),
    .pending_banks(pending_banks),
    .outside_wait((dc.probe_valid && !dc.probe_ready) || u_probe.probe_busy || (request_valid &&
                  !u_drain.request_fire) || merge_read_valid || merge_write_valid ||
                  (coh.getm_valid && !coh.getm_ready) || |u_entries.waiting_entries)
);

// Store buffer drain bound proof

module flg_sb_drain_formal
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 4,
    parameter  int LINE_BITS    = 3,
    parameter  int PORT_WAIT    = 2,
    parameter  int GRANT_WAIT   = 8,
    parameter  int HOLD_WINDOW  = 41,
    parameter  int DRAIN_BOUND  = 144,
    parameter  int STEP_BOUND   = 16,
    parameter  int LOSS_BOUND   = 4,
    parameter  int CHECK        = 0,
    parameter  int COVER        = 0,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES),
    localparam int TagShift     = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH,
    localparam int SetLowWidth  = SET_WIDTH - 1
) (
    input logic clk,
    input logic rst,

    input logic                      push_valid,
    input logic [     LINE_BITS-1:0] push_line,
    input logic [    BANK_WIDTH-1:0] push_bank,
    input logic [BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [    WORD_WIDTH-1:0] push_data,
    input logic                      push_va_bit,
    input logic                      epoch_start,
    input logic                      sq_drained,

    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  write_ready,
    input logic                  merge_ready,
    input logic [WORD_WIDTH-1:0] merge_resp_data,

    input logic                 getm_ready,
    input logic                 grant_valid,
    input logic [LINE_BITS-1:0] grant_line,
    input logic [SET_WIDTH-1:0] grant_set,
    input logic [WAY_WIDTH-1:0] grant_way,
    input logic                 lost_valid,
    input logic                 lost_snoop,
    input logic [LINE_BITS-1:0] lost_line
);

  flg_dc_store_if dc ();
  flg_sb_coh_if coh ();

  logic                       push_ready;
  logic                       empty;
  logic                       probe_resp_valid_q;
  logic                       merge_resp_valid_q;
  logic [LINE_ADDR_WIDTH-1:0] grant_line_full;
  logic [LINE_ADDR_WIDTH-1:0] lost_line_full;

  // Name lines from a small space, upper bits zero
  assign grant_line_full = LINE_ADDR_WIDTH'(grant_line);
  assign lost_line_full  = LINE_ADDR_WIDTH'(lost_line);

  flg_sb_answers u_answers (
      .probe_resp_valid(probe_resp_valid_q),
      .merge_resp_valid(merge_resp_valid_q),
      .grant_line      (grant_line_full),
      .lost_line       (lost_line_full),
      .*
  );

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sb_unit_env #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_unit (
      .push_word({LINE_ADDR_WIDTH'(push_line), push_bank}),
      .started  (),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Take each L1 port request and each GetM within PORT_WAIT cycles
  localparam int Ports = 4;
  logic [Ports-1:0] port_valid;
  logic [Ports-1:0] port_ready;
  logic [Ports-1:0][3:0] port_wait;

  assign port_valid = {dc.probe_valid, dc.write_valid, dc.merge_valid, coh.getm_valid};
  assign port_ready = {probe_ready, write_ready, merge_ready, getm_ready};

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (rst || !port_valid[port] || port_ready[port]) port_wait[port] <= '0;
      else if (port_wait[port] != 4'hf) port_wait[port] <= port_wait[port] + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      for (int port = 0; port < Ports; port++) assume (port_wait[port] < 4'(PORT_WAIT));
    end
  end

  // Answer probes and merge reads a cycle after they are taken, from the probed set
  logic [SET_WIDTH-1:0] probe_set_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      probe_resp_valid_q <= 1'b0;
      merge_resp_valid_q <= 1'b0;
    end else begin
      probe_resp_valid_q <= dc.probe_valid && dc.probe_ready;
      merge_resp_valid_q <= dc.merge_valid && dc.merge_ready;
    end
    probe_set_q <= dc.probe_set;
  end

  // Find a line in E or M only until it is lost, and again once it is granted, so a probe
  // after a loss asks for the line again as the L1 would. A line is lost only while held.
  logic [(1 << LINE_BITS)-1:0] line_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      line_held <= '1;
    end else begin
      if (lost_valid) line_held[lost_line] <= 1'b0;
      if (grant_valid) line_held[grant_line] <= 1'b1;
    end
  end

  always_comb begin
    if (!rst && lost_valid) assume (line_held[lost_line]);
    if (!rst && probe_resp_valid_q) begin
      assume (probe_resp_set[SetLowWidth-1:0] == probe_set_q[SetLowWidth-1:0]);
      if (!line_held[LINE_BITS'(probe_set_q)])
        assume (!probe_resp_hit ||
                (probe_resp_state != LINE_MODIFIED && probe_resp_state != LINE_EXCLUSIVE));
    end
  end

  // Grant each GetM within GRANT_WAIT cycles, and grant only lines with a GetM out
  logic                                 getm_fire;
  logic [SB_ENTRIES-1:0]                slot_valid;
  logic [SB_ENTRIES-1:0][LINE_BITS-1:0] slot_line;
  logic [SB_ENTRIES-1:0][          4:0] slot_age;
  logic [SB_ENTRIES-1:0]                slot_free;
  logic [SB_ENTRIES-1:0]                slot_grant;
  logic [SB_ENTRIES-1:0]                slot_take;

  assign getm_fire = coh.getm_valid && coh.getm_ready;

  always_comb begin
    for (int slot = 0; slot < SB_ENTRIES; slot++) begin
      slot_grant[slot] = grant_valid && slot_valid[slot] && slot_line[slot] == grant_line;
      slot_free[slot]  = !slot_valid[slot];
    end
    slot_take = slot_free & ~(slot_free - 1'b1);
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SB_ENTRIES; slot++) begin
      if (rst || slot_grant[slot]) begin
        slot_valid[slot] <= 1'b0;
      end else if (getm_fire && slot_take[slot]) begin
        slot_valid[slot] <= 1'b1;
        slot_line[slot]  <= LINE_BITS'(coh.getm_line);
        slot_age[slot]   <= '0;
      end else if (slot_valid[slot] && slot_age[slot] != 5'h1f) begin
        slot_age[slot] <= slot_age[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!grant_valid || |slot_grant);
      assume (grant_set[SetLowWidth-1:0] == grant_line_full[SetLowWidth-1:0]);
      assume (!(grant_valid && lost_valid && grant_line == lost_line));
      for (int slot = 0; slot < SB_ENTRIES; slot++)
      assume (!slot_valid[slot] || slot_age[slot] < 5'(GRANT_WAIT));
    end
  end

  // Take a buffered line away at any time, except from a grant that answers a GetM sent for an
  // entry that may drain until the buffer reports that entry used, or HOLD_WINDOW cycles. The
  // MSHR holds the grant acknowledgement back over that time, and the L2 sends no snoop for
  // the line and the L1 victimizes no locked line before the acknowledgement.
  logic [SB_ENTRIES-1:0]                slot_held;
  logic [SB_ENTRIES-1:0]                window_open;
  logic [SB_ENTRIES-1:0][LINE_BITS-1:0] window_line;
  logic [SB_ENTRIES-1:0][          5:0] window_age;
  logic [SB_ENTRIES-1:0]                window_hit;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SB_ENTRIES; slot++) begin
      if (getm_fire && slot_take[slot]) slot_held[slot] <= coh.getm_oldest;
      if (rst) begin
        window_open[slot] <= 1'b0;
      end else if (slot_grant[slot] && slot_held[slot]) begin
        window_open[slot] <= 1'b1;
        window_line[slot] <= slot_line[slot];
        window_age[slot]  <= '0;
      end else if (window_open[slot]) begin
        if ((coh.used_valid && LINE_BITS'(coh.used_line) == window_line[slot]) ||
            window_age[slot] == 6'(HOLD_WINDOW - 1))
          window_open[slot] <= 1'b0;
        window_age[slot] <= window_age[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SB_ENTRIES; slot++)
    window_hit[slot] = window_open[slot] && window_line[slot] == lost_line;
    if (!rst && lost_valid) assume (window_hit == '0);
  end

  // Note a loss of any buffered line for the cover
  logic lost_buffered;

  always_comb begin
    lost_buffered = 1'b0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (u_unit.u_sb.entry_valid[entry] && u_unit.u_sb.entry_line[entry] == lost_line_full)
      lost_buffered = lost_valid;
  end

  // Follow the oldest entry, which no fence or older store holds back
  logic [  SB_ENTRIES-1:0] oldest;
  logic [  SB_ENTRIES-1:0] oldest_q;
  logic [SbIndexWidth-1:0] oldest_index;
  logic [             2:0] oldest_state_q;
  logic [  DATA_BANKS-1:0] oldest_banks_q;
  logic [  DATA_BANKS-1:0] oldest_banks;
  logic                    oldest_lost;
  logic [             4:0] step_cycles;
  logic [             3:0] oldest_losses;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      oldest[entry] = u_unit.u_sb.entry_valid[entry];
      for (int other = 0; other < SB_ENTRIES; other++)
      if (u_unit.u_sb.entry_valid[other] && u_unit.u_sb.older[other][entry]) oldest[entry] = 1'b0;
    end
    oldest_index = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (oldest[entry]) oldest_index = oldest_index | SbIndexWidth'(entry);
    oldest_banks = u_unit.u_sb.pending_banks[oldest_index];
    oldest_lost  = lost_valid && u_unit.u_sb.entry_line[oldest_index] == lost_line_full;
  end

  // Count the oldest entry's cycles without a change of state or of its unwritten banks, and
  // the losses of its line
  always_ff @(posedge clk) begin
    oldest_q       <= oldest;
    oldest_state_q <= u_unit.u_sb.entry_state[oldest_index];
    oldest_banks_q <= oldest_banks;
    if (rst || oldest == '0 || oldest != oldest_q ||
        u_unit.u_sb.entry_state[oldest_index] != oldest_state_q || oldest_banks != oldest_banks_q)
      step_cycles <= '0;
    else if (step_cycles != 5'h1f) step_cycles <= step_cycles + 1'b1;
    if (rst || oldest == '0 || oldest != oldest_q) oldest_losses <= '0;
    else if (oldest_lost && oldest_losses != 4'hf) oldest_losses <= oldest_losses + 1'b1;
  end

  always_comb begin
    if (CHECK == 1 && COVER == 0 && !rst) a_oldest_step : assert (step_cycles < 5'(STEP_BOUND));
    if (CHECK == 2 && COVER == 0 && !rst) a_oldest_losses : assert (oldest_losses < 4'(LOSS_BOUND));
  end

  // Count each entry's cycles in the buffer
  logic [SB_ENTRIES-1:0][7:0] entry_age;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (rst || !u_unit.u_sb.entry_valid[entry]) entry_age[entry] <= '0;
      else if (entry_age[entry] != 8'hff) entry_age[entry] <= entry_age[entry] + 1'b1;
    end
  end

  // Every entry drains within DRAIN_BOUND cycles, and a GetM always finds a free slot above
  always_comb begin
    if (COVER == 0 && !rst) a_getm_slot : assert (!coh.getm_valid || |slot_free);
    if (CHECK == 0 && COVER == 0 && !rst) begin
      for (int entry = 0; entry < SB_ENTRIES; entry++) assert (entry_age[entry] < 8'(DRAIN_BOUND));
    end
  end

  // Reach a drain after a loss and a grant
  logic lost_seen;
  logic granted_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      lost_seen    <= 1'b0;
      granted_seen <= 1'b0;
    end else begin
      if (lost_buffered && granted_seen) lost_seen <= 1'b1;
      if (grant_valid) granted_seen <= 1'b1;
    end
  end

  always_comb begin
    if (COVER == 1 && !rst) begin
      c_lost_then_empty : cover (lost_seen && empty);
      c_long_stay : cover (entry_age[0] > 8'd12);
    end
  end

endmodule

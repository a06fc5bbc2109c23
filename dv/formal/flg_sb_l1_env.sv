// Store buffer L1 environment

module flg_sb_l1_env
  import flg_pkg::*;
#(
    parameter logic [7:0] FOREIGN_VALUE = 8'hff,
    localparam int TagShift = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH
) (
    input logic clk,
    input logic rst,

    // L1
    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  write_ready,
    input logic                  merge_ready,
    input logic [WORD_WIDTH-1:0] merge_resp_data,
    input logic                  merge_write_done,

    // Miss handling
    input logic                       getm_ready,
    input logic                       grant_valid,
    input logic [LINE_ADDR_WIDTH-1:0] grant_line,
    input logic [      SET_WIDTH-1:0] grant_set,
    input logic [      WAY_WIDTH-1:0] grant_way,
    input logic                       lost_valid,
    input logic                       lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] lost_line,
    input logic                       gain_valid,
    input logic                       gain_owned,

    // Store buffer ports answered here
    flg_dc_store_if dc,
    flg_sb_coh_if   coh,

    // Tracked byte and its place in the L1
    input  logic [WORD_ADDR_WIDTH-1:0] tracked_word,
    input  logic [                2:0] tracked_byte,
    output logic [      SET_WIDTH-1:0] tracked_set,
    output logic [      WAY_WIDTH-1:0] tracked_way,
    output logic [LINE_ADDR_WIDTH-1:0] tracked_line,
    output logic [     BANK_WIDTH-1:0] tracked_bank,

    // Answers in flight
    output logic                 probe_resp_valid_q,
    output logic                 probe_tracked,
    output logic [SET_WIDTH-1:0] probe_set_q,
    output logic                 merge_resp_valid_q,
    output logic                 merge_fire,
    output logic                 merge_tracked_q,
    output logic                 merge_line,
    output logic                 merge_open,

    // Tracked line and byte
    output logic       held_owned,
    output logic       grant_tracked,
    output logic       lost_tracked,
    output logic [7:0] memory_byte,
    output logic       write_fire,
    output logic       write_place,
    output logic       write_tracked,
    output logic [7:0] write_byte,
    output logic       write_changes,
    output logic [7:0] last_written
);

  flg_sb_answers u_answers (
      .probe_resp_valid(probe_resp_valid_q),
      .merge_resp_valid(merge_resp_valid_q),
      .*
  );

  // Place the tracked line in one set and way, chosen freely by the solver
  always_ff @(posedge clk) begin
    tracked_set <= tracked_set;
    tracked_way <= tracked_way;
  end

  assign tracked_line = tracked_word[WORD_ADDR_WIDTH-1:BANK_WIDTH];
  assign tracked_bank = tracked_word[BANK_WIDTH-1:0];

  always_comb begin
    assume (tracked_set[SET_WIDTH-2:0] == tracked_line[SET_WIDTH-2:0]);
  end

  // Answer probes a cycle after they are taken, and merge reads likewise
  logic probe_fire;
  logic merge_tracked;

  assign probe_fire = dc.probe_valid && dc.probe_ready;
  assign merge_fire = dc.merge_valid && dc.merge_ready;
  assign merge_tracked = dc.merge_set == tracked_set && dc.merge_way == tracked_way &&
      dc.merge_bank == tracked_bank;

  always_ff @(posedge clk) begin
    if (rst) begin
      probe_resp_valid_q <= 1'b0;
      merge_resp_valid_q <= 1'b0;
    end else begin
      probe_resp_valid_q <= probe_fire;
      merge_resp_valid_q <= merge_fire;
    end
    probe_tracked <= dc.probe_ptag == tracked_line[LINE_ADDR_WIDTH-1:TagShift] &&
        dc.probe_set[SET_WIDTH-2:0] == tracked_line[SET_WIDTH-2:0];
    merge_tracked_q <= merge_tracked;
    probe_set_q <= dc.probe_set;
  end

  // Model the tracked line: held in E or M (owned), in S, or absent
  // A loss reaches the store buffer in the cycle the L1 gives the line up, and another agent
  // may then write the byte, which leaves it with a value that no tracked store carries. A
  // lane write in the cycle of the loss lands before the line is given up.
  logic held_shared;
  logic getm_out;

  assign lost_tracked  = lost_valid && lost_line == tracked_line;
  assign grant_tracked = grant_valid && grant_line == tracked_line;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_owned  <= 1'b0;
      held_shared <= 1'b0;
      getm_out    <= 1'b0;
    end else begin
      if (coh.getm_valid && coh.getm_ready && coh.getm_line == tracked_line) getm_out <= 1'b1;
      else if (grant_tracked) getm_out <= 1'b0;
      if (grant_tracked) begin
        held_owned  <= 1'b1;
        held_shared <= 1'b0;
      end else if (lost_tracked) begin
        held_owned  <= 1'b0;
        held_shared <= 1'b0;
      end else if (gain_valid && !held_owned && !held_shared) begin
        held_owned  <= gain_owned;
        held_shared <= !gain_owned;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!grant_tracked || getm_out);
      assume (!grant_valid || grant_tracked ||
              grant_set != tracked_set || grant_way != tracked_way);
      if (grant_tracked) assume (grant_set == tracked_set && grant_way == tracked_way);
      assume (!(grant_valid && lost_valid && grant_line == lost_line));
      assume (!(gain_valid && lost_tracked));
      assume (grant_set[SET_WIDTH-2:0] == grant_line[SET_WIDTH-2:0]);
    end
  end

  // Answer a probe of the tracked line from the model, and no other probe with its place. A
  // line is found in its own set or in the alias set.
  always_comb begin
    if (!rst && probe_resp_valid_q) begin
      assume (probe_resp_set[SET_WIDTH-2:0] == probe_set_q[SET_WIDTH-2:0]);
      if (probe_tracked) begin
        assume (probe_resp_hit == (held_owned || held_shared));
        if (probe_resp_hit) begin
          assume (probe_resp_set == tracked_set && probe_resp_way == tracked_way);
          if (held_owned)
            assume (probe_resp_state == LINE_EXCLUSIVE || probe_resp_state == LINE_MODIFIED);
            else assume (probe_resp_state == LINE_SHARED);
        end
      end else if (probe_resp_hit) begin
        assume (probe_resp_set != tracked_set || probe_resp_way != tracked_way);
      end
    end
  end

  // Return the L1's byte to a merge read of its lane
  always_comb begin
    if (!rst && merge_resp_valid_q && merge_tracked_q)
      assume (merge_resp_data[8*tracked_byte+:8] == memory_byte);
  end

  // Keep the line while a merge is between its read and its write
  assign merge_line = dc.merge_set == tracked_set && dc.merge_way == tracked_way;

  always_ff @(posedge clk) begin
    if (rst) merge_open <= 1'b0;
    else if (merge_fire && merge_line) merge_open <= 1'b1;
    else if (merge_write_done) merge_open <= 1'b0;
  end

  always_comb begin
    if (!rst && (merge_open || (merge_fire && merge_line))) assume (!lost_tracked);
  end

  // Watch L1 writes of the tracked byte
  assign write_fire = dc.write_valid && dc.write_ready;
  assign write_place = dc.write_set == tracked_set && dc.write_way == tracked_way;
  assign write_tracked = write_fire && write_place && dc.write_bank == tracked_bank &&
      dc.write_lane_mask[tracked_byte[2]];
  assign write_byte = dc.write_data[8*tracked_byte+:8];
  assign write_changes = write_tracked && write_byte != memory_byte;

  always_ff @(posedge clk) begin
    if (rst) begin
      memory_byte  <= '0;
      last_written <= '0;
    end else begin
      if (lost_tracked) memory_byte <= FOREIGN_VALUE;
      else if (write_tracked) memory_byte <= write_byte;
      if (write_changes) last_written <= write_byte;
    end
  end

endmodule

// Committed store delivery proof

module flg_sq_sb_formal
  import flg_pkg::*;
#(
    parameter  int CHECK        = 0,
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 4,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int TagShift     = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH
) (
    input logic clk,
    input logic rst,

    // Core
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence,
    input logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,

    input logic                        sta_issue_valid,
    input logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    input logic [            XLEN-1:0] sta_issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,
    input logic                        std_issue_valid,
    input logic [    SqIndexWidth-1:0] std_issue_sq_index,

    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic                          flush_valid,
    input logic [        SqPosWidth-1:0] flush_sq_tail,

    // DTLB
    input logic                 tlb_page_fault,
    input logic                 tlb_access_fault,
    input logic [PPN_WIDTH-1:0] tlb_ppn,

    // L1
    input logic                  probe_ready,
    input logic                  probe_resp_hit,
    input logic [ SET_WIDTH-1:0] probe_resp_set,
    input logic [ WAY_WIDTH-1:0] probe_resp_way,
    input logic [           2:0] probe_resp_state,
    input logic                  write_ready,
    input logic                  merge_ready,
    input logic [WORD_WIDTH-1:0] merge_resp_data,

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
    input logic                       gain_owned
);

  localparam logic [7:0] ForeignValue = 8'hff;
  localparam int IdWidth = 5;
  localparam int IdCount = 1 << IdWidth;

  flg_dc_store_if dc ();
  flg_sb_coh_if coh ();

  // Abstract L1 and miss handling answers
  logic probe_resp_valid_q;
  logic merge_resp_valid_q;

  assign dc.probe_ready      = probe_ready;
  assign dc.probe_resp_valid = probe_resp_valid_q;
  assign dc.probe_resp_hit   = probe_resp_hit;
  assign dc.probe_resp_set   = probe_resp_set;
  assign dc.probe_resp_way   = probe_resp_way;
  assign dc.probe_resp_state = probe_resp_state;
  assign dc.write_ready      = write_ready;
  assign dc.merge_ready      = merge_ready;
  assign dc.merge_resp_valid = merge_resp_valid_q;
  assign dc.merge_resp_data  = merge_resp_data;
  assign coh.getm_ready      = getm_ready;
  assign coh.grant_valid     = grant_valid;
  assign coh.grant_line      = grant_line;
  assign coh.grant_set       = grant_set;
  assign coh.grant_way       = grant_way;
  assign coh.grant_error     = 1'b0;
  assign coh.lost_valid      = lost_valid;
  assign coh.lost_snoop      = lost_snoop;
  assign coh.lost_line       = lost_line;
  assign coh.put_error       = 1'b0;
  assign coh.snoop_waiting   = 1'b0;
  assign coh.snoop_line      = '0;

  // Play the core around the SQ
  logic                       started;
  logic [WORD_ADDR_WIDTH-1:0] tracked_word;
  logic [                2:0] tracked_byte;
  logic                       sq_drained;
  logic [        IdCount-1:0] committed_ids;
  logic [                7:0] youngest_committed;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sq_core_env #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES),
      .IdWidth   (IdWidth)
  ) u_env (
      .sq_tail    (),
      .next_id    (),
      .live       (),
      .wrap       (),
      .fence      (),
      .entry_id   (),
      .addr_issued(),
      .data_issued(),
      .done       (),
      .faulted    (),
      .covers     (),
      .commit_pos (),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Place the tracked byte in one set and way of the L1, chosen freely by the solver
  logic [      SET_WIDTH-1:0] tracked_set;
  logic [      WAY_WIDTH-1:0] tracked_way;
  logic [LINE_ADDR_WIDTH-1:0] tracked_line;
  logic [     BANK_WIDTH-1:0] tracked_bank;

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
  logic                 probe_fire;
  logic                 probe_tracked;
  logic [SET_WIDTH-1:0] probe_set_q;
  logic                 merge_fire;
  logic                 merge_tracked;
  logic                 merge_tracked_q;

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
  // may then write the byte, which leaves it with a value that no tracked store carries.
  logic       held_owned;
  logic       held_shared;
  logic       getm_out;
  logic       lost_tracked;
  logic       grant_tracked;
  logic [7:0] memory_byte;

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

  // Answer a probe of the tracked line from the model, and no other probe with its place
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
  logic merge_line;
  logic merge_open;

  assign merge_line = dc.merge_set == tracked_set && dc.merge_way == tracked_way;

  always_ff @(posedge clk) begin
    if (rst) merge_open <= 1'b0;
    else if (merge_fire && merge_line) merge_open <= 1'b1;
    else if (u_env.u_sq.u_sb.u_drain.merge_write_fire) merge_open <= 1'b0;
  end

  always_comb begin
    if (!rst && (merge_open || (merge_fire && merge_line))) assume (!lost_tracked);
  end

  // Watch L1 writes of the tracked byte
  logic       write_fire;
  logic       write_tracked;
  logic       write_changes;
  logic [7:0] write_byte;
  logic [7:0] last_written;

  assign write_fire = dc.write_valid && dc.write_ready;
  assign write_tracked = write_fire && dc.write_set == tracked_set &&
      dc.write_way == tracked_way && dc.write_bank == tracked_bank &&
      dc.write_lane_mask[tracked_byte[2]];
  assign write_byte = dc.write_data[8*tracked_byte+:8];
  assign write_changes = write_tracked && write_byte != memory_byte;

  always_ff @(posedge clk) begin
    if (rst) begin
      memory_byte  <= '0;
      last_written <= '0;
    end else begin
      if (lost_tracked) memory_byte <= ForeignValue;
      else if (write_tracked) memory_byte <= write_byte;
      if (write_changes) last_written <= write_byte;
    end
  end

  // A write that changes the byte carries a committed store to it that is younger than every
  // store written earlier, so no store is written twice or after a younger one
  always_comb begin
    if (CHECK == 0 && !rst && write_changes) begin
      a_store_once_in_order :
      assert (write_byte > last_written && write_byte < 8'(IdCount) &&
              committed_ids[write_byte[IdWidth-1:0]]);
    end
  end

  // Once no committed store is left in the SQ or the store buffer, the youngest committed
  // store to the byte is the last one written
  always_comb begin
    if (CHECK == 1 && !rst && started) begin
      a_store_reaches : assert (!sq_drained || last_written == youngest_committed);
    end
  end

  // Reach a write of a committed store, and one of a store that coalesced with an older one
  logic coalesced;

  always_ff @(posedge clk) begin
    if (rst) coalesced <= 1'b0;
    else if (u_env.u_sq.u_sb.u_entries.push_coalesce && u_env.u_sq.u_sb.push_line == tracked_line)
      coalesced <= 1'b1;
  end

  always_comb begin
    if (CHECK == 2 && !rst) begin
      c_store_write : cover (write_changes);
      c_coalesced_write : cover (coalesced && write_changes);
    end
  end

endmodule

// Committed store delivery proof

module flg_sq_sb_formal
  import flg_pkg::*;
#(
    parameter  int CHECK        = 0,
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 4,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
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

  localparam int IdWidth = 5;
  localparam int IdCount = 1 << IdWidth;

  flg_dc_store_if dc ();
  flg_sb_coh_if coh ();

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

  // Answer the store buffer as the L1 would for the tracked line
  logic [LINE_ADDR_WIDTH-1:0] tracked_line;
  logic                       write_changes;
  logic [                7:0] write_byte;
  logic [                7:0] last_written;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sb_l1_env u_l1 (
      .merge_write_done  (u_env.u_sq.u_sb.u_drain.merge_write_fire),
      .tracked_set       (),
      .tracked_way       (),
      .tracked_bank      (),
      .probe_resp_valid_q(),
      .probe_tracked     (),
      .probe_set_q       (),
      .merge_resp_valid_q(),
      .merge_fire        (),
      .merge_tracked_q   (),
      .merge_line        (),
      .merge_open        (),
      .held_owned        (),
      .grant_tracked     (),
      .lost_tracked      (),
      .memory_byte       (),
      .write_fire        (),
      .write_place       (),
      .write_tracked     (),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

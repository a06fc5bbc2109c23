// Store-to-load forwarding selection proof

module flg_stlf_formal
  import flg_pkg::*;
#(
    parameter  bit COVER        = 1'b0,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 16,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int SbRankWidth  = $clog2(SB_ENTRIES),
    localparam int LineBits     = LINE_BYTES * 8
) (
    input logic clk,
    input logic rst,

    input logic [SQ_ENTRIES-1:0]                      sq_valid,
    input logic [SQ_ENTRIES-1:0]                      sq_wrap,
    input logic [SQ_ENTRIES-1:0]                      sq_addr_valid,
    input logic [SQ_ENTRIES-1:0]                      sq_data_ready,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask,
    input logic [SQ_ENTRIES-1:0][     WORD_WIDTH-1:0] sq_data,
    input logic [SqPosWidth-1:0]                      sq_head,
    input logic [SqPosWidth-1:0]                      sq_tail,
    input logic [SQ_ENTRIES-1:0]                      sq_addr2_valid,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2,

    input logic                       resolve_valid,
    input logic                       resolve_forwards,
    input logic                       resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [     SqPosWidth-1:0] resolve_pos,

    input logic [SB_ENTRIES-1:0]                      sb_valid,
    input logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_data,
    input logic [SB_ENTRIES-1:0][    SbRankWidth-1:0] sb_rank,

    input logic                         tlb_valid,
    input logic [PAGE_OFFSET_WIDTH-1:0] tlb_page_offset,
    input logic [   BYTES_PER_WORD-1:0] tlb_byte_mask,
    input logic [       SqPosWidth-1:0] tlb_sq_tail,
    input logic                         data_valid,
    input logic [         PA_WIDTH-1:0] data_pa
);

  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) port ();

  logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] sb_older;

  assign port.tlb_valid       = tlb_valid;
  assign port.tlb_page_offset = tlb_page_offset;
  assign port.tlb_byte_mask   = tlb_byte_mask;
  assign port.tlb_sq_tail     = tlb_sq_tail;
  assign port.data_valid      = data_valid;
  assign port.data_pa         = data_pa;

  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (sq_valid),
      .sq_wrap          (sq_wrap),
      .sq_addr_valid    (sq_addr_valid),
      .sq_data_ready    (sq_data_ready),
      .sq_word          (sq_word),
      .sq_byte_mask     (sq_byte_mask),
      .sq_data          (sq_data),
      .sq_head          (sq_head),
      .sq_addr2_valid   (sq_addr2_valid),
      .sq_word2         (sq_word2),
      .sq_byte_mask2    (sq_byte_mask2),
      .resolve_valid    (resolve_valid),
      .resolve_forwards (resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (1'b0),
      .ahead_page_word  ('0),
      .ahead_byte_mask  ('0),
      .ahead_pos        ('0),
      .sb_valid         (sb_valid),
      .sb_line          (sb_line),
      .sb_byte_mask     (sb_byte_mask),
      .sb_data          (sb_data),
      .sb_older         (sb_older),
      .port             (port)
  );

  // Start in reset
  logic started;

  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  // Pick one byte of the load to check
  logic [2:0] tracked;

  always_ff @(posedge clk) tracked <= tracked;

  // Constrain the SQ and store buffer views and find the youngest older store to the byte
  logic                         tlb_valid_q;
  logic [PAGE_OFFSET_WIDTH-1:0] load_offset_q;
  logic [   BYTES_PER_WORD-1:0] load_mask_q;
  logic                         ref_sq_hit;
  logic                         ref_sq_ready;
  logic                         ref_sq_second;
  logic                         ref_sq_announced;
  logic [                  7:0] ref_sq_byte;
  logic                         ref_sb_hit;
  logic [                  7:0] ref_sb_byte;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sq_view_env #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_env (
      .tracked_word(data_pa[PA_WIDTH-1:3]),
      .tracked_lane(tracked),
      .load_tail_q (),
      .late_resolve(),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Keep the page offset from TLB to DATA
  always_comb begin
    if (!rst && tlb_valid_q) assume (data_pa[PAGE_OFFSET_WIDTH-1:0] == load_offset_q);
  end

  // Register the expected result with the WB stage
  logic       expect_valid;
  logic       expect_store;
  logic       expect_wait;
  logic [7:0] expect_byte;

  always_ff @(posedge clk) begin
    if (rst) expect_valid <= 1'b0;
    else expect_valid <= data_valid && tlb_valid_q;
    expect_store <= load_mask_q[tracked] && (ref_sq_hit || ref_sb_hit);
    expect_wait  <= load_mask_q[tracked] && ref_sq_hit && !ref_sq_ready;
    expect_byte  <= ref_sq_hit ? ref_sq_byte : ref_sb_byte;
  end

  // A load that completes takes the byte from the youngest older store, or from the L1 when no
  // store writes it, and a load whose youngest older store has no data yet waits
  always_comb begin
    if (!rst && expect_valid) begin
      a_forward_youngest :
      assert (port.wb_wait || !expect_store ||
              (port.wb_fwd_mask[tracked] && port.wb_fwd_data[8*tracked+:8] == expect_byte));
      a_coherent_value : assert (port.wb_wait || expect_store || !port.wb_fwd_mask[tracked]);
      a_wait_for_data : assert (!expect_wait || port.wb_wait);
    end
  end

  // Reach forwards from a split store's second part and from a store that resolved in the
  // load's TLB stage
  logic expect_second;
  logic expect_announced;

  always_ff @(posedge clk) begin
    expect_second    <= load_mask_q[tracked] && ref_sq_hit && ref_sq_second;
    expect_announced <= load_mask_q[tracked] && ref_sq_hit && ref_sq_announced;
  end

  always_comb begin
    if (COVER && !rst && expect_valid && !port.wb_wait) begin
      c_second_part : cover (expect_second && port.wb_fwd_mask[tracked]);
      c_resolved_beside : cover (expect_announced && port.wb_fwd_mask[tracked]);
    end
  end

endmodule

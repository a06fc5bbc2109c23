// Store-to-load forwarding selection proof

module flg_stlf_formal
  import flg_pkg::*;
#(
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

  // Split stores and a store resolving beside the TLB stage are left to simulation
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
      .sq_addr2_valid   ('0),
      .sq_word2         ('0),
      .sq_byte_mask2    ('0),
      .resolve_valid    (1'b0),
      .resolve_forwards (1'b0),
      .resolve_second   (1'b0),
      .resolve_word     ('0),
      .resolve_byte_mask('0),
      .resolve_pos      ('0),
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

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Order the store buffer entries by a distinct rank, lower is older
  always_comb begin
    for (int a = 0; a < SB_ENTRIES; a++) begin
      for (int b = 0; b < SB_ENTRIES; b++) begin
        sb_older[a][b] = sb_rank[a] < sb_rank[b];
        if (a != b && sb_valid[a] && sb_valid[b]) assume (sb_rank[a] != sb_rank[b]);
      end
    end
  end

  // Hold the SQ as a ring from head to tail, with every entry's wrap bit its position's, and
  // the load's recorded tail between them. No store older than the load resolves or leaves
  // between its TLB and DATA stages, because the ordering check owns a store that resolves
  // then.
  logic [SqPosWidth-1:0] occupancy;
  logic [SqPosWidth-1:0] load_distance;

  assign occupancy = sq_tail - sq_head;
  assign load_distance = tlb_sq_tail - sq_head;

  always_comb begin
    if (!rst) begin
      assume (occupancy <= SqPosWidth'(SQ_ENTRIES));
      if (tlb_valid) assume (load_distance <= occupancy);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        logic [SqPosWidth-1:0] position;
        position = {sq_wrap[entry], SqIndexWidth'(entry)};
        assume (sq_valid[entry] == (SqPosWidth'(position - sq_head) < occupancy));
        assume (!sq_addr_valid[entry] || sq_valid[entry]);
      end
    end
  end

  logic [       SQ_ENTRIES-1:0]                      sq_valid_q;
  logic [       SQ_ENTRIES-1:0]                      sq_wrap_q;
  logic [       SQ_ENTRIES-1:0]                      sq_addr_valid_q;
  logic [       SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word_q;
  logic [       SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask_q;
  logic [       SqPosWidth-1:0]                      sq_head_q;
  logic                                              tlb_valid_q;
  logic [PAGE_OFFSET_WIDTH-1:0]                      load_offset_q;
  logic [   BYTES_PER_WORD-1:0]                      load_mask_q;
  logic [       SqPosWidth-1:0]                      load_tail_q;

  always_ff @(posedge clk) begin
    sq_valid_q      <= sq_valid;
    sq_wrap_q       <= sq_wrap;
    sq_addr_valid_q <= sq_addr_valid;
    sq_word_q       <= sq_word;
    sq_byte_mask_q  <= sq_byte_mask;
    sq_head_q       <= sq_head;
    load_offset_q   <= tlb_page_offset;
    load_mask_q     <= tlb_byte_mask;
    load_tail_q     <= tlb_sq_tail;
    if (rst) tlb_valid_q <= 1'b0;
    else tlb_valid_q <= tlb_valid;
  end

  always_comb begin
    if (!rst && tlb_valid_q) begin
      assume (sq_head == sq_head_q);
      assume (data_pa[PAGE_OFFSET_WIDTH-1:0] == load_offset_q);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        logic [SqPosWidth-1:0] position;
        position = {sq_wrap[entry], SqIndexWidth'(entry)};
        if (sq_valid_q[entry] || (sq_valid[entry] &&
                                  SqPosWidth'(position - sq_head) < SqPosWidth'(load_tail_q - sq_head))) begin
          assume (sq_valid[entry] == sq_valid_q[entry]);
          assume (sq_wrap[entry] == sq_wrap_q[entry]);
          assume (sq_addr_valid[entry] == sq_addr_valid_q[entry]);
          assume (sq_word[entry] == sq_word_q[entry]);
          assume (sq_byte_mask[entry] == sq_byte_mask_q[entry]);
        end
      end
    end
  end

  // Pick one byte of the load to check
  logic [2:0] tracked;

  always_ff @(posedge clk) tracked <= tracked;

  // Find the youngest older store that writes the byte, first in the SQ, then in the SB
  logic                   ref_sq_hit;
  logic                   ref_sq_ready;
  logic [            7:0] ref_sq_byte;
  logic [ SqPosWidth-1:0] ref_sq_distance;
  logic                   ref_sb_hit;
  logic [            7:0] ref_sb_byte;
  logic [SbRankWidth-1:0] ref_sb_rank;
  logic [ BANK_WIDTH-1:0] load_bank;

  assign load_bank = data_pa[LINE_OFFSET_WIDTH-1:3];

  always_comb begin
    ref_sq_hit = 1'b0;
    ref_sq_ready = 1'b0;
    ref_sq_byte = '0;
    ref_sq_distance = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SqPosWidth-1:0] position;
      logic [SqPosWidth-1:0] distance;
      position = {sq_wrap[entry], SqIndexWidth'(entry)};
      distance = load_tail_q - position;
      if (sq_valid[entry] && sq_addr_valid[entry] &&
          SqPosWidth'(position - sq_head) < SqPosWidth'(load_tail_q - sq_head) &&
          sq_word[entry] == data_pa[PA_WIDTH-1:3] && sq_byte_mask[entry][tracked] &&
          load_mask_q[tracked] && (!ref_sq_hit || distance < ref_sq_distance)) begin
        ref_sq_hit = 1'b1;
        ref_sq_distance = distance;
        ref_sq_ready = sq_data_ready[entry];
        ref_sq_byte = sq_data[entry][8*tracked+:8];
      end
    end

    ref_sb_hit  = 1'b0;
    ref_sb_byte = '0;
    ref_sb_rank = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (sb_valid[entry] && sb_line[entry] == data_pa[PA_WIDTH-1:LINE_OFFSET_WIDTH] &&
          sb_byte_mask[entry][{load_bank, tracked}] && load_mask_q[tracked] &&
          (!ref_sb_hit || sb_rank[entry] > ref_sb_rank)) begin
        ref_sb_hit  = 1'b1;
        ref_sb_rank = sb_rank[entry];
        ref_sb_byte = sb_data[entry][8*{load_bank, tracked}+:8];
      end
    end
  end

  // Register the expected result with the WB stage
  logic       expect_valid;
  logic       expect_store;
  logic       expect_wait;
  logic [7:0] expect_byte;

  always_ff @(posedge clk) begin
    if (rst) expect_valid <= 1'b0;
    else expect_valid <= data_valid && tlb_valid_q;
    expect_store <= ref_sq_hit || ref_sb_hit;
    expect_wait  <= ref_sq_hit && !ref_sq_ready;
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

endmodule

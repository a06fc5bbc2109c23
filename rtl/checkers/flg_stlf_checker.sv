// Store-to-load forwarding selection checker

module flg_stlf_checker
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    parameter  int SB_ENTRIES   = 16,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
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
    input logic [SQ_ENTRIES-1:0]                      sq_addr2_valid,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2,
    input logic [SqPosWidth-1:0]                      sq_head,

    input logic [SB_ENTRIES-1:0]                      sb_valid,
    input logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_data,
    input logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] sb_older,

    input logic                      tlb_valid,
    input logic [BYTES_PER_WORD-1:0] tlb_byte_mask,
    input logic [    SqPosWidth-1:0] tlb_sq_tail,
    input logic                      data_valid,
    input logic [      PA_WIDTH-1:0] data_pa,
    input logic [BYTES_PER_WORD-1:0] wb_fwd_mask,
    input logic [    WORD_WIDTH-1:0] wb_fwd_data,
    input logic                      wb_wait
);

  // Place a queue position on a line of 2 x SQ_ENTRIES
  function automatic int linear(input logic [SqPosWidth-1:0] position);
    return position[SqIndexWidth] ? SQ_ENTRIES + int'(position[SqIndexWidth-1:0]) :
        int'(position[SqIndexWidth-1:0]);
  endfunction

  function automatic int distance(input logic [SqPosWidth-1:0] from,
                                  input logic [SqPosWidth-1:0] to);
    return (linear(to) - linear(from) + 2 * SQ_ENTRIES) % (2 * SQ_ENTRIES);
  endfunction

  // Keep the load's TLB-stage fields and the SQ view of that cycle
  logic                                           tlb_valid_q;
  logic [BYTES_PER_WORD-1:0]                      load_mask_q;
  logic [    SqPosWidth-1:0]                      load_tail_q;
  logic [    SQ_ENTRIES-1:0]                      sq_valid_q;
  logic [    SQ_ENTRIES-1:0]                      sq_addr_valid_q;
  logic [    SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word_q;
  logic [    SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask_q;
  logic [    SQ_ENTRIES-1:0]                      sq_addr2_valid_q;
  logic [    SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2_q;
  logic [    SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2_q;
  logic [    SqPosWidth-1:0]                      sq_head_q;

  always_ff @(posedge clk) begin
    if (rst) tlb_valid_q <= 1'b0;
    else tlb_valid_q <= tlb_valid;
    load_mask_q      <= tlb_byte_mask;
    load_tail_q      <= tlb_sq_tail;
    sq_valid_q       <= sq_valid;
    sq_addr_valid_q  <= sq_addr_valid;
    sq_word_q        <= sq_word;
    sq_byte_mask_q   <= sq_byte_mask;
    sq_addr2_valid_q <= sq_addr2_valid;
    sq_word2_q       <= sq_word2;
    sq_byte_mask2_q  <= sq_byte_mask2;
    sq_head_q        <= sq_head;
  end

  // Check a load only when no store older than it resolved or left between its TLB and DATA
  // stages, because the pipe replays the load in that case
  logic                  view_stable;
  logic [SQ_ENTRIES-1:0] older;

  always_comb begin
    view_stable = sq_head == sq_head_q;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SqPosWidth-1:0] position;
      position = {sq_wrap[entry], SqIndexWidth'(entry)};
      older[entry] = sq_valid[entry] &&
          distance(sq_head, position) < distance(sq_head, load_tail_q);
      if ((older[entry] || sq_valid_q[entry]) &&
          (sq_valid[entry] != sq_valid_q[entry] || sq_addr_valid[entry] != sq_addr_valid_q[entry] ||
           sq_word[entry] != sq_word_q[entry] || sq_byte_mask[entry] != sq_byte_mask_q[entry] ||
           sq_addr2_valid[entry] != sq_addr2_valid_q[entry] ||
           sq_word2[entry] != sq_word2_q[entry] || sq_byte_mask2[entry] != sq_byte_mask2_q[entry]))
        view_stable = 1'b0;
    end
  end

  // Find each byte's youngest older store, first in the SQ, then in the store buffer
  logic [BYTES_PER_WORD-1:0] expect_store;
  logic [BYTES_PER_WORD-1:0] expect_wait;
  logic [    WORD_WIDTH-1:0] expect_data;
  logic [    BANK_WIDTH-1:0] load_bank;

  assign load_bank = data_pa[LINE_OFFSET_WIDTH-1:3];

  always_comb begin
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      logic sq_found;
      int sq_best;
      logic sb_found;
      logic [SB_ENTRIES-1:0] sb_candidates;

      sq_found = 1'b0;
      sq_best = 0;
      expect_store[b] = 1'b0;
      expect_wait[b] = 1'b0;
      expect_data[8*b+:8] = '0;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        int gap;
        gap = distance({sq_wrap[entry], SqIndexWidth'(entry)}, load_tail_q);
        if (older[entry] && load_mask_q[b] && (!sq_found || gap < sq_best) &&
            ((sq_addr_valid[entry] && sq_word[entry] == data_pa[PA_WIDTH-1:3] &&
              sq_byte_mask[entry][b]) ||
             (sq_addr2_valid[entry] && sq_word2[entry] == data_pa[PA_WIDTH-1:3] &&
              sq_byte_mask2[entry][b]))) begin
          sq_found = 1'b1;
          sq_best = gap;
          expect_wait[b] = !sq_data_ready[entry];
          expect_data[8*b+:8] = sq_data[entry][8*b+:8];
        end
      end

      for (int entry = 0; entry < SB_ENTRIES; entry++)
      sb_candidates[entry] = sb_valid[entry] &&
            sb_line[entry] == data_pa[PA_WIDTH-1:LINE_OFFSET_WIDTH] &&
            sb_byte_mask[entry][{load_bank, 3'(b)}] && load_mask_q[b];
      sb_found = 1'b0;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        logic youngest;
        youngest = sb_candidates[entry];
        for (int other = 0; other < SB_ENTRIES; other++)
        if (other != entry && sb_candidates[other] && !sb_older[other][entry]) youngest = 1'b0;
        if (youngest && !sq_found) begin
          sb_found = 1'b1;
          expect_data[8*b+:8] = sb_data[entry][8*{load_bank, 3'(b)}+:8];
        end
      end
      expect_store[b] = sq_found || sb_found;
    end
  end

  // Register the expectation with the WB stage
  logic                      check_valid;
  logic [BYTES_PER_WORD-1:0] check_store;
  logic [BYTES_PER_WORD-1:0] check_wait;
  logic [    WORD_WIDTH-1:0] check_data;

  always_ff @(posedge clk) begin
    if (rst) check_valid <= 1'b0;
    else check_valid <= data_valid && tlb_valid_q && view_stable;
    check_store <= expect_store;
    check_wait  <= expect_wait;
    check_data  <= expect_data;
  end

  // Count the checked loads and the bytes they took from stores
  int unsigned checked_loads;
  int unsigned checked_store_bytes;

  always_ff @(posedge clk) begin
    if (rst) begin
      checked_loads <= 0;
      checked_store_bytes <= 0;
    end else if (check_valid && !wb_wait) begin
      checked_loads <= checked_loads + 1;
      checked_store_bytes <= checked_store_bytes + $countones(check_store);
    end
  end

  final
    $display(
        "stlf checker: %0d loads checked, %0d bytes from older stores",
        checked_loads,
        checked_store_bytes
    );

  // A completing load takes each byte from its youngest older store, or from the L1 when no
  // store writes it, and a load whose youngest older store has no data waits
  for (genvar b = 0; b < BYTES_PER_WORD; b++) begin : g_byte
    a_forward_youngest :
    assert property (@(posedge clk) disable iff (rst)
        check_valid && !wb_wait && check_store[b] |->
        wb_fwd_mask[b] && wb_fwd_data[8*b+:8] == check_data[8*b+:8])
    else $error("forwarding: byte %0d did not come from its youngest older store", b);

    a_coherent_value :
    assert property (@(posedge clk) disable iff (rst)
        check_valid && !wb_wait && !check_store[b] |-> !wb_fwd_mask[b])
    else $error("forwarding: byte %0d was forwarded with no older store to it", b);

    a_wait_for_data :
    assert property (@(posedge clk) disable iff (rst) check_valid && check_wait[b] |-> wb_wait)
    else $error("forwarding: byte %0d went ahead of its store's data", b);
  end

endmodule

bind flg_stlf flg_stlf_checker #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .SB_ENTRIES(SB_ENTRIES)
) u_stlf_checker (
    .clk           (clk),
    .rst           (rst),
    .sq_valid      (sq_valid),
    .sq_wrap       (sq_wrap),
    .sq_addr_valid (sq_addr_valid),
    .sq_data_ready (sq_data_ready),
    .sq_word       (sq_word),
    .sq_byte_mask  (sq_byte_mask),
    .sq_data       (sq_data),
    .sq_addr2_valid(sq_addr2_valid),
    .sq_word2      (sq_word2),
    .sq_byte_mask2 (sq_byte_mask2),
    .sq_head       (sq_head),
    .sb_valid      (sb_valid),
    .sb_line       (sb_line),
    .sb_byte_mask  (sb_byte_mask),
    .sb_data       (sb_data),
    .sb_older      (sb_older),
    .tlb_valid     (port.tlb_valid),
    .tlb_byte_mask (port.tlb_byte_mask),
    .tlb_sq_tail   (port.tlb_sq_tail),
    .data_valid    (port.data_valid),
    .data_pa       (port.data_pa),
    .wb_fwd_mask   (port.wb_fwd_mask),
    .wb_fwd_data   (port.wb_fwd_data),
    .wb_wait       (port.wb_wait)
);

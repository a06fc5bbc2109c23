// Store-to-load forwarding port

module flg_stlf
  import flg_pkg::*;
#(
    parameter int SQ_ENTRIES = 48,
    parameter int SB_ENTRIES = 16,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth = SqIndexWidth + 1,
    localparam int LineBits = LINE_BYTES * 8
) (
    input logic clk,
    input logic rst,

    // Store queue view
    input logic [SQ_ENTRIES-1:0]                      sq_valid,
    input logic [SQ_ENTRIES-1:0]                      sq_wrap,
    input logic [SQ_ENTRIES-1:0]                      sq_addr_valid,
    input logic [SQ_ENTRIES-1:0]                      sq_data_ready,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask,
    input logic [SQ_ENTRIES-1:0][     WORD_WIDTH-1:0] sq_data,
    input logic [SqPosWidth-1:0]                      sq_head,

    // Second parts of split stores, which share the entry's data
    input logic [SQ_ENTRIES-1:0]                      sq_addr2_valid,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2,

    // Store address resolving in this cycle, either part of a split store
    input logic                       resolve_valid,
    input logic                       resolve_forwards,
    input logic                       resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [     SqPosWidth-1:0] resolve_pos,

    // Store address that can resolve in the next cycle
    input logic                       ahead_valid,
    input logic [PAGE_WORD_WIDTH-1:0] ahead_page_word,
    input logic [ BYTES_PER_WORD-1:0] ahead_byte_mask,
    input logic [     SqPosWidth-1:0] ahead_pos,

    // Store buffer view
    input logic [SB_ENTRIES-1:0]                      sb_valid,
    input logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_data,
    input logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] sb_older,

    flg_stlf_if.stlf port
);

  localparam int PageWordWidth = PAGE_OFFSET_WIDTH - 3;
  localparam int WideEntries = 2 * SQ_ENTRIES;

  // Highest and lowest set bit as one-hot, with log-depth prefix ORs
  function automatic logic [WideEntries-1:0] highest_one(input logic [WideEntries-1:0] value);
    logic [WideEntries-1:0] above;
    above = value;
    for (int shift = 1; shift < WideEntries; shift = shift * 2) above = above | (above >> shift);
    return value & ~(above >> 1);
  endfunction

  function automatic logic [WideEntries-1:0] lowest_one(input logic [WideEntries-1:0] value);
    logic [WideEntries-1:0] below;
    below = value;
    for (int shift = 1; shift < WideEntries; shift = shift * 2) below = below | (below << shift);
    return value & ~(below << 1);
  endfunction

  // Entries below the head index are younger than those at or above it
  logic [SQ_ENTRIES-1:0] below_head;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    below_head[entry] = SqIndexWidth'(entry) < sq_head[SqIndexWidth-1:0];
  end

  function automatic logic [SQ_ENTRIES-1:0] pick_youngest(input logic [SQ_ENTRIES-1:0] candidates);
    logic [WideEntries-1:0] pick;
    pick = highest_one({candidates & below_head, candidates & ~below_head});
    return pick[WideEntries-1:SQ_ENTRIES] | pick[SQ_ENTRIES-1:0];
  endfunction

  function automatic logic [SQ_ENTRIES-1:0] pick_oldest(input logic [SQ_ENTRIES-1:0] candidates);
    logic [WideEntries-1:0] pick;
    pick = lowest_one({candidates & below_head, candidates & ~below_head});
    return pick[WideEntries-1:SQ_ENTRIES] | pick[SQ_ENTRIES-1:0];
  endfunction

  function automatic logic [SqPosWidth-1:0] encode_pos(input logic [SQ_ENTRIES-1:0] onehot);
    logic [SqPosWidth-1:0] pos;
    pos = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    if (onehot[entry]) pos = pos | {sq_wrap[entry], SqIndexWidth'(entry)};
    return pos;
  endfunction

  // Match the page offset of each part in the TLB stage
  // The store resolving in this cycle is matched as if its entry already held the address, so
  // a load one cycle behind it forwards or waits. Its fault and PMA class are left to the DATA
  // stage, where its entry shows them, to keep the PMP check off the data read enable.
  logic [BYTES_PER_WORD-1:0] tlb_load_mask;
  logic [PageWordWidth-1:0] tlb_page_word;
  logic [SQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] tlb_offset_bytes;
  logic [SQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] tlb_offset_bytes2;
  logic [SQ_ENTRIES-1:0] tlb_unready;
  logic [SqPosWidth-1:0] tlb_unready_pos;

  assign tlb_load_mask = port.tlb_byte_mask;
  assign tlb_page_word = port.tlb_page_offset[PAGE_OFFSET_WIDTH-1:3];

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic older;
      logic resolving;
      older = sq_valid[entry] && position_older(
        QUEUE_POS_MAX_WIDTH'({sq_wrap[entry], SqIndexWidth'(entry)}),
        QUEUE_POS_MAX_WIDTH'(port.tlb_sq_tail),
        SqIndexWidth
      );
      resolving = resolve_valid && resolve_pos[SqIndexWidth-1:0] == SqIndexWidth'(entry) &&
          resolve_word[PageWordWidth-1:0] == tlb_page_word;
      tlb_offset_bytes[entry] = '0;
      tlb_offset_bytes2[entry] = '0;
      if (older && sq_addr_valid[entry] && sq_word[entry][PageWordWidth-1:0] == tlb_page_word)
        tlb_offset_bytes[entry] = sq_byte_mask[entry] & tlb_load_mask;
      if (older && sq_addr2_valid[entry] && sq_word2[entry][PageWordWidth-1:0] == tlb_page_word)
        tlb_offset_bytes2[entry] = sq_byte_mask2[entry] & tlb_load_mask;
      if (older && resolving && !resolve_second)
        tlb_offset_bytes[entry] = tlb_offset_bytes[entry] | (resolve_byte_mask & tlb_load_mask);
      if (older && resolving && resolve_second)
        tlb_offset_bytes2[entry] = tlb_offset_bytes2[entry] | (resolve_byte_mask & tlb_load_mask);
      tlb_unready[entry] = |(tlb_offset_bytes[entry] | tlb_offset_bytes2[entry]) &&
          !sq_data_ready[entry];
    end
    tlb_unready_pos = encode_pos(pick_oldest(tlb_unready));
  end

  assign port.tlb_no_read = port.tlb_valid && |tlb_unready;

  // Show the resolving store to the later stages of the pipes
  assign port.resolve_valid = resolve_valid;
  assign port.resolve_forwards = resolve_forwards;
  assign port.resolve_word = resolve_word;
  assign port.resolve_byte_mask = resolve_byte_mask;
  assign port.resolve_sq_pos = resolve_pos;
  assign port.ahead_valid = ahead_valid;
  assign port.ahead_page_word = ahead_page_word;
  assign port.ahead_byte_mask = ahead_byte_mask;
  assign port.ahead_sq_pos = ahead_pos;

  // The byte mask already holds the offset within the word
  logic unused_offset;
  assign unused_offset = ^port.tlb_page_offset[2:0];

  // Register the DATA stage
  logic                                          data_stage_valid;
  logic [BYTES_PER_WORD-1:0]                     data_load_mask;
  logic [    SqPosWidth-1:0]                     data_sq_tail;
  logic [    SQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] data_offset_bytes;
  logic [    SQ_ENTRIES-1:0][BYTES_PER_WORD-1:0] data_offset_bytes2;
  logic                                          data_no_read;
  logic [    SqPosWidth-1:0]                     data_no_read_pos;

  always_ff @(posedge clk) begin
    if (rst) data_stage_valid <= 1'b0;
    else data_stage_valid <= port.tlb_valid;
  end

  always_ff @(posedge clk) begin
    if (port.tlb_valid) begin
      data_load_mask     <= tlb_load_mask;
      data_sq_tail       <= port.tlb_sq_tail;
      data_offset_bytes  <= tlb_offset_bytes;
      data_offset_bytes2 <= tlb_offset_bytes2;
      data_no_read       <= |tlb_unready;
      data_no_read_pos   <= tlb_unready_pos;
    end
  end

  // Confirm the physical match, each part on its own page
  logic [SQ_ENTRIES-1:0] sq_match;
  logic [SQ_ENTRIES-1:0] sq_match2;
  logic [SB_ENTRIES-1:0] sb_match;
  logic [BANK_WIDTH-1:0] load_bank;

  assign load_bank = port.data_pa[LINE_OFFSET_WIDTH-1:3];

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic older;
      older = sq_valid[entry] && position_older(
        QUEUE_POS_MAX_WIDTH'({sq_wrap[entry], SqIndexWidth'(entry)}),
        QUEUE_POS_MAX_WIDTH'(data_sq_tail),
        SqIndexWidth
      );
      sq_match[entry] = older && sq_addr_valid[entry] &&
          sq_word[entry][WORD_ADDR_WIDTH-1:PageWordWidth] ==
          port.data_pa[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
      sq_match2[entry] = older && sq_addr2_valid[entry] &&
          sq_word2[entry][WORD_ADDR_WIDTH-1:PageWordWidth] ==
          port.data_pa[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    sb_match[entry] = sb_valid[entry] &&
          sb_line[entry] == port.data_pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
  end

  // Select the youngest older store per byte
  logic [BYTES_PER_WORD-1:0] sq_hit;
  logic [BYTES_PER_WORD-1:0] sq_ready;
  logic [BYTES_PER_WORD-1:0] sb_hit;
  logic [BYTES_PER_WORD-1:0] fwd_mask;
  logic [BYTES_PER_WORD-1:0] wait_bytes;
  logic [    WORD_WIDTH-1:0] fwd_data;
  logic [    SQ_ENTRIES-1:0] suppliers;
  logic [    SQ_ENTRIES-1:0] blockers;

  always_comb begin
    suppliers = '0;
    blockers  = '0;
    fwd_data  = '0;
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      logic [SQ_ENTRIES-1:0] candidates;
      logic [SQ_ENTRIES-1:0] select;
      logic [SB_ENTRIES-1:0] sb_candidates;
      logic [SB_ENTRIES-1:0] sb_select;
      logic [           7:0] sq_byte;
      logic [           7:0] sb_byte;

      for (int entry = 0; entry < SQ_ENTRIES; entry++)
      candidates[entry] = (sq_match[entry] && data_offset_bytes[entry][b]) ||
          (sq_match2[entry] && data_offset_bytes2[entry][b]);
      select = pick_youngest(candidates);
      sq_hit[b] = |candidates;
      sq_ready[b] = |(select & sq_data_ready);
      sq_byte = '0;
      for (int entry = 0; entry < SQ_ENTRIES; entry++)
      if (select[entry]) sq_byte = sq_byte | sq_data[entry][8*b+:8];

      for (int entry = 0; entry < SB_ENTRIES; entry++)
      sb_candidates[entry] = sb_match[entry] && data_load_mask[b] &&
            sb_byte_mask[entry][{load_bank, 3'(b)}];
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      sb_select[entry] = sb_candidates[entry] && !(|(sb_candidates & sb_older[entry]));
      sb_hit[b] = |sb_candidates;
      sb_byte   = '0;
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      if (sb_select[entry]) sb_byte = sb_byte | sb_data[entry][8*{load_bank, 3'(b)}+:8];

      fwd_mask[b] = sq_hit[b] ? sq_ready[b] : sb_hit[b];
      wait_bytes[b] = sq_hit[b] && !sq_ready[b];
      fwd_data[8*b+:8] = sq_hit[b] ? sq_byte : sb_byte;
      if (sq_hit[b] && sq_ready[b]) suppliers = suppliers | select;
      if (wait_bytes[b]) blockers = blockers | select;
    end
  end

  // A load whose data read was suppressed must take every byte from the stores or wait
  logic                  load_wait;
  logic [SqPosWidth-1:0] load_wait_pos;

  always_comb begin
    load_wait = |blockers || (data_no_read && (data_load_mask & ~fwd_mask) != '0);
    load_wait_pos = |blockers ? encode_pos(pick_oldest(blockers)) : data_no_read_pos;
  end

  // Register the results
  logic data_live;

  assign data_live = port.data_valid && data_stage_valid;

  // Report a forward only when every forwarded byte came from the SQ. A store buffer byte is
  // older than every SQ store, so the ordering check must treat such a load as unforwarded.
  always_ff @(posedge clk) begin
    if (rst) begin
      port.wb_fwd_mask <= '0;
      port.wb_fwd_any  <= 1'b0;
      port.wb_wait     <= 1'b0;
    end else begin
      port.wb_fwd_mask <= data_live ? fwd_mask : '0;
      port.wb_fwd_any  <= data_live && |suppliers && (fwd_mask & ~sq_hit) == '0;
      port.wb_wait     <= data_live && load_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (data_live) begin
      port.wb_fwd_data    <= fwd_data;
      port.wb_fwd_oldest  <= |suppliers ? encode_pos(pick_oldest(suppliers)) : sq_head;
      port.wb_wait_sq_pos <= load_wait_pos;
    end
  end

endmodule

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

  // Encode each position bit as its own OR, so the encoder stays log-deep
  function automatic logic [SqPosWidth-1:0] encode_pos(input logic [SQ_ENTRIES-1:0] onehot);
    logic [SqPosWidth-1:0] pos;
    for (int bit_index = 0; bit_index < SqIndexWidth; bit_index++) begin
      logic [SQ_ENTRIES-1:0] has_bit;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        logic [SqIndexWidth-1:0] index;
        index = SqIndexWidth'(entry);
        has_bit[entry] = index[bit_index];
      end
      pos[bit_index] = |(onehot & has_bit);
    end
    pos[SqIndexWidth] = |(onehot & sq_wrap);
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
  logic [SQ_ENTRIES-1:0] tlb_older;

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
      tlb_older[entry] = older;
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
  logic [    SQ_ENTRIES-1:0]                     data_older;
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
      data_older         <= tlb_older;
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

  // Take the age order from the TLB stage. An entry that turns valid since then was dispatched
  // after the load and is never older, and one that leaves drops out through its valid bit.
  logic [SQ_ENTRIES-1:0]                older_first;
  logic [SQ_ENTRIES-1:0]                older_second;
  logic [SQ_ENTRIES-1:0][PPN_WIDTH-1:0] first_ppn;
  logic [SQ_ENTRIES-1:0][PPN_WIDTH-1:0] second_ppn;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      older_first[entry]  = sq_valid[entry] && data_older[entry] && sq_addr_valid[entry];
      older_second[entry] = sq_valid[entry] && data_older[entry] && sq_addr2_valid[entry];
      first_ppn[entry]    = sq_word[entry][WORD_ADDR_WIDTH-1:PageWordWidth];
      second_ppn[entry]   = sq_word2[entry][WORD_ADDR_WIDTH-1:PageWordWidth];
    end
  end

  // Keep the wide compares in a module of their own, so that ABC maps them apart from the
  // selects. Mapped together with the selects they took most of the module's ABC time.
  flg_stlf_match #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_match (
      .sq_valid (older_first),
      .sq_ppn   (first_ppn),
      .sq_valid2(older_second),
      .sq_ppn2  (second_ppn),
      .sb_valid (sb_valid),
      .sb_line  (sb_line),
      .load_ppn (port.data_pa[PA_WIDTH-1:PAGE_OFFSET_WIDTH]),
      .load_line(port.data_pa[PA_WIDTH-1:LINE_OFFSET_WIDTH]),
      .sq_match (sq_match),
      .sq_match2(sq_match2),
      .sb_match (sb_match)
  );

  // Take each store buffer entry's word and byte mask at the load's bank
  logic [SB_ENTRIES-1:0][    WORD_WIDTH-1:0] sb_bank_word;
  logic [SB_ENTRIES-1:0][BYTES_PER_WORD-1:0] sb_bank_mask;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      sb_bank_word[entry] = sb_data[entry][WORD_WIDTH*load_bank+:WORD_WIDTH];
      sb_bank_mask[entry] = sb_byte_mask[entry][BYTES_PER_WORD*load_bank+:BYTES_PER_WORD];
    end
  end

  // Turn the data into one column of entries per bit
  logic [WORD_WIDTH-1:0][SQ_ENTRIES-1:0] sq_column;
  logic [WORD_WIDTH-1:0][SB_ENTRIES-1:0] sb_column;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    for (int bit_index = 0; bit_index < WORD_WIDTH; bit_index++)
    sq_column[bit_index][entry] = sq_data[entry][bit_index];
  end

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    for (int bit_index = 0; bit_index < WORD_WIDTH; bit_index++)
    sb_column[bit_index][entry] = sb_bank_word[entry][bit_index];
  end

  // Select the youngest older store per byte
  // The one-hot selects drive AND-OR trees, because a loop of conditional ORs becomes a
  // priority mux chain as long as the queue.
  logic [BYTES_PER_WORD-1:0]                 sq_hit;
  logic [BYTES_PER_WORD-1:0]                 sq_ready;
  logic [BYTES_PER_WORD-1:0]                 sb_hit;
  logic [BYTES_PER_WORD-1:0]                 fwd_mask;
  logic [BYTES_PER_WORD-1:0]                 wait_bytes;
  logic [    WORD_WIDTH-1:0]                 fwd_data;
  logic [BYTES_PER_WORD-1:0][SQ_ENTRIES-1:0] sq_select;
  logic [BYTES_PER_WORD-1:0][SB_ENTRIES-1:0] sb_select;
  logic [    SQ_ENTRIES-1:0]                 suppliers;
  logic [    SQ_ENTRIES-1:0]                 blockers;

  always_comb begin
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      logic [SQ_ENTRIES-1:0] candidates;
      logic [SB_ENTRIES-1:0] sb_candidates;

      for (int entry = 0; entry < SQ_ENTRIES; entry++)
      candidates[entry] = (sq_match[entry] && data_offset_bytes[entry][b]) ||
          (sq_match2[entry] && data_offset_bytes2[entry][b]);
      sq_select[b] = pick_youngest(candidates);
      sq_hit[b] = |candidates;
      sq_ready[b] = |(sq_select[b] & sq_data_ready);

      for (int entry = 0; entry < SB_ENTRIES; entry++)
      sb_candidates[entry] = sb_match[entry] && data_load_mask[b] && sb_bank_mask[entry][b];
      for (int entry = 0; entry < SB_ENTRIES; entry++)
      sb_select[b][entry] = sb_candidates[entry] && !(|(sb_candidates & sb_older[entry]));
      sb_hit[b] = |sb_candidates;

      for (int bit_index = 8 * b; bit_index < 8 * b + 8; bit_index++)
      fwd_data[bit_index] = sq_hit[b] ? |(sq_select[b] & sq_column[bit_index]) :
          |(sb_select[b] & sb_column[bit_index]);

      fwd_mask[b]   = sq_hit[b] ? sq_ready[b] : sb_hit[b];
      wait_bytes[b] = sq_hit[b] && !sq_ready[b];
    end
  end

  // Collect the entries that supply a byte and those that hold one back
  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [BYTES_PER_WORD-1:0] supplies;
      logic [BYTES_PER_WORD-1:0] holds;
      for (int b = 0; b < BYTES_PER_WORD; b++) begin
        supplies[b] = sq_select[b][entry] && sq_ready[b];
        holds[b] = sq_select[b][entry] && wait_bytes[b];
      end
      suppliers[entry] = |supplies;
      blockers[entry]  = |holds;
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

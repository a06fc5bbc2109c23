// Forwarding view environment

module flg_sq_view_env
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

    // Store queue view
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

    // Store address resolving in this cycle
    input logic                       resolve_valid,
    input logic                       resolve_forwards,
    input logic                       resolve_second,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [     SqPosWidth-1:0] resolve_pos,

    // Store buffer view
    input  logic [SB_ENTRIES-1:0]                      sb_valid,
    input  logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_line,
    input  logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_byte_mask,
    input  logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_data,
    input  logic [SB_ENTRIES-1:0][    SbRankWidth-1:0] sb_rank,
    output logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] sb_older,

    // Load pass in the TLB stage of the forwarding port
    input logic                         tlb_valid,
    input logic [PAGE_OFFSET_WIDTH-1:0] tlb_page_offset,
    input logic [   BYTES_PER_WORD-1:0] tlb_byte_mask,
    input logic [       SqPosWidth-1:0] tlb_sq_tail,

    // Byte that the reference looks up for the pass in DATA
    input logic [WORD_ADDR_WIDTH-1:0] tracked_word,
    input logic [                2:0] tracked_lane,

    // Pass in DATA
    output logic                         tlb_valid_q,
    output logic [PAGE_OFFSET_WIDTH-1:0] load_offset_q,
    output logic [   BYTES_PER_WORD-1:0] load_mask_q,
    output logic [       SqPosWidth-1:0] load_tail_q,
    output logic [       SQ_ENTRIES-1:0] late_resolve,

    // Youngest older store to the byte, in the SQ and in the store buffer
    output logic       ref_sq_hit,
    output logic       ref_sq_ready,
    output logic       ref_sq_second,
    output logic       ref_sq_announced,
    output logic [7:0] ref_sq_byte,
    output logic       ref_sb_hit,
    output logic [7:0] ref_sb_byte
);

  // Order the store buffer entries by a distinct rank, lower is older
  always_comb begin
    for (int a = 0; a < SB_ENTRIES; a++) begin
      for (int b = 0; b < SB_ENTRIES; b++) begin
        sb_older[a][b] = sb_rank[a] < sb_rank[b];
        if (a != b && sb_valid[a] && sb_valid[b]) assume (sb_rank[a] != sb_rank[b]);
      end
    end
  end

  function automatic logic [SqPosWidth-1:0] position(input int entry, input logic wrap_bit);
    return {wrap_bit, SqIndexWidth'(entry)};
  endfunction

  function automatic logic older_than(input logic [SqPosWidth-1:0] pos,
                                      input logic [SqPosWidth-1:0] head,
                                      input logic [SqPosWidth-1:0] tail);
    return SqPosWidth'(pos - head) < SqPosWidth'(tail - head);
  endfunction

  // Hold the SQ as a ring from head to tail, with the load's recorded tail between them
  logic [SqPosWidth-1:0] occupancy;
  logic [SqPosWidth-1:0] load_distance;

  assign occupancy = sq_tail - sq_head;
  assign load_distance = tlb_sq_tail - sq_head;

  always_comb begin
    if (!rst) begin
      assume (occupancy <= SqPosWidth'(SQ_ENTRIES));
      if (tlb_valid) assume (load_distance <= occupancy);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        assume (sq_valid[entry] == older_than(position(entry, sq_wrap[entry]), sq_head, sq_tail));
        assume (!sq_addr_valid[entry] || sq_valid[entry]);
        assume (!sq_addr2_valid[entry] || sq_addr_valid[entry]);
      end
    end
  end

  // Resolve only a store in the queue, each part once
  logic [SqIndexWidth-1:0] resolve_index;

  assign resolve_index = resolve_pos[SqIndexWidth-1:0];

  always_comb begin
    if (!rst && resolve_valid) begin
      assume (sq_valid[resolve_index] && sq_wrap[resolve_index] == resolve_pos[SqIndexWidth]);
      assume (!sq_addr2_valid[resolve_index]);
      if (!resolve_second) assume (!sq_addr_valid[resolve_index]);
    end
  end

  // Register the previous cycle's view
  logic                                            live_q;
  logic                                            resolve_valid_q;
  logic                                            resolve_forwards_q;
  logic                                            resolve_second_q;
  logic [WORD_ADDR_WIDTH-1:0]                      resolve_word_q;
  logic [ BYTES_PER_WORD-1:0]                      resolve_byte_mask_q;
  logic [     SqPosWidth-1:0]                      resolve_pos_q;
  logic [     SQ_ENTRIES-1:0]                      sq_valid_q;
  logic [     SQ_ENTRIES-1:0]                      sq_wrap_q;
  logic [     SQ_ENTRIES-1:0]                      sq_addr_valid_q;
  logic [     SQ_ENTRIES-1:0]                      sq_addr2_valid_q;
  logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word_q;
  logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask_q;
  logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] sq_word2_q;
  logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] sq_byte_mask2_q;
  logic [     SqPosWidth-1:0]                      sq_head_q;

  always_ff @(posedge clk) begin
    live_q              <= !rst;
    resolve_valid_q     <= resolve_valid && !rst;
    resolve_forwards_q  <= resolve_forwards;
    resolve_second_q    <= resolve_second;
    resolve_word_q      <= resolve_word;
    resolve_byte_mask_q <= resolve_byte_mask;
    resolve_pos_q       <= resolve_pos;
    sq_valid_q          <= sq_valid;
    sq_wrap_q           <= sq_wrap;
    sq_addr_valid_q     <= sq_addr_valid;
    sq_addr2_valid_q    <= sq_addr2_valid;
    sq_word_q           <= sq_word;
    sq_byte_mask_q      <= sq_byte_mask;
    sq_word2_q          <= sq_word2;
    sq_byte_mask2_q     <= sq_byte_mask2;
    sq_head_q           <= sq_head;
    load_offset_q       <= tlb_page_offset;
    load_mask_q         <= tlb_byte_mask;
    load_tail_q         <= tlb_sq_tail;
    if (rst) tlb_valid_q <= 1'b0;
    else tlb_valid_q <= tlb_valid;
  end

  // Show a part to forwarding only from the cycle after it resolved without a fault, with the
  // resolved word and bytes, and keep them while the entry holds the same store. A part may
  // disappear at any time, as both do after a second part's fault.
  always_comb begin
    if (!rst && live_q) begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        logic same_store;
        logic announced;
        same_store = sq_valid_q[entry] && sq_valid[entry] && sq_wrap_q[entry] == sq_wrap[entry];
        announced = resolve_valid_q && resolve_forwards_q &&
            resolve_pos_q == position(entry, sq_wrap[entry]);
        if (sq_addr_valid[entry] && !(same_store && sq_addr_valid_q[entry])) begin
          assume (announced && !resolve_second_q);
          assume (sq_word[entry] == resolve_word_q && sq_byte_mask[entry] == resolve_byte_mask_q);
        end
        if (sq_addr_valid[entry] && same_store && sq_addr_valid_q[entry])
          assume (sq_word[entry] == sq_word_q[entry] && sq_byte_mask[entry] == sq_byte_mask_q[entry]);
        if (sq_addr2_valid[entry] && !(same_store && sq_addr2_valid_q[entry])) begin
          assume (announced && resolve_second_q);
          assume (sq_word2[entry] == resolve_word_q && sq_byte_mask2[entry] == resolve_byte_mask_q);
        end
        if (sq_addr2_valid[entry] && same_store && sq_addr2_valid_q[entry])
          assume (sq_word2[entry] == sq_word2_q[entry] &&
                  sq_byte_mask2[entry] == sq_byte_mask2_q[entry]);
      end
    end
  end

  // Let no store older than the load leave the SQ between its TLB and DATA stages
  always_comb begin
    late_resolve = '0;
    if (!rst && tlb_valid_q) begin
      assume (sq_head == sq_head_q);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (sq_valid_q[entry] || (sq_valid[entry] && older_than(
                position(entry, sq_wrap[entry]), sq_head, load_tail_q
            ))) begin
          assume (sq_valid[entry] == sq_valid_q[entry]);
          assume (sq_wrap[entry] == sq_wrap_q[entry]);
        end
        late_resolve[entry] = sq_addr_valid[entry] && !sq_addr_valid_q[entry] &&
            older_than(position(entry, sq_wrap[entry]), sq_head, load_tail_q);
      end
    end
  end

  // Find the youngest older store that writes the byte, in the SQ by either part and in the
  // store buffer by rank
  logic [SqPosWidth-1:0] ref_sq_distance;
  logic [SbRankWidth-1:0] ref_sb_rank;
  logic [LINE_OFFSET_WIDTH-1:0] tracked_line_byte;

  assign tracked_line_byte = {tracked_word[BANK_WIDTH-1:0], tracked_lane};

  always_comb begin
    ref_sq_hit = 1'b0;
    ref_sq_ready = 1'b0;
    ref_sq_second = 1'b0;
    ref_sq_announced = 1'b0;
    ref_sq_byte = '0;
    ref_sq_distance = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SqPosWidth-1:0] distance;
      logic writes_byte;
      distance = load_tail_q - position(entry, sq_wrap[entry]);
      writes_byte = (sq_addr_valid[entry] && sq_word[entry] == tracked_word &&
                     sq_byte_mask[entry][tracked_lane]) ||
          (sq_addr2_valid[entry] && sq_word2[entry] == tracked_word &&
           sq_byte_mask2[entry][tracked_lane]);
      if (sq_valid[entry] && writes_byte && older_than(
              position(entry, sq_wrap[entry]), sq_head, load_tail_q
          ) && (!ref_sq_hit || distance < ref_sq_distance)) begin
        ref_sq_hit = 1'b1;
        ref_sq_distance = distance;
        ref_sq_ready = sq_data_ready[entry];
        ref_sq_second = !(sq_addr_valid[entry] && sq_word[entry] == tracked_word &&
                          sq_byte_mask[entry][tracked_lane]);
        ref_sq_announced = resolve_valid_q && resolve_pos_q == position(entry, sq_wrap[entry]) &&
            resolve_second_q == ref_sq_second;
        ref_sq_byte = sq_data[entry][8*tracked_lane+:8];
      end
    end

    ref_sb_hit  = 1'b0;
    ref_sb_byte = '0;
    ref_sb_rank = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (sb_valid[entry] && sb_line[entry] == tracked_word[WORD_ADDR_WIDTH-1:BANK_WIDTH] &&
          sb_byte_mask[entry][tracked_line_byte] && (!ref_sb_hit || sb_rank[entry] > ref_sb_rank)) begin
        ref_sb_hit  = 1'b1;
        ref_sb_rank = sb_rank[entry];
        ref_sb_byte = sb_data[entry][8*tracked_line_byte+:8];
      end
    end
  end

endmodule

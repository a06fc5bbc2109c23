// Uncached access checker

module flg_uncached_checker #(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SB_ENTRIES   = 16,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int LqPosWidth   = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Block ports
    input logic                                                            creq_valid,
    input logic                                                            creq_ready,
    input logic [flg_pkg::REQ_OPCODE_WIDTH-1:0]                            creq_opcode,
    input logic [    flg_pkg::COH_ID_WIDTH-1:0]                            creq_id,
    input logic [      flg_pkg::BEAT_BYTES-1:0]                            creq_mask,
    input logic [        flg_pkg::PA_WIDTH-1:0]                            creq_addr,
    input logic [      flg_pkg::BEAT_WIDTH-1:0]                            creq_data,
    input logic                                                            cresp_valid,
    input logic                                                            cresp_ready,
    input logic [    flg_pkg::COH_ID_WIDTH-1:0]                            cresp_id,
    input logic [    flg_pkg::ROB_ID_WIDTH-1:0]                            oldest_rob_id,
    input logic                                                            nonspec_busy,
    input logic                                                            flush_valid,
    input logic [               LqPosWidth-1:0]                            flush_lq_tail,
    input logic [      flg_pkg::LOAD_PIPES-1:0]                            wb_valid,
    input logic [      flg_pkg::LOAD_PIPES-1:0][         LqIndexWidth-1:0] wb_lq_index,
    input logic [      flg_pkg::LOAD_PIPES-1:0][flg_pkg::ROB_ID_WIDTH-1:0] wb_rob_id,

    // The load whose read is in flight
    input logic [LqPosWidth-1:0] read_pos,

    // Store buffer pushes
    input logic                                sb_push_fire,
    input logic                                sb_push_uncached,
    input logic                                sb_push_alloc,
    input logic [flg_pkg::WORD_ADDR_WIDTH-1:0] sb_push_word,
    input logic [ flg_pkg::BYTES_PER_WORD-1:0] sb_push_byte_mask,
    input logic [     flg_pkg::WORD_WIDTH-1:0] sb_push_data,
    input logic [              SB_ENTRIES-1:0] sb_coalesce_hit,
    input logic [              SB_ENTRIES-1:0] sb_entry_uncached
);

  import flg_pkg::*;

  // A full LQ keeps its head a whole ring behind a flush to its tail
  function automatic logic discarded(input logic [LqPosWidth-1:0] pos);
    return flg_pkg::position_flushed(
        flush_valid,
        flg_pkg::QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
        flg_pkg::QUEUE_POS_MAX_WIDTH'(pos),
        LqIndexWidth
    );
  endfunction

  logic                    request_sent;
  logic                    read_sent;
  logic                    write_sent;
  logic                    answered;
  logic                    outstanding;
  logic                    read_open;
  logic [ROB_ID_WIDTH-1:0] read_rob;
  logic                    read_written;
  logic [ROB_ID_WIDTH-1:0] written_rob;

  typedef struct packed {
    logic [PA_WIDTH-1:0]   addr;
    logic [BEAT_BYTES-1:0] mask;
    logic [BEAT_WIDTH-1:0] data;
  } expected_write_t;

  localparam int WordSelectWidth = $clog2(BEAT_BYTES / BYTES_PER_WORD);

  expected_write_t expected      [$];
  expected_write_t pushed_write;
  logic            write_matches;

  assign request_sent = creq_valid && creq_ready && creq_id == COH_ID_UNCACHED;
  assign read_sent = request_sent && creq_opcode == REQ_UNCACHED_READ;
  assign write_sent = request_sent && creq_opcode == REQ_UNCACHED_WRITE;
  assign answered = cresp_valid && cresp_ready && cresp_id == COH_ID_UNCACHED;

  // Find the writeback of the load that took the read
  always_comb begin
    read_written = 1'b0;
    written_rob  = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (wb_valid[p] && wb_lq_index[p] == read_pos[LqIndexWidth-1:0]) begin
        read_written = 1'b1;
        written_rob  = wb_rob_id[p];
      end
    end
  end

  // Track the access in flight and the load that must write back
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
      read_open   <= 1'b0;
    end else begin
      if (request_sent) outstanding <= 1'b1;
      else if (answered) outstanding <= 1'b0;
      if (read_sent) begin
        read_open <= 1'b1;
        read_rob  <= oldest_rob_id;
      end else if (read_open && read_written) begin
        read_open <= 1'b0;
      end
    end
  end

  // Expect one write for each uncached store, in push order
  always_comb begin
    logic [WordSelectWidth-1:0] select;
    logic [$clog2(BYTES_PER_WORD)-1:0] first;
    select = sb_push_word[WordSelectWidth-1:0];
    first  = '0;
    for (int b = BYTES_PER_WORD - 1; b >= 0; b--) begin
      if (sb_push_byte_mask[b]) first = $clog2(BYTES_PER_WORD)'(b);
    end
    pushed_write.addr = {sb_push_word, first};
    pushed_write.mask = BEAT_BYTES'(sb_push_byte_mask) << (BYTES_PER_WORD * select);
    pushed_write.data = BEAT_WIDTH'(sb_push_data) << (WORD_WIDTH * select);
  end

  always_comb begin
    write_matches = 1'b0;
    if (expected.size() > 0) begin
      write_matches = creq_addr == expected[0].addr && creq_mask == expected[0].mask;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (expected[0].mask[b] && creq_data[8*b+:8] != expected[0].data[8*b+:8])
          write_matches = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (write_sent && expected.size() > 0) void'(expected.pop_front());
      if (sb_push_fire && sb_push_uncached) expected.push_back(pushed_write);
    end
  end

  // One access at a time
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) request_sent |-> !outstanding)
  else $error("uncached: request sent while another is outstanding");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) answered |-> outstanding)
  else $error("uncached: answer with no request outstanding");

  a_mask_present :
  assert property (@(posedge clk) disable iff (rst) request_sent |-> creq_mask != '0)
  else $error("uncached: request without bytes");

  // Reads only for the oldest load, which then cannot be flushed
  a_read_busy :
  assert property (@(posedge clk) disable iff (rst) read_sent |-> nonspec_busy)
  else $error("uncached: read sent without nonspec_busy");

  a_read_alone :
  assert property (@(posedge clk) disable iff (rst) read_sent |-> !read_open)
  else $error("uncached: second read before the first load wrote back");

  a_read_held_busy :
  assert property (@(posedge clk) disable iff (rst) read_open |-> nonspec_busy)
  else $error("uncached: nonspec_busy dropped before the load wrote back");

  a_read_not_flushed :
  assert property (@(posedge clk) disable iff (rst) read_open |-> !discarded(read_pos))
  else $error("uncached: load flushed after its read was sent");

  a_read_oldest :
  assert property (@(posedge clk) disable iff (rst)
      read_open && read_written |-> written_rob == read_rob)
  else $error("uncached: read sent for load %0d while %0d was oldest", written_rob, read_rob);

  // No uncached store coalesced, and one write for each
  a_store_allocates :
  assert property (@(posedge clk) disable iff (rst)
      sb_push_fire && sb_push_uncached |-> sb_push_alloc)
  else $error("uncached: store coalesced in the store buffer");

  a_no_merge_into_uncached :
  assert property (@(posedge clk) disable iff (rst)
      sb_push_fire |-> (sb_coalesce_hit & sb_entry_uncached) == '0)
  else $error("uncached: store merged into an uncached entry");

  a_write_in_order :
  assert property (@(posedge clk) disable iff (rst) write_sent |-> write_matches)
  else
    $error(
        "uncached: write to %h differs from the next uncached store in program order", creq_addr
    );

endmodule

bind flg_lsu flg_uncached_checker #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SB_ENTRIES(SB_ENTRIES)
) u_uncached_checker (
    .clk              (clk),
    .rst              (rst),
    .creq_valid       (creq_valid),
    .creq_ready       (creq_ready),
    .creq_opcode      (creq_opcode),
    .creq_id          (creq_id),
    .creq_mask        (creq_mask),
    .creq_addr        (creq_addr),
    .creq_data        (creq_data),
    .cresp_valid      (cresp_valid),
    .cresp_ready      (cresp_ready),
    .cresp_id         (cresp_id),
    .oldest_rob_id    (oldest_rob_id),
    .nonspec_busy     (nonspec_busy),
    .flush_valid      (flush_valid),
    .flush_lq_tail    (flush_lq_tail),
    .wb_valid         (wb_valid),
    .wb_lq_index      (wb_lq_index),
    .wb_rob_id        (wb_rob_id),
    .read_pos         (u_uncached.lq_pos_q),
    .sb_push_fire     (u_sq.u_sb.push_fire),
    .sb_push_uncached (u_sq.u_sb.push_uncached),
    .sb_push_alloc    (u_sq.u_sb.push_alloc),
    .sb_push_word     (u_sq.u_sb.push_word),
    .sb_push_byte_mask(u_sq.u_sb.push_byte_mask),
    .sb_push_data     (u_sq.u_sb.push_data),
    .sb_coalesce_hit  (u_sq.u_sb.u_entries.coalesce_hit),
    .sb_entry_uncached(u_sq.u_sb.entry_uncached)
);

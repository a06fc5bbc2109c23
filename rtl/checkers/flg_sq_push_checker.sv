// Store queue push checker

module flg_sq_push_checker
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic [        SqPosWidth-1:0] commit_pos,
    input logic [        SqPosWidth-1:0] head,
    input logic                          second_pending,

    input logic [SQ_ENTRIES-1:0][     KIND_WIDTH-1:0] entry_kind,
    input logic [SQ_ENTRIES-1:0]                      entry_split,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask,
    input logic [SQ_ENTRIES-1:0][     WORD_WIDTH-1:0] entry_data,
    input logic [SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2,
    input logic [SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask2,

    input logic                       push_fire,
    input logic [WORD_ADDR_WIDTH-1:0] push_word,
    input logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [     WORD_WIDTH-1:0] push_data
);

  typedef struct packed {
    logic [WORD_ADDR_WIDTH-1:0] word;
    logic [BYTES_PER_WORD-1:0]  byte_mask;
    logic [WORD_WIDTH-1:0]      data;
    logic                       check_data;
  } part_t;

  // Queue every part of each committed store in program order, as the store buffer must see it
  part_t       expected    [$];
  logic        wrong_push;
  logic        missed_push;
  int unsigned pushes;

  always_ff @(posedge clk) begin
    if (rst) begin
      expected.delete();
      wrong_push  <= 1'b0;
      missed_push <= 1'b0;
      pushes      <= 0;
    end else begin
      wrong_push  <= 1'b0;
      missed_push <= 1'b0;

      // Check that the SQ holds no committed store only once every one was pushed
      if (head == commit_pos && !second_pending && expected.size() != 0) missed_push <= 1'b1;

      // Compare each push with the oldest committed part not yet pushed
      if (push_fire) begin
        pushes <= pushes + 1;
        if (expected.size() == 0) begin
          wrong_push <= 1'b1;
        end else begin
          part_t part;
          part = expected.pop_front();
          if (push_word != part.word || push_byte_mask != part.byte_mask) wrong_push <= 1'b1;
          for (int b = 0; b < BYTES_PER_WORD; b++)
          if (part.check_data && part.byte_mask[b] && push_data[8*b+:8] != part.data[8*b+:8])
            wrong_push <= 1'b1;
        end
      end

      // Record the stores committed in this cycle
      for (int k = 0; k < 3; k++) begin
        if (k < int'(commit_sq_count)) begin
          logic [SqIndexWidth:0] slot;
          logic [SqIndexWidth-1:0] index;
          part_t part;
          slot = {1'b0, commit_pos[SqIndexWidth-1:0]} + (SqIndexWidth + 1)'(k);
          if (slot >= (SqIndexWidth + 1)'(SQ_ENTRIES))
            slot = slot - (SqIndexWidth + 1)'(SQ_ENTRIES);
          index = slot[SqIndexWidth-1:0];
          if (entry_kind[index] == KIND_STORE) begin
            part.word = entry_word[index];
            part.byte_mask = entry_byte_mask[index];
            part.data = entry_data[index];
            part.check_data = !entry_split[index];
            expected.push_back(part);
            if (entry_split[index]) begin
              part.word = entry_word2[index];
              part.byte_mask = entry_byte_mask2[index];
              expected.push_back(part);
            end
          end
        end
      end
    end
  end

  final $display("sq push checker: %0d store buffer pushes compared with the commits", pushes);

  // Every push to the store buffer carries the oldest committed store part not yet pushed
  a_push_committed_in_order :
  assert property (@(posedge clk) disable iff (rst) !wrong_push)
  else $error("SQ pushed a store part that is not the oldest committed one");

  // Every committed store is pushed before the SQ counts it as gone
  a_committed_pushed :
  assert property (@(posedge clk) disable iff (rst) !missed_push)
  else $error("SQ holds no committed store, but a committed store part was never pushed");

endmodule

bind flg_sq flg_sq_push_checker #(
    .SQ_ENTRIES(SQ_ENTRIES)
) u_push_checker (
    .clk             (clk),
    .rst             (rst),
    .commit_sq_count (commit_sq_count),
    .commit_pos      (commit_pos),
    .head            (head),
    .second_pending  (u_head.head_second_q),
    .entry_kind      (u_entries.entry_kind),
    .entry_split     (u_entries.entry_split),
    .entry_word      (entry_word),
    .entry_byte_mask (entry_byte_mask),
    .entry_data      (entry_data),
    .entry_word2     (entry_word2),
    .entry_byte_mask2(entry_byte_mask2),
    .push_fire       (push_valid && sb_push_ready),
    .push_word       (push_word),
    .push_byte_mask  (push_byte_mask),
    .push_data       (push_data)
);

// Store buffer delivery checker

module flg_sb_delivery_checker
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic                       push_fire,
    input logic                       push_uncached,
    input logic [WORD_ADDR_WIDTH-1:0] push_word,
    input logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [     WORD_WIDTH-1:0] push_data,
    input logic                       empty,
    input logic                       grant_error,

    input logic                                           write_fire,
    input logic                                           merge_write_fire,
    input logic [  SbIndexWidth-1:0]                      request_index,
    input logic [  SbIndexWidth-1:0]                      merge_index,
    input logic [    BANK_WIDTH-1:0]                      write_bank,
    input logic [LANES_PER_BANK-1:0]                      write_lane_mask,
    input logic [    WORD_WIDTH-1:0]                      write_data,
    input logic [    SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line
);

  localparam int LaneBytes = LANE_WIDTH / 8;

  // Keep the youngest committed value and the last written value of every byte
  logic        [7:0] pushed         [logic [PA_WIDTH-1:0]];
  logic        [7:0] written        [logic [PA_WIDTH-1:0]];
  logic              error_seen;
  logic              lost_store;
  int unsigned       compared_bytes;

  always_ff @(posedge clk) begin
    if (rst) begin
      pushed.delete();
      written.delete();
      error_seen <= 1'b0;
      lost_store <= 1'b0;
      compared_bytes <= 0;
    end else begin
      lost_store <= 1'b0;
      if (grant_error) error_seen <= 1'b1;

      // Record committed bytes
      if (push_fire && !push_uncached) begin
        for (int b = 0; b < BYTES_PER_WORD; b++)
        if (push_byte_mask[b]) pushed[{push_word, 3'(b)}] = push_data[8*b+:8];
      end

      // Record lane writes to the L1
      if (write_fire || merge_write_fire) begin
        logic [LINE_ADDR_WIDTH-1:0] line;
        line = entry_line[merge_write_fire?merge_index : request_index];
        for (int b = 0; b < BYTES_PER_WORD; b++)
        if (write_lane_mask[b/LaneBytes]) written[{line, write_bank, 3'(b)}] = write_data[8*b+:8];
      end

      // Compare once the buffer is empty, unless a grant error dropped stores
      if (empty && !(push_fire && !push_uncached)) begin
        if (!error_seen) begin
          compared_bytes <= compared_bytes + pushed.num();
          foreach (pushed[address]) begin
            if (!written.exists(address) || written[address] != pushed[address]) lost_store <= 1'b1;
          end
        end
        pushed.delete();
        written.delete();
        error_seen <= grant_error;
      end
    end
  end

  final $display("sb delivery checker: %0d committed bytes compared with the L1", compared_bytes);

  // Once the buffer is empty, the youngest committed store to every byte is in the L1
  a_store_reaches :
  assert property (@(posedge clk) disable iff (rst) !lost_store)
  else $error("store buffer emptied without writing the youngest store to a byte");

endmodule

bind flg_sb flg_sb_delivery_checker #(
    .SB_ENTRIES(SB_ENTRIES)
) u_delivery_checker (
    .clk             (clk),
    .rst             (rst),
    .push_fire       (push_fire),
    .push_uncached   (push_uncached),
    .push_word       (push_word),
    .push_byte_mask  (push_byte_mask),
    .push_data       (push_data),
    .empty           (empty),
    .grant_error     (coh.grant_valid && coh.grant_error),
    .write_fire      (u_drain.write_fire),
    .merge_write_fire(u_drain.merge_write_fire),
    .request_index   (request_index),
    .merge_index     (merge_index),
    .write_bank      (dc.write_bank),
    .write_lane_mask (dc.write_lane_mask),
    .write_data      (dc.write_data),
    .entry_line      (entry_line)
);

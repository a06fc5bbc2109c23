// Load value merge checker

module flg_load_value_checker
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    // WB stage pass that writes back now, or its re-read
    input logic                              write_valid,
    input logic                              write_plain,
    input logic                              write_open,
    input logic [        BYTES_PER_WORD-1:0] byte_mask,
    input logic [$clog2(BYTES_PER_WORD)-1:0] byte_offset,
    input logic [            SIZE_WIDTH-1:0] size,
    input logic                              is_unsigned,
    input logic [        BYTES_PER_WORD-1:0] fwd_mask,
    input logic [            WORD_WIDTH-1:0] fwd_data,
    input logic                              fwd_wait,
    input logic                              l1_valid,
    input logic [            WORD_WIDTH-1:0] l1_word,

    // Writeback register
    input logic            out_valid,
    input logic            out_exception,
    input logic [XLEN-1:0] out_data
);

  // Build the expected register value byte by byte, each from the forwarded bytes where the
  // forwarding port supplied it and from the L1 word otherwise
  logic [XLEN-1:0] expected;

  always_comb begin
    int   bytes;
    logic sign;
    bytes = 1 << size;
    sign = 1'b0;
    expected = '0;
    for (int k = 0; k < BYTES_PER_WORD; k++) begin
      int source;
      logic [7:0] value;
      source = int'(byte_offset) + k;
      value  = '0;
      if (k < bytes && source < BYTES_PER_WORD) begin
        value = fwd_mask[source] ? fwd_data[8*source+:8] : l1_word[8*source+:8];
        sign  = value[7];
      end else begin
        value = {8{sign && !is_unsigned}};
      end
      expected[8*k+:8] = value;
    end
  end

  // A completed pass that still waits for store data, or that needs a byte neither the
  // forwarding port nor the L1 supplied, has lost its value
  a_complete_not_waiting :
  assert property (@(posedge clk) disable iff (rst)
      write_valid && write_plain && write_open |-> !fwd_wait)
  else $error("load pipe: a load wrote back while its store data was missing");

  a_complete_has_bytes :
  assert property (@(posedge clk) disable iff (rst)
      write_valid && write_plain && write_open |-> l1_valid || (byte_mask & ~fwd_mask) == '0)
  else $error("load pipe: a load wrote back bytes %b with no L1 word", byte_mask & ~fwd_mask);

  // The writeback register holds the merged value a cycle later
  logic            check_q;
  logic [XLEN-1:0] expected_q;

  always_ff @(posedge clk) begin
    if (rst) check_q <= 1'b0;
    else check_q <= write_valid && write_plain && write_open;
    expected_q <= expected;
  end

  a_load_merge :
  assert property (@(posedge clk) disable iff (rst)
      check_q && out_valid && !out_exception |-> out_data == expected_q)
  else $error("load pipe: wrote back %h where the merge gives %h", out_data, expected_q);

endmodule

bind flg_load_pipe_writeback flg_load_value_checker u_value_checker (
    .clk(clk),
    .rst(rst),
    .write_valid((wb_writes_now && !wb_fault) || reread_writes),
    .write_plain(reread_writes ? !reread_second_q : (!wb_second && !wb_status_q.uncached_data)),
    .write_open(reread_writes || wb_open),
    .byte_mask(reread_writes ? '1 : wb_byte_mask_q),
    .byte_offset(reread_writes ? reread_info_q.va[$clog2(
        BYTES_PER_WORD
    )-1:0] : wb_info_q.va[$clog2(
        BYTES_PER_WORD
    )-1:0]),
    .size(reread_writes ? reread_info_q.size : wb_info_q.size),
    .is_unsigned(reread_writes ? reread_info_q.is_unsigned : wb_info_q.is_unsigned),
    .fwd_mask(reread_writes ? reread_fwd_mask_q : stlf_wb_fwd_mask),
    .fwd_data(reread_writes ? reread_fwd_data_q : stlf_wb_fwd_data),
    .fwd_wait(reread_writes ? 1'b0 : stlf_wb_wait),
    .l1_valid(dc_wb_data_valid),
    .l1_word(dc_wb_data),
    .out_valid(out_valid_q),
    .out_exception(out_exception_q),
    .out_data(out_data_q)
);

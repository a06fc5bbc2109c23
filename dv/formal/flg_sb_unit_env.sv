// Store buffer unit environment

module flg_sb_unit_env
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES = 4,
    localparam int LineBits   = LINE_BYTES * 8
) (
    input logic clk,
    input logic rst,

    // Push port
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [WORD_ADDR_WIDTH-1:0] push_word,
    input  logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input  logic [     WORD_WIDTH-1:0] push_data,
    input  logic                       push_va_bit,
    input  logic                       epoch_start,
    input  logic                       sq_drained,
    output logic                       empty,

    // L1 and miss handling, answered by the proof
    flg_dc_store_if dc,
    flg_sb_coh_if   coh,

    output logic started
);

  flg_uncached_store_if #(.SB_ENTRIES(SB_ENTRIES)) uncached ();

  logic [SB_ENTRIES-1:0]                      fwd_valid;
  logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] fwd_line;
  logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] fwd_byte_mask;
  logic [SB_ENTRIES-1:0][       LineBits-1:0] fwd_data;
  logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] fwd_older;
  logic [           1:0]                      evt_store_error;
  logic                                       evt_full_search;

  // Uncached stores and grant errors are left to simulation
  assign uncached.accept     = 1'b0;
  assign uncached.done_valid = 1'b0;
  assign uncached.done_index = '0;

  flg_sb #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_sb (
      .clk            (clk),
      .rst            (rst),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .push_word      (push_word),
      .push_byte_mask (push_byte_mask),
      .push_data      (push_data),
      .push_va_bit    (push_va_bit),
      .push_uncached  (1'b0),
      .epoch_start    (epoch_start),
      .empty          (empty),
      .fwd_valid      (fwd_valid),
      .fwd_line       (fwd_line),
      .fwd_byte_mask  (fwd_byte_mask),
      .fwd_data       (fwd_data),
      .fwd_older      (fwd_older),
      .dc             (dc),
      .coh            (coh),
      .uncached       (uncached),
      .sq_drained     (sq_drained),
      .evt_store_error(evt_store_error),
      .evt_full_search(evt_full_search)
  );

  // Start in reset
  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

endmodule

// Store buffer left open for proofs

// Take push_ready from an input of the SQ push proof, because the proof reads it beside the SQ
// and an undriven signal gets a separate free value at each read. The other outputs are left
// undriven, which only lets them take more values, so a proof of the SQ holds for any store
// buffer behind its push port.
module flg_sb
  import flg_pkg::*;
#(
    parameter int SB_ENTRIES = 16,
    parameter int PROBE_BOUND = 8,
    parameter int DRAIN_BOUND = 16,
    localparam int LineBits = LINE_BYTES * 8,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst,

    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [WORD_ADDR_WIDTH-1:0] push_word,
    input  logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input  logic [     WORD_WIDTH-1:0] push_data,
    input  logic                       push_va_bit,
    input  logic                       push_uncached,
    input  logic                       epoch_start,
    output logic                       empty,

    output logic [SB_ENTRIES-1:0]                      fwd_valid,
    output logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] fwd_line,
    output logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] fwd_byte_mask,
    output logic [SB_ENTRIES-1:0][       LineBits-1:0] fwd_data,
    output logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] fwd_older,

    flg_dc_store_if.store dc,
    flg_sb_coh_if.sb      coh,

          flg_uncached_store_if.sb uncached,
    input logic                    sq_drained,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [1:0] evt_store_error,
    output logic evt_full_search
);

  assign push_ready = flg_sq_push_formal.sb_push_ready;

endmodule

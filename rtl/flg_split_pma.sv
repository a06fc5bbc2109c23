// Cacheable-memory check of a split part

module flg_split_pma
  import flg_pkg::*;
#(
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT
) (
    input logic [WORD_ADDR_WIDTH-1:0] word,

    output logic memory
);

  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  logic [PMA_REGIONS-1:0] in_region;

  // Compare word addresses with the fixed bounds. A part never leaves its
  // 8-byte word, and the map's bounds are multiples of 8.
  for (genvar i = 0; i < PMA_REGIONS; i++) begin : g_region
    // A region based at zero makes its lower compare constant, as intended
    /* verilator lint_off UNSIGNED */
    assign in_region[i] = PMA_CLASS[i] == PMA_MEMORY &&
        word >= PMA_BASE[i][PA_WIDTH-1:ByteOffsetWidth] &&
        word < PMA_LIMIT[i][PA_WIDTH-1:ByteOffsetWidth];
    /* verilator lint_on UNSIGNED */
  end

  assign memory = |in_region;

endmodule

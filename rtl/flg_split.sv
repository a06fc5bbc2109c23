// Second part of a split access

module flg_split
  import flg_pkg::*;
(
    input logic [   VA_WIDTH-1:0] first_va,
    input logic [ SIZE_WIDTH-1:0] size,
    input logic [XLATE_WIDTH-1:0] xlate_mode,
    input logic                   is_store,

    output logic [      VA_WIDTH-1:0] second_va,
    output logic [BYTES_PER_WORD-1:0] second_byte_mask,
    output logic                      second_fault,
    output logic [   CAUSE_WIDTH-1:0] second_cause
);

  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);
  localparam int Sv39Top = 38;
  localparam int Sv48Top = 47;

  logic [BYTES_PER_WORD-1:0] size_mask;
  logic                      sv39_bad;
  logic                      sv48_bad;
  logic                      bare_bad;

  // Start at the next word
  assign second_va = {first_va[VA_WIDTH-1:ByteOffsetWidth] + 1'b1, ByteOffsetWidth'(0)};

  // Take the bytes above the word boundary
  always_comb begin
    unique case (size)
      SIZE_BYTE: size_mask = 8'h01;
      SIZE_HALF: size_mask = 8'h03;
      SIZE_WORD: size_mask = 8'h0F;
      default:   size_mask = 8'hFF;
    endcase
  end

  assign second_byte_mask = BYTES_PER_WORD'(({{BYTES_PER_WORD{1'b0}}, size_mask} <<
      first_va[ByteOffsetWidth-1:0]) >> BYTES_PER_WORD);

  // Check the second part's own address, which can leave the canonical range
  assign sv39_bad = !((&second_va[VA_WIDTH-1:Sv39Top]) || !(|second_va[VA_WIDTH-1:Sv39Top]));
  assign sv48_bad = !((&second_va[VA_WIDTH-1:Sv48Top]) || !(|second_va[VA_WIDTH-1:Sv48Top]));
  assign bare_bad = |second_va[VA_WIDTH-1:PA_WIDTH];

  always_comb begin
    second_fault = 1'b0;
    second_cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    unique case (xlate_mode)
      XLATE_SV39: begin
        second_fault = sv39_bad;
        second_cause = is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
      end
      XLATE_SV48: begin
        second_fault = sv48_bad;
        second_cause = is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
      end
      default: second_fault = bare_bad;
    endcase
  end

endmodule

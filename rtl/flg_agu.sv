// Load address generation

module flg_agu
  import flg_pkg::*;
(
    input logic                        replay_select,
    input logic [            XLEN-1:0] base,
    input logic [OFFSET_IMM_WIDTH-1:0] offset,
    input logic [        VA_WIDTH-1:0] replay_va,
    input logic                        alias_flip,
    input logic [      SIZE_WIDTH-1:0] size,
    input logic [     XLATE_WIDTH-1:0] xlate_mode,
    input logic                        atomic,

    output logic [      VA_WIDTH-1:0] va,
    output logic [     SET_WIDTH-1:0] set,
    output logic [    BANK_WIDTH-1:0] bank,
    output logic [LANES_PER_BANK-1:0] lane_mask,
    output logic [BYTES_PER_WORD-1:0] byte_mask,
    output logic                      crosses,
    output logic                      fault,
    output logic [   CAUSE_WIDTH-1:0] cause
);

  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);
  localparam int LaneBytes = LANE_WIDTH / 8;
  localparam int Sv39Top = 38;
  localparam int Sv48Top = 47;

  logic [VA_WIDTH-1:0] sum;
  logic [ByteOffsetWidth-1:0] byte_offset;
  logic [BYTES_PER_WORD-1:0] size_mask;
  logic [2*BYTES_PER_WORD-1:0] shifted_mask;
  logic misaligned;
  logic sv39_bad;
  logic sv48_bad;
  logic bare_bad;
  logic noncanonical;
  logic access_bad;

  // Add base and sign-extended offset
  assign sum = base + {{(VA_WIDTH - OFFSET_IMM_WIDTH) {offset[OFFSET_IMM_WIDTH-1]}}, offset};
  assign va = replay_select ? replay_va : sum;

  // Select set and bank from the low bits
  assign set = l1_set(va, alias_flip);
  assign bank = va[LINE_OFFSET_WIDTH-1:ByteOffsetWidth];
  assign byte_offset = va[ByteOffsetWidth-1:0];

  // Build the byte and lane masks
  always_comb begin
    unique case (size)
      SIZE_BYTE: size_mask = 8'h01;
      SIZE_HALF: size_mask = 8'h03;
      SIZE_WORD: size_mask = 8'h0F;
      default:   size_mask = 8'hFF;
    endcase
  end

  assign shifted_mask = {{BYTES_PER_WORD{1'b0}}, size_mask} << byte_offset;
  assign byte_mask = shifted_mask[BYTES_PER_WORD-1:0];
  assign lane_mask = {|byte_mask[BYTES_PER_WORD-1:LaneBytes], |byte_mask[LaneBytes-1:0]};

  // Check the word boundary, where a load splits. An atomic must be
  // naturally aligned instead.
  assign crosses = |shifted_mask[2*BYTES_PER_WORD-1:BYTES_PER_WORD];
  assign misaligned = atomic && |(byte_offset & ~(3'b111 << size));

  // Check the upper address bits for the mode
  assign sv39_bad = !((&va[VA_WIDTH-1:Sv39Top]) || !(|va[VA_WIDTH-1:Sv39Top]));
  assign sv48_bad = !((&va[VA_WIDTH-1:Sv48Top]) || !(|va[VA_WIDTH-1:Sv48Top]));
  assign bare_bad = |va[VA_WIDTH-1:PA_WIDTH];

  always_comb begin
    noncanonical = 1'b0;
    access_bad   = 1'b0;
    unique case (xlate_mode)
      XLATE_SV39: noncanonical = sv39_bad;
      XLATE_SV48: noncanonical = sv48_bad;
      default:    access_bad = bare_bad;
    endcase
  end

  // Pick the cause, misalignment first
  assign fault = misaligned || noncanonical || access_bad;

  always_comb begin
    if (misaligned) cause = CAUSE_LOAD_MISALIGNED;
    else if (noncanonical) cause = CAUSE_LOAD_PAGE_FAULT;
    else cause = CAUSE_LOAD_ACCESS;
  end

endmodule

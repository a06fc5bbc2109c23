// AMO arithmetic

module flg_amo_alu
  import flg_pkg::*;
(
    input  logic [AMO_OP_WIDTH-1:0] op,
    input  logic                    word,
    input  logic [        XLEN-1:0] old_value,
    input  logic [        XLEN-1:0] operand,
    output logic [        XLEN-1:0] new_value
);

  localparam int HalfWidth = XLEN / 2;

  logic [XLEN-1:0] signed_a;
  logic [XLEN-1:0] signed_b;
  logic [XLEN-1:0] unsigned_a;
  logic [XLEN-1:0] unsigned_b;
  logic            less_signed;
  logic            less_unsigned;

  // Widen word operands so one comparator serves both sizes
  always_comb begin
    if (word) begin
      signed_a   = {{HalfWidth{old_value[HalfWidth-1]}}, old_value[HalfWidth-1:0]};
      signed_b   = {{HalfWidth{operand[HalfWidth-1]}}, operand[HalfWidth-1:0]};
      unsigned_a = {{HalfWidth{1'b0}}, old_value[HalfWidth-1:0]};
      unsigned_b = {{HalfWidth{1'b0}}, operand[HalfWidth-1:0]};
    end else begin
      signed_a   = old_value;
      signed_b   = operand;
      unsigned_a = old_value;
      unsigned_b = operand;
    end
  end

  assign less_signed   = $signed(signed_a) < $signed(signed_b);
  assign less_unsigned = unsigned_a < unsigned_b;

  // Apply the operation
  always_comb begin
    unique case (amo_op_e'(op))
      AMO_SWAP: new_value = operand;
      AMO_ADD:  new_value = old_value + operand;
      AMO_XOR:  new_value = old_value ^ operand;
      AMO_AND:  new_value = old_value & operand;
      AMO_OR:   new_value = old_value | operand;
      AMO_MIN:  new_value = less_signed ? old_value : operand;
      AMO_MAX:  new_value = less_signed ? operand : old_value;
      AMO_MINU: new_value = less_unsigned ? old_value : operand;
      AMO_MAXU: new_value = less_unsigned ? operand : old_value;
      default:  new_value = old_value;
    endcase
  end

endmodule

// =============================================================================
// nas_amo_alu.v : AMO operation on the locked word
// =============================================================================

module nas_amo_alu (
    op,
    word,
    high,
    old_word,
    lanes,
    new_lanes,
    old_value
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire [AMO_OP_W-1:0]                 op;
  input  wire                                word;
  input  wire                                high;
  input  wire [DATA_W-1:0]                   old_word;
  input  wire [DATA_W-1:0]                   lanes;
  output wire [DATA_W-1:0]                   new_lanes;
  output wire [DATA_W-1:0]                   old_value;

  localparam HALF_W = DATA_W / 2;

  // ===========================================================================
  // Operands
  // ===========================================================================
  // A word operand is sign-extended to 64 bits. The signed and the unsigned
  // order of two such values both match the order of their low words, so one
  // adder and two comparators serve both sizes.
  wire [HALF_W-1:0]                          old_half;
  wire [DATA_W-1:0]                          operand_a;
  wire [DATA_W-1:0]                          operand_b;

  assign old_half  = high ? old_word[DATA_W-1:HALF_W] : old_word[HALF_W-1:0];
  assign operand_a = word ? {{HALF_W{old_half[HALF_W-1]}}, old_half} : old_word;
  assign operand_b = word ? {{HALF_W{lanes[HALF_W-1]}}, lanes[HALF_W-1:0]} : lanes;

  // ===========================================================================
  // Operation
  // ===========================================================================
  wire [DATA_W-1:0]                          sum;
  wire                                       less_signed;
  wire                                       less_unsigned;
  reg  [DATA_W-1:0]                          result;

  assign sum           = operand_a + operand_b;
  assign less_signed   = $signed(operand_a) < $signed(operand_b);
  assign less_unsigned = operand_a < operand_b;

  always @(*) begin
    case (op)
      AMO_ADD:  result = sum;
      AMO_AND:  result = operand_a & operand_b;
      AMO_OR:   result = operand_a | operand_b;
      AMO_XOR:  result = operand_a ^ operand_b;
      AMO_MIN:  result = less_signed ? operand_a : operand_b;
      AMO_MAX:  result = less_signed ? operand_b : operand_a;
      AMO_MINU: result = less_unsigned ? operand_a : operand_b;
      AMO_MAXU: result = less_unsigned ? operand_b : operand_a;
      default:  result = operand_b;
    endcase
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  // The drain mask selects the word's lanes, so the word result sits in both.
  assign new_lanes = word ? {result[HALF_W-1:0], result[HALF_W-1:0]} : result;
  assign old_value = operand_a;

endmodule

// =============================================================================
// tb_nas_amo_alu.sv : AMO operation for every op and size
// =============================================================================

module tb_nas_amo_alu;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer RANDOM_CASES = 4000;
  localparam integer OPS          = 9;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic [AMO_OP_W-1:0] op;
  logic                word;
  logic                high;
  logic [DATA_W-1:0]   old_word;
  logic [DATA_W-1:0]   lanes;
  wire  [DATA_W-1:0]   new_lanes;
  wire  [DATA_W-1:0]   old_value;

  nas_amo_alu dut (
      .op       (op),
      .word     (word),
      .high     (high),
      .old_word (old_word),
      .lanes    (lanes),
      .new_lanes(new_lanes),
      .old_value(old_value)
  );

  // ===========================================================================
  // Reference, written per size
  // ===========================================================================
  function automatic logic [63:0] ref_double(input int code, input logic [63:0] a,
                                             input logic [63:0] b);
    case (code)
      0: return b;
      1: return a + b;
      2: return a & b;
      3: return a | b;
      4: return a ^ b;
      5: return ($signed(a) < $signed(b)) ? a : b;
      6: return ($signed(a) > $signed(b)) ? a : b;
      7: return (a < b) ? a : b;
      8: return (a > b) ? a : b;
      default: return b;
    endcase
  endfunction

  function automatic logic [31:0] ref_word(input int code, input logic [31:0] a,
                                           input logic [31:0] b);
    case (code)
      0: return b;
      1: return a + b;
      2: return a & b;
      3: return a | b;
      4: return a ^ b;
      5: return ($signed(a) < $signed(b)) ? a : b;
      6: return ($signed(a) > $signed(b)) ? a : b;
      7: return (a < b) ? a : b;
      8: return (a > b) ? a : b;
      default: return b;
    endcase
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  int errors;
  int cases [OPS][2];

  task automatic check_one(input int code, input logic is_word, input logic is_high,
                           input logic [63:0] mem, input logic [63:0] operand);
    logic [31:0] old_half;
    logic [31:0] result_word;
    logic [63:0] exp_lanes;
    logic [63:0] exp_old;
    op       = AMO_OP_W'(code);
    word     = is_word;
    high     = is_high;
    old_word = mem;
    // the SQ holds a word's data in both lanes
    lanes    = is_word ? {operand[31:0], operand[31:0]} : operand;
    #1;
    if (is_word) begin
      old_half    = is_high ? mem[63:32] : mem[31:0];
      result_word = ref_word(code, old_half, operand[31:0]);
      exp_lanes   = {result_word, result_word};
      exp_old     = {{32{old_half[31]}}, old_half};
    end else begin
      exp_lanes = ref_double(code, mem, operand);
      exp_old   = mem;
    end
    if (new_lanes !== exp_lanes || old_value !== exp_old) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR op %0d word %0b high %0b mem %h operand %h: new %h old %h, expected %h %h",
                 code, is_word, is_high, mem, operand, new_lanes, old_value, exp_lanes, exp_old);
      end
    end
    if (code < OPS) cases[code][is_word]++;
  endtask

  // values at the edges of the signed and unsigned orders
  logic [63:0] edge_values [12];

  initial begin
    errors = 0;
    foreach (cases[i, j]) cases[i][j] = 0;
    edge_values = '{64'h0, 64'h1, 64'hffff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff,
                    64'h8000_0000_0000_0000, 64'h0000_0000_7fff_ffff, 64'h0000_0000_8000_0000,
                    64'h0000_0000_ffff_ffff, 64'hffff_ffff_0000_0000, 64'h8000_0000_7fff_ffff,
                    64'h7fff_ffff_8000_0000, 64'h0000_0001_0000_0000};

    // every op, size and half on every pair of edge values
    for (int code = 0; code < 16; code++) begin
      for (int size = 0; size < 2; size++) begin
        for (int half = 0; half < 2; half++) begin
          foreach (edge_values[i]) begin
            foreach (edge_values[j]) begin
              check_one(code, size[0], half[0], {edge_values[i][31:0], edge_values[j][63:32]} ^
                        (half ? 64'h0 : edge_values[j]), edge_values[j]);
              check_one(code, size[0], half[0], edge_values[i], edge_values[j]);
            end
          end
        end
      end
    end

    // random values, equal operands included
    for (int n = 0; n < RANDOM_CASES; n++) begin
      logic [63:0] mem;
      logic [63:0] operand;
      mem     = {$urandom, $urandom};
      operand = ($urandom_range(9) == 0) ? mem : {$urandom, $urandom};
      if ($urandom_range(3) == 0) operand[31:0] = mem[63:32];
      check_one($urandom_range(OPS - 1), 1'($urandom), 1'($urandom), mem, operand);
    end

    for (int code = 0; code < OPS; code++) begin
      $display("op %0d: %0d doubleword cases, %0d word cases", code, cases[code][0], cases[code][1]);
      if (cases[code][0] == 0 || cases[code][1] == 0) begin
        errors++;
        $display("ERROR op %0d not covered in both sizes", code);
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

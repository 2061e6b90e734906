// =============================================================================
// nas_ag_add.v : base plus immediate with carry-select upper bits
// =============================================================================

module nas_ag_add (
    base,
    imm,
    addr,
    fault
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam HIGH_W      = VA_W - IMM_W;
  localparam HIGH_PA_W   = PA_W - IMM_W;
  localparam LOW_LEVELS  = $clog2(IMM_W);
  localparam HIGH_LEVELS = $clog2(HIGH_W);

  input  wire [VA_W-1:0]  base;
  input  wire [IMM_W-1:0] imm;
  output wire [PA_W-1:0]  addr;
  output wire             fault;

  // The adder is written as prefix networks, so that its depth is set here
  // and not by the adder that synthesis would infer for a 64-bit add.

  // ===========================================================================
  // Low bits: prefix adder with carry out
  // ===========================================================================
  // Each level reads the previous level's values, so every loop runs from the
  // top bit down.
  reg  [IMM_W-1:0]  low_gen;
  reg  [IMM_W-1:0]  low_prop;
  wire [IMM_W-1:0]  low_half_sum;
  wire [IMM_W-1:0]  low_sum;
  wire              low_carry;

  assign low_half_sum = base[IMM_W-1:0] ^ imm;

  always @(*) begin : p_low_prefix
    integer level;
    integer bit_idx;
    low_gen  = base[IMM_W-1:0] & imm;
    low_prop = low_half_sum;
    for (level = 0; level < LOW_LEVELS; level = level + 1) begin
      for (bit_idx = IMM_W - 1; bit_idx >= (1 << level); bit_idx = bit_idx - 1) begin
        low_gen[bit_idx]  = low_gen[bit_idx] | (low_prop[bit_idx] & low_gen[bit_idx-(1<<level)]);
        low_prop[bit_idx] = low_prop[bit_idx] & low_prop[bit_idx-(1<<level)];
      end
    end
  end

  assign low_sum   = low_half_sum ^ {low_gen[IMM_W-2:0], 1'b0};
  assign low_carry = low_gen[IMM_W-1];

  // ===========================================================================
  // High bits: base, base + 1 and base - 1
  // ===========================================================================
  // Bit i of base + 1 flips when every lower bit is one, and bit i of
  // base - 1 flips when every lower bit is zero.
  wire [HIGH_W-1:0] high_base;
  reg  [HIGH_W-1:0] high_ones;
  reg  [HIGH_W-1:0] high_zeros;
  wire [HIGH_W-1:0] high_inc;
  wire [HIGH_W-1:0] high_dec;

  assign high_base = base[VA_W-1:IMM_W];

  always @(*) begin : p_high_prefix
    integer level;
    integer bit_idx;
    high_ones  = {high_base[HIGH_W-2:0], 1'b1};
    high_zeros = {~high_base[HIGH_W-2:0], 1'b1};
    for (level = 0; level < HIGH_LEVELS; level = level + 1) begin
      for (bit_idx = HIGH_W - 1; bit_idx >= (1 << level); bit_idx = bit_idx - 1) begin
        high_ones[bit_idx]  = high_ones[bit_idx] & high_ones[bit_idx-(1<<level)];
        high_zeros[bit_idx] = high_zeros[bit_idx] & high_zeros[bit_idx-(1<<level)];
      end
    end
  end

  assign high_inc = high_base ^ high_ones;
  assign high_dec = high_base ^ high_zeros;

  // range check of each candidate
  wire                              fault_base = |high_base[HIGH_W-1:HIGH_PA_W];
  wire                              fault_inc  = |high_inc[HIGH_W-1:HIGH_PA_W];
  wire                              fault_dec  = |high_dec[HIGH_W-1:HIGH_PA_W];

  // ===========================================================================
  // Select by carry and immediate sign
  // ===========================================================================
  // The sign-extended immediate adds all ones above the low bits, so a
  // negative immediate with no carry gives base - 1.
  wire                              imm_negative = imm[IMM_W-1];
  wire                              take_inc     = low_carry & ~imm_negative;
  wire                              take_dec     = ~low_carry & imm_negative;
  wire                              take_base    = ~(take_inc | take_dec);

  assign addr[IMM_W-1:0]    = low_sum;
  assign addr[PA_W-1:IMM_W] = ({HIGH_PA_W{take_base}} & high_base[HIGH_PA_W-1:0]) |
                              ({HIGH_PA_W{take_inc}} & high_inc[HIGH_PA_W-1:0]) |
                              ({HIGH_PA_W{take_dec}} & high_dec[HIGH_PA_W-1:0]);

  assign fault = (take_base & fault_base) | (take_inc & fault_inc) | (take_dec & fault_dec);

endmodule

// =============================================================================
// nas_alloc_tree_formal.sv : allocator pick and count trees against references
// =============================================================================

module nas_alloc_tree_formal (
    lq_half_bits,
    sq_pick_bits,
    lq_kill_bits,
    sq_low_bits,
    sq_high_bits
);

`include "nas_params.vh"

  // Tree sizes as the allocator instantiates them
  localparam LQ_HALF_W  = LQ_IDX_W - 1;

  input wire [(1<<LQ_HALF_W)-1:0]    lq_half_bits;
  input wire [(1<<SQ_IDX_W)-1:0]     sq_pick_bits;
  input wire [(1<<LQ_IDX_W)-1:0]     lq_kill_bits;
  input wire [(1<<(SQ_CNT_W-1))-1:0] sq_low_bits;
  input wire [(1<<(SQ_CNT_W-2))-1:0] sq_high_bits;

  // ===========================================================================
  // Pick trees
  // ===========================================================================
  wire [LQ_HALF_W-1:0] lq_low;
  wire [LQ_HALF_W-1:0] lq_high;
  wire [SQ_IDX_W-1:0]  sq_low;
  wire [SQ_IDX_W-1:0]  sq_high;

  nas_alloc_pick #(
      .IDX_W(LQ_HALF_W)
  ) u_pick_lq (
      .bits    (lq_half_bits),
      .low_idx (lq_low),
      .high_idx(lq_high)
  );

  nas_alloc_pick #(
      .IDX_W(SQ_IDX_W)
  ) u_pick_sq (
      .bits    (sq_pick_bits),
      .low_idx (sq_low),
      .high_idx(sq_high)
  );

  // ===========================================================================
  // Count trees
  // ===========================================================================
  wire [LQ_IDX_W:0]   lq_count;
  wire [SQ_CNT_W-1:0] sq_low_count;
  wire [SQ_CNT_W-2:0] sq_high_count;

  nas_alloc_count #(
      .LEVELS(LQ_IDX_W)
  ) u_count_lq (
      .bits (lq_kill_bits),
      .count(lq_count)
  );

  nas_alloc_count #(
      .LEVELS(SQ_CNT_W - 1)
  ) u_count_sq_low (
      .bits (sq_low_bits),
      .count(sq_low_count)
  );

  nas_alloc_count #(
      .LEVELS(SQ_CNT_W - 2)
  ) u_count_sq_high (
      .bits (sq_high_bits),
      .count(sq_high_count)
  );

  // ===========================================================================
  // References
  // ===========================================================================
  // Lowest and highest set bit by a plain scan, defined for a non-zero
  // vector only, and the number of set bits.
  reg [LQ_HALF_W-1:0] lq_low_ref;
  reg [LQ_HALF_W-1:0] lq_high_ref;
  reg [SQ_IDX_W-1:0]  sq_low_ref;
  reg [SQ_IDX_W-1:0]  sq_high_ref;
  reg [LQ_IDX_W:0]    lq_count_ref;
  reg [SQ_CNT_W-1:0]  sq_low_count_ref;
  reg [SQ_CNT_W-2:0]  sq_high_count_ref;

  always @(*) begin
    lq_low_ref        = '0;
    lq_high_ref       = '0;
    sq_low_ref        = '0;
    sq_high_ref       = '0;
    lq_count_ref      = '0;
    sq_low_count_ref  = '0;
    sq_high_count_ref = '0;
    for (int i = (1 << LQ_HALF_W) - 1; i >= 0; i--) if (lq_half_bits[i]) lq_low_ref = LQ_HALF_W'(i);
    for (int i = 0; i < (1 << LQ_HALF_W); i++) if (lq_half_bits[i]) lq_high_ref = LQ_HALF_W'(i);
    for (int i = (1 << SQ_IDX_W) - 1; i >= 0; i--) if (sq_pick_bits[i]) sq_low_ref = SQ_IDX_W'(i);
    for (int i = 0; i < (1 << SQ_IDX_W); i++) if (sq_pick_bits[i]) sq_high_ref = SQ_IDX_W'(i);
    for (int i = 0; i < (1 << LQ_IDX_W); i++) lq_count_ref = lq_count_ref + lq_kill_bits[i];
    for (int i = 0; i < (1 << (SQ_CNT_W - 1)); i++) sq_low_count_ref = sq_low_count_ref + sq_low_bits[i];
    for (int i = 0; i < (1 << (SQ_CNT_W - 2)); i++) sq_high_count_ref = sq_high_count_ref + sq_high_bits[i];
  end

  always @(*) begin
    if (lq_half_bits != '0) begin
      a_lq_low : assert (lq_low == lq_low_ref);
      a_lq_high : assert (lq_high == lq_high_ref);
    end
    if (sq_pick_bits != '0) begin
      a_sq_low : assert (sq_low == sq_low_ref);
      a_sq_high : assert (sq_high == sq_high_ref);
    end
    a_lq_count : assert (lq_count == lq_count_ref);
    a_sq_low_count : assert (sq_low_count == sq_low_count_ref);
    a_sq_high_count : assert (sq_high_count == sq_high_count_ref);
  end

endmodule

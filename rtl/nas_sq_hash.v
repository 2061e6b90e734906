// =============================================================================
// nas_sq_hash.v : searched-store filter bucket of a word address
// =============================================================================

module nas_sq_hash (
    word_addr,
    bucket
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Fold geometry
  // ---------------------------------------------------------------------------
  localparam FOLDS    = (WORD_ADDR_W + FILTER_IDX_W - 1) / FILTER_IDX_W;
  localparam FOLDED_W = FOLDS * FILTER_IDX_W;

  input  wire [WORD_ADDR_W-1:0]  word_addr;
  output reg  [FILTER_IDX_W-1:0] bucket;

  // ---------------------------------------------------------------------------
  // XOR fold of the word address
  // ---------------------------------------------------------------------------
  wire [FOLDED_W-1:0] padded = {{(FOLDED_W - WORD_ADDR_W) {1'b0}}, word_addr};

  always @(*) begin : p_fold
    integer fold;
    bucket = {FILTER_IDX_W{1'b0}};
    for (fold = 0; fold < FOLDS; fold = fold + 1) begin
      bucket = bucket ^ padded[fold*FILTER_IDX_W+:FILTER_IDX_W];
    end
  end

endmodule

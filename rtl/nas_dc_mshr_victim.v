// =============================================================================
// nas_dc_mshr_victim.v : victim way choice for one requester
// =============================================================================

module nas_dc_mshr_victim (
    way_valid,
    way_tags,
    plru,
    excluded,
    found,
    victim_way,
    victim_valid,
    victim_tag
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire [DC_WAYS-1:0] way_valid;
  input wire [DC_WAYS*DC_TAG_W-1:0] way_tags;
  input wire [DC_PLRU_W-1:0] plru;
  input wire [DC_WAYS-1:0] excluded;
  output wire found;
  output wire [DC_WAY_W-1:0] victim_way;
  output wire victim_valid;
  output wire [DC_TAG_W-1:0] victim_tag;

  // ===========================================================================
  // Eligible ways
  // ===========================================================================
  wire [DC_WAYS-1:0] eligible;
  wire [DC_WAYS-1:0] empty;

  assign eligible = ~excluded;
  assign empty    = eligible & ~way_valid;

  // ===========================================================================
  // First invalid eligible way
  // ===========================================================================
  reg [DC_WAY_W-1:0] empty_way;

  always @(*) begin : p_empty_way
    integer w;
    empty_way = {DC_WAY_W{1'b0}};
    for (w = DC_WAYS - 1; w >= 0; w = w - 1) begin
      if (empty[w]) empty_way = w[DC_WAY_W-1:0];
    end
  end

  // ===========================================================================
  // Pseudo-LRU walk over eligible ways
  // ===========================================================================
  // Node n has children 2n+1 (lower ways) and 2n+2 (upper ways); a set bit
  // points to the upper child. The walk leaves the pointed child when that
  // subtree holds no eligible way.
  wire [         3:0] pair_any;
  wire [         1:0] quad_any;
  wire                quad_up;
  wire [         1:0] pair_idx;
  wire                pair_up;
  wire [         1:0] leaf_idx;
  wire                leaf_up;
  wire [DC_WAY_W-1:0] plru_way;

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      assign pair_any[pair] = eligible[2*pair] | eligible[2*pair+1];
    end
  endgenerate

  assign quad_any[0]  = pair_any[0] | pair_any[1];
  assign quad_any[1]  = pair_any[2] | pair_any[3];

  assign quad_up      = plru[0] ? quad_any[1] : !quad_any[0];

  assign pair_idx     = {quad_up, 1'b0};
  assign pair_up      = plru[1+quad_up] ? pair_any[pair_idx+2'd1] : !pair_any[pair_idx];

  assign leaf_idx     = {quad_up, pair_up};
  assign leaf_up      = plru[3+leaf_idx] ? eligible[{leaf_idx, 1'b1}] : !eligible[{leaf_idx, 1'b0}];

  assign plru_way     = {quad_up, pair_up, leaf_up};

  // ===========================================================================
  // Choice
  // ===========================================================================
  assign found        = |eligible;
  assign victim_valid = !(|empty);
  assign victim_way   = (|empty) ? empty_way : plru_way;
  assign victim_tag   = way_tags[victim_way*DC_TAG_W+:DC_TAG_W];

endmodule

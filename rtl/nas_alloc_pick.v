// =============================================================================
// nas_alloc_pick.v : lowest and highest set bit of a free vector
// =============================================================================

module nas_alloc_pick (
    bits,
    low_idx,
    high_idx
);

  parameter IDX_W = 5;

  localparam WIDTH = 1 << IDX_W;

  input  wire [WIDTH-1:0] bits;
  output wire [IDX_W-1:0] low_idx;
  output wire [IDX_W-1:0] high_idx;

  // ---------------------------------------------------------------------------
  // Binary tree, one level per index bit
  // ---------------------------------------------------------------------------
  // Level l holds WIDTH >> l nodes, each with the low and high offsets of its
  // subtree (l bits). Every level below the root also carries an any flag.
  // The result is undefined for an all-zero vector.
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= IDX_W; level = level + 1) begin : g_level
      localparam NODES = WIDTH >> level;

      wire [NODES*level-1:0] low;
      wire [NODES*level-1:0] high;

      if (level < IDX_W) begin : g_flag
        wire [NODES-1:0] any;

        for (node = 0; node < NODES; node = node + 1) begin : g_node
          if (level == 1) begin : g_leaf
            assign any[node] = bits[2*node] | bits[2*node+1];
          end else begin : g_inner
            assign any[node] = g_level[level-1].g_flag.any[2*node] |
                g_level[level-1].g_flag.any[2*node+1];
          end
        end
      end

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign low[node]  = ~bits[2*node];
          assign high[node] = bits[2*node+1];
        end else begin : g_inner
          wire             left_any;
          wire             right_any;
          wire [level-2:0] left_low;
          wire [level-2:0] right_low;
          wire [level-2:0] left_high;
          wire [level-2:0] right_high;

          assign left_any   = g_level[level-1].g_flag.any[2*node];
          assign right_any  = g_level[level-1].g_flag.any[2*node+1];
          assign left_low   = g_level[level-1].low[(2*node)*(level-1)+:(level-1)];
          assign right_low  = g_level[level-1].low[(2*node+1)*(level-1)+:(level-1)];
          assign left_high  = g_level[level-1].high[(2*node)*(level-1)+:(level-1)];
          assign right_high = g_level[level-1].high[(2*node+1)*(level-1)+:(level-1)];

          assign low[node*level+:level]  = left_any ? {1'b0, left_low} : {1'b1, right_low};
          assign high[node*level+:level] = right_any ? {1'b1, right_high} : {1'b0, left_high};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Root
  // ---------------------------------------------------------------------------
  assign low_idx  = g_level[IDX_W].low;
  assign high_idx = g_level[IDX_W].high;

endmodule

// =============================================================================
// nas_alloc_count.v : adder-tree population count
// =============================================================================

module nas_alloc_count (
    bits,
    count
);

  parameter LEVELS = 6;

  localparam WIDTH = 1 << LEVELS;

  input  wire [WIDTH-1:0]  bits;
  output wire [LEVELS:0]   count;

  // ---------------------------------------------------------------------------
  // Pairwise sums, one level per bit of the result
  // ---------------------------------------------------------------------------
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = WIDTH >> level;

      wire [NODES*(level+1)-1:0] sum;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign sum[node*2+:2] = {1'b0, bits[2*node]} + {1'b0, bits[2*node+1]};
        end else begin : g_inner
          assign sum[node*(level+1)+:(level+1)] =
              {1'b0, g_level[level-1].sum[(2*node)*level+:level]} +
              {1'b0, g_level[level-1].sum[(2*node+1)*level+:level]};
        end
      end
    end
  endgenerate

  assign count = g_level[LEVELS].sum;

endmodule

// ============================================================================
// atq_rsq_first.v : lowest set bit, balanced tree
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_first #(
    parameter WIDTH   = 64,
    parameter INDEX_W = $clog2(WIDTH)
) (
    input  wire [  WIDTH-1:0] bits,
    output wire               found,
    output wire [INDEX_W-1:0] index
);

  // Each level pairs the nodes of the level below, the lower half winning.
  // WIDTH must be a power of two.
  wire [        WIDTH-1:0] level_found[0:INDEX_W];
  wire [WIDTH*INDEX_W-1:0] level_index[0:INDEX_W];

  assign level_found[0] = bits;
  assign level_index[0] = {(WIDTH * INDEX_W) {1'b0}};

  genvar level;
  genvar node;
  generate
    for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
      localparam NODES = WIDTH >> (level + 1);
      localparam [INDEX_W-1:0] UPPER = 1 << level;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire               low_found = level_found[level][2*node];
        wire               high_found = level_found[level][2*node+1];
        wire [INDEX_W-1:0] low_index = level_index[level][2*node*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] high_index = level_index[level][(2*node+1)*INDEX_W+:INDEX_W];

        assign level_found[level+1][node] = low_found || high_found;
        assign level_index[level+1][node*INDEX_W+:INDEX_W] = low_found ? low_index
                                                                       : (high_index | UPPER);
      end

      // Unused upper nodes of this level
      if (NODES < WIDTH) begin : g_rest
        assign level_found[level+1][WIDTH-1:NODES] = {(WIDTH - NODES) {1'b0}};
        assign level_index[level+1][WIDTH*INDEX_W-1:NODES*INDEX_W] =
            {((WIDTH - NODES) * INDEX_W) {1'b0}};
      end
    end
  endgenerate

  assign found = level_found[INDEX_W][0];
  assign index = level_index[INDEX_W][INDEX_W-1:0];

endmodule

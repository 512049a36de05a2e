// =============================================================================
// thb_prio_enc.v
// Lowest-set-bit priority encoder
// =============================================================================

module thb_prio_enc #(
    parameter N       = 8,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] in,
    output wire [INDEX_W-1:0] index,
    output wire               found
);

  // Leaves are padded to a power of two with zeros
  localparam LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam LEAVES = 1 << LEVELS;

  wire [LEAVES-1:0] leaf_in;

  assign leaf_in = {{(LEAVES - N) {1'b0}}, in};

  // ===========================================================================
  // Reduction tree
  // ===========================================================================

  // Level l holds LEAVES >> l nodes, each with a found bit and the l low bits
  // of the index within its subtree. The lower child wins, and an empty
  // subtree has index zero so that index is zero when nothing is found.
  genvar level, node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      wire [(LEAVES>>level)-1:0] node_found;
      wire [          level-1:0] node_index [0:(LEAVES>>level)-1];

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        wire low_found;
        wire high_found;
        wire take_high = high_found && !low_found;

        assign node_found[node] = low_found || high_found;

        if (level == 1) begin : g_leaf_pair
          assign low_found = leaf_in[2*node];
          assign high_found = leaf_in[2*node+1];
          assign node_index[node] = take_high;
        end else begin : g_merge
          assign low_found = g_level[level-1].node_found[2*node];
          assign high_found = g_level[level-1].node_found[2*node+1];
          assign node_index[node] = {
            take_high,
            low_found ? g_level[level-1].node_index[2*node] : g_level[level-1].node_index[2*node+1]
          };
        end
      end
    end

    // =========================================================================
    // Outputs
    // =========================================================================

    if (LEVELS > 0) begin : g_tree
      assign found = g_level[LEVELS].node_found[0];
      assign index = g_level[LEVELS].node_index[0];
    end else begin : g_single
      assign found = leaf_in[0];
      assign index = {INDEX_W{1'b0}};
    end
  endgenerate

endmodule

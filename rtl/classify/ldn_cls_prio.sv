// Lowest-index priority encoder

module ldn_cls_prio #(
    parameter  int unsigned ENTRIES = 256,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0] match,
    output logic               hit,
    output logic [INDEX_W-1:0] index
);

  // Merge pairs of nodes level by level. A node's index is zero when it has no
  // hit, so the left child's index can be taken whenever the left child hits.
  for (genvar level = 0; level <= INDEX_W; level++) begin : g_level
    localparam int unsigned NODES = ENTRIES >> level;

    logic [  NODES-1:0] node_hit;
    logic [INDEX_W-1:0] node_index[NODES];

    if (level == 0) begin : g_leaf
      assign node_hit = match;
      for (genvar n = 0; n < NODES; n++) begin : g_node
        assign node_index[n] = '0;
      end
    end else begin : g_merge
      for (genvar n = 0; n < NODES; n++) begin : g_node
        logic left_hit;
        logic right_hit;

        assign left_hit = g_level[level-1].node_hit[2*n];
        assign right_hit = g_level[level-1].node_hit[2*n+1];
        assign node_hit[n] = left_hit || right_hit;

        assign node_index[n] = (left_hit ? g_level[level-1].node_index[2*n] :
            g_level[level-1].node_index[2*n+1]) |
            (INDEX_W'(!left_hit && right_hit) << (level - 1));
      end
    end
  end

  assign hit   = g_level[INDEX_W].node_hit[0];
  assign index = g_level[INDEX_W].node_index[0];

endmodule

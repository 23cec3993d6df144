// Two-rail checker tree reducing NUM_PAIRS pairs to one
module pdl_two_rail_tree #(
    parameter int unsigned NUM_PAIRS = 2
) (
    input  logic [NUM_PAIRS-1:0][1:0] pairs_i,
    output logic [          1:0]      pair_o
);

  localparam int unsigned NUM_NODES = 2 * NUM_PAIRS - 1;

  // Heap order: node k has children 2k+1 and 2k+2, the leaves are the last NUM_PAIRS
  // nodes and node 0 is the root. Depth is ceil(log2(NUM_PAIRS)).
  logic [NUM_NODES-1:0][1:0] node;

  // Leaves
  for (genvar i = 0; i < NUM_PAIRS; i++) begin : g_leaf
    assign node[NUM_PAIRS-1+i] = pairs_i[i];
  end

  // Cells
  for (genvar k = 0; k < NUM_PAIRS - 1; k++) begin : g_cell
    pdl_two_rail_cell u_cell (
        .left_i (node[2*k+1]),
        .right_i(node[2*k+2]),
        .pair_o (node[k])
    );
  end

  assign pair_o = node[0];

endmodule

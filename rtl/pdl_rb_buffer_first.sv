// Find-first of the epoch buffer: the lowest set bit of a vector, as a tree of 2:1 selects
module pdl_rb_buffer_first #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o
);

  if (WIDTH == 1) begin : gen_single
    assign found_o = bits_i[0];
    assign index_o = '0;
  end else begin : gen_tree
    localparam int unsigned PADDED = 1 << INDEX_W;

    logic [PADDED-1:0] padded;

    assign padded = PADDED'(bits_i);

    // Level l holds one node per 2^(l+1) bits, each with l+1 index bits
    for (genvar level = 0; level < INDEX_W; level++) begin : gen_level
      localparam int unsigned NODES = PADDED >> (level + 1);

      logic [NODES-1:0] found;
      logic [NODES-1:0][level:0] index;

      for (genvar node = 0; node < NODES; node++) begin : gen_node
        if (level == 0) begin : gen_leaf
          assign found[node] = padded[2*node] || padded[2*node+1];
          assign index[node] = !padded[2*node];
        end else begin : gen_inner
          logic low_found;
          logic high_found;

          assign low_found = gen_level[level-1].found[2*node];
          assign high_found = gen_level[level-1].found[2*node+1];
          assign found[node] = low_found || high_found;
          assign index[node] = low_found ? {1'b0, gen_level[level-1].index[2*node]}
                                         : {1'b1, gen_level[level-1].index[2*node+1]};
        end
      end
    end

    assign found_o = gen_level[INDEX_W-1].found[0];
    assign index_o = gen_level[INDEX_W-1].index[0];
  end

endmodule

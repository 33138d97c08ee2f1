// Lowest set bit of a request vector, found by a binary tree of depth log2(N)
module sf_host_first #(
    parameter int unsigned N = 128,
    localparam int unsigned IdxWidth = $clog2(N)
) (
    input  logic [       N-1:0] req_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o
);

  localparam int unsigned Width = 1 << IdxWidth;

  logic [Width-1:0] padded;

  if (Width == N) begin : g_exact
    assign padded = req_i;
  end else begin : g_pad
    assign padded = {{(Width - N) {1'b0}}, req_i};
  end

  // Level l has one node per 2^l requests, and a node's index holds the bits below l
  for (genvar l = 0; l <= IdxWidth; l++) begin : g_level
    localparam int unsigned Nodes = Width >> l;

    logic [Nodes-1:0]               valid;
    logic [Nodes-1:0][IdxWidth-1:0] idx;

    if (l == 0) begin : g_leaf
      assign valid = padded;
      assign idx   = '0;
    end else begin : g_node
      localparam logic [IdxWidth-1:0] UpperHalf = IdxWidth'(1'b1) << (l - 1);

      for (genvar i = 0; i < Nodes; i++) begin : g_pair
        assign valid[i] = g_level[l-1].valid[2*i] || g_level[l-1].valid[2*i+1];
        assign idx[i] = g_level[l-1].valid[2*i] ? g_level[l-1].idx[2*i]
                                                : (g_level[l-1].idx[2*i+1] | UpperHalf);
      end
    end
  end

  assign valid_o = g_level[IdxWidth].valid[0];
  assign idx_o   = g_level[IdxWidth].idx[0];

endmodule

// Lowest set bit, binary tree

module mw_cmd_pick #(
    parameter int unsigned Width = 64,
    localparam int unsigned IndexWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] req_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  // Each level halves the candidates and the lower half wins
  for (genvar l = 0; l <= IndexWidth; l++) begin : g_level
    localparam int unsigned Nodes = Width >> l;
    logic [Nodes-1:0] valid;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : g_leaf
      assign valid = req_i;
      assign index = '0;
    end else begin : g_node
      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        assign valid[n] = g_level[l-1].valid[2*n] || g_level[l-1].valid[2*n+1];
        assign index[n] = g_level[l-1].valid[2*n] ? g_level[l-1].index[2*n] :
                          (g_level[l-1].index[2*n+1] | IndexWidth'(1 << (l - 1)));
      end
    end
  end

  assign valid_o = g_level[IndexWidth].valid[0];
  assign index_o = g_level[IndexWidth].index[0];

endmodule

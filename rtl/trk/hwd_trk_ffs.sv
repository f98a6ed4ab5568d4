// =============================================================================
// hwd_trk_ffs.sv : find first set bit, binary tree
// =============================================================================

module hwd_trk_ffs #(
  parameter  int unsigned Width = 64,
  localparam int unsigned IdxW  = $clog2(Width)
) (
  input  logic [Width-1:0] req_i,
  output logic             valid_o,
  output logic [ IdxW-1:0] idx_o
);

  localparam int unsigned Nodes = 2 * Width - 1;

  logic            node_valid[Nodes];
  logic [IdxW-1:0] node_idx  [Nodes];

  if (Width != (1 << IdxW)) begin : g_width_check
    $error("hwd_trk_ffs: Width must be a power of two");
  end

  // leaves
  for (genvar i = 0; i < Width; i++) begin : g_leaf
    assign node_valid[Width-1+i] = req_i[i];
    assign node_idx[Width-1+i]   = IdxW'(i);
  end

  // lower index wins at every node
  for (genvar n = 0; n < Width - 1; n++) begin : g_node
    assign node_valid[n] = node_valid[2*n+1] || node_valid[2*n+2];
    assign node_idx[n]   = node_valid[2*n+1] ? node_idx[2*n+1] : node_idx[2*n+2];
  end

  assign valid_o = node_valid[0];
  assign idx_o   = node_idx[0];

endmodule

// =============================================================================
// hwd_trk_pick_chk.sv : tracker pickers against a bit scan
// =============================================================================

module hwd_trk_pick_chk #(
  parameter  int unsigned Width = 64,
  localparam int unsigned IdxW  = $clog2(Width)
) (
  input logic [Width-1:0] req_i,
  input logic [ IdxW-1:0] start_i
);

  logic            ffs_valid;
  logic [IdxW-1:0] ffs_idx;
  logic            rr_valid;
  logic [IdxW-1:0] rr_idx;

  hwd_trk_ffs #(
    .Width (Width)
  ) u_ffs (
    .req_i   (req_i),
    .valid_o (ffs_valid),
    .idx_o   (ffs_idx)
  );

  hwd_trk_rr #(
    .Width (Width)
  ) u_rr (
    .req_i   (req_i),
    .start_i (start_i),
    .valid_o (rr_valid),
    .idx_o   (rr_idx)
  );

  // ===========================================================================
  // Reference scans
  // ===========================================================================

  // lowest set bit
  logic            low_found;
  logic [IdxW-1:0] low_idx;

  always_comb begin
    low_found = 1'b0;
    low_idx   = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        low_found = 1'b1;
        low_idx   = IdxW'(i);
      end
    end
  end

  // first set bit walking up from start_i, wrapping
  logic            wrap_found;
  logic [IdxW-1:0] wrap_idx;
  logic [IdxW-1:0] probe;

  always_comb begin
    wrap_found = 1'b0;
    wrap_idx   = '0;
    for (int unsigned step = 0; step < Width; step++) begin
      probe = start_i + IdxW'(step);
      if (!wrap_found && req_i[probe]) begin
        wrap_found = 1'b1;
        wrap_idx   = probe;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    assert (ffs_valid == low_found);
    assert (!low_found || (ffs_idx == low_idx));
    assert (rr_valid == wrap_found);
    assert (!wrap_found || (rr_idx == wrap_idx));
  end

endmodule

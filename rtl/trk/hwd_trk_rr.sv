// =============================================================================
// hwd_trk_rr.sv : round-robin pick from a start index
// =============================================================================

module hwd_trk_rr #(
  parameter  int unsigned Width = 64,
  localparam int unsigned IdxW  = $clog2(Width)
) (
  input  logic [Width-1:0] req_i,
  input  logic [ IdxW-1:0] start_i,
  output logic             valid_o,
  output logic [ IdxW-1:0] idx_o
);

  logic [Width-1:0] upper_mask;
  logic [Width-1:0] upper_req;
  logic             upper_valid;
  logic [ IdxW-1:0] upper_idx;
  logic             any_valid;
  logic [ IdxW-1:0] any_idx;

  // requests at or above the start index first
  assign upper_mask = {Width{1'b1}} << start_i;
  assign upper_req  = req_i & upper_mask;

  hwd_trk_ffs #(
    .Width (Width)
  ) u_upper (
    .req_i   (upper_req),
    .valid_o (upper_valid),
    .idx_o   (upper_idx)
  );

  hwd_trk_ffs #(
    .Width (Width)
  ) u_any (
    .req_i   (req_i),
    .valid_o (any_valid),
    .idx_o   (any_idx)
  );

  assign valid_o = any_valid;
  assign idx_o   = upper_valid ? upper_idx : any_idx;

endmodule

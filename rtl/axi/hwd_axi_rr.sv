// =============================================================================
// hwd_axi_rr.sv : round-robin arbiter with index output
// =============================================================================

module hwd_axi_rr #(
  parameter int unsigned NumReq = 4,
  localparam int unsigned IdxW  = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NumReq-1:0] req_i,
  input  logic              take_i,
  output logic              valid_o,
  output logic [IdxW-1:0]   idx_o
);

  `include "hwd_assert.svh"

  logic [NumReq-1:0] above_q;
  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] pick;

  // requesters after the last winner first, then from index 0
  assign masked  = req_i & above_q;
  assign pick    = (masked != '0) ? (masked & ~(masked - 1'b1)) : (req_i & ~(req_i - 1'b1));
  assign valid_o = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (pick[i]) begin
        idx_o = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (take_i && valid_o) begin
      above_q <= ~(pick | (pick - 1'b1));
    end
  end

  `HWD_ASSERT_ONEHOT0(a_rr_pick_onehot, pick, clk_i, rst_ni)
  `HWD_ASSERT(a_rr_take_valid, take_i |-> valid_o, clk_i, rst_ni)

endmodule

// =============================================================================
// hwd_rr_arb.sv : round-robin arbiter
// =============================================================================

module hwd_rr_arb #(
  parameter  int unsigned NumReq = 4,
  localparam int unsigned IdxW   = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NumReq-1:0] req_i,
  input  logic              take_i,
  output logic              valid_o,
  output logic [NumReq-1:0] gnt_o,
  output logic [IdxW-1:0]   idx_o
);

  `include "hwd_assert.svh"

  logic [NumReq-1:0] above_q;
  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] masked_first;
  logic [NumReq-1:0] plain_first;

  // first request above the last grant, else the first one
  assign masked       = req_i & above_q;
  assign masked_first = masked & ~(masked - 1'b1);
  assign plain_first  = req_i & ~(req_i - 1'b1);
  assign gnt_o        = (masked != '0) ? masked_first : plain_first;
  assign valid_o      = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt_o[i]) begin
        idx_o = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (take_i && valid_o) begin
      above_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  `HWD_ASSERT_ONEHOT0(a_gnt_onehot, gnt_o, clk_i, rst_ni)
  `HWD_ASSERT(a_gnt_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_gnt_work_conserving, valid_o |-> gnt_o != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_take_valid, take_i |-> valid_o, clk_i, rst_ni)

endmodule

// =============================================================================
// hwd_rr_arb.sv : round-robin arbiter
// =============================================================================

module hwd_rr_arb #(
  parameter int unsigned NumReq = 4
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NumReq-1:0] req_i,
  input  logic              enable_i,
  output logic [NumReq-1:0] gnt_o
);

  `include "hwd_assert.svh"

  logic [NumReq-1:0] above_q;
  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] masked_first;
  logic [NumReq-1:0] plain_first;

  // requesters after the last grant first, then from index 0
  assign masked       = req_i & above_q;
  assign masked_first = masked & ~(masked - 1'b1);
  assign plain_first  = req_i & ~(req_i - 1'b1);
  assign gnt_o        = !enable_i ? '0 : (masked != '0) ? masked_first : plain_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (gnt_o != '0) begin
      above_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  `HWD_ASSERT_ONEHOT0(a_gnt_onehot, gnt_o, clk_i, rst_ni)
  `HWD_ASSERT(a_gnt_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_gnt_work_conserving, enable_i && (req_i != '0) |-> gnt_o != '0, clk_i, rst_ni)

endmodule

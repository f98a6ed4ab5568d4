// =============================================================================
// hwd_rr_arb_chk.sv : round-robin grant rules and wait bound
// =============================================================================

module hwd_rr_arb_chk #(
  parameter  int unsigned NumReq = 4,
  localparam int unsigned IdxW   = (NumReq > 1) ? $clog2(NumReq) : 1,
  localparam int unsigned WaitW  = $clog2(NumReq + 1)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic [NumReq-1:0] req_i,
  input logic              take_i
);

  logic              valid;
  logic [NumReq-1:0] gnt;
  logic [IdxW-1:0]   idx;

  hwd_rr_arb #(
    .NumReq (NumReq)
  ) u_dut (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .take_i  (take_i),
    .valid_o (valid),
    .gnt_o   (gnt),
    .idx_o   (idx)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Grants to others while a request is held
  // ===========================================================================

  logic             taken;
  logic [WaitW-1:0] wait_q [NumReq];

  assign taken = take_i && valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumReq; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumReq; i++) begin
        if (!req_i[i] || (taken && gnt[i])) begin
          wait_q[i] <= '0;
        end else if (taken && (wait_q[i] != WaitW'(NumReq))) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // one-hot, only to a requester, never idle with a request
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (valid == (req_i != '0));
      assert ((req_i == '0) || (gnt != '0));

      for (int unsigned i = 0; i < NumReq; i++) begin
        // index names the granted bit
        assert (!gnt[i] || (idx == IdxW'(i)));

        // After NumReq - 1 grants to others a held request is next.
        assert (!(req_i[i] && (wait_q[i] >= WaitW'(NumReq - 1))) || gnt[i]);
      end
    end
  end

endmodule

// =============================================================================
// hwd_credit_tx_chk.sv : D2H credit counter against a reference count
// =============================================================================

module hwd_credit_tx_chk #(
  parameter int unsigned Width = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input logic credit_i,
  input logic send_i
);

  localparam int unsigned Limit = (1 << Width) - 1;

  logic avail;

  hwd_credit_tx #(
    .Width (Width)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .credit_i (credit_i),
    .send_i   (send_i),
    .avail_o  (avail)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Reference count
  // ===========================================================================

  // Wider than the counter, so a wrap in the block shows as a mismatch.
  int unsigned held_q;
  int unsigned held_d;

  assign held_d = held_q + 32'(credit_i) - 32'(send_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 0;
    end else begin
      held_q <= held_d;
    end
  end

  // ===========================================================================
  // Link layer and channel
  // ===========================================================================

  // The link layer keeps at most Limit credits outstanding at the block, and
  // the channel sends only while the block shows a credit.
  always_comb begin
    if (rst_ni) begin
      assume (held_d <= Limit);
      assume (!send_i || avail);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      assert (held_q <= Limit);
      assert (avail == (held_q != 0));
      assert (!send_i || (held_q != 0));
    end
  end

endmodule

// =============================================================================
// hwd_credit_rx.sv : H2D credit return and host credit count
// =============================================================================

module hwd_credit_rx #(
  parameter int unsigned Depth = 32
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic init_done_i,
  input  logic msg_valid_i,
  output logic accept_o,
  input  logic free_i,
  output logic credit_o
);

  `include "hwd_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [CountW-1:0] owed_q;
  logic [CountW-1:0] owed_d;
  logic [CountW-1:0] host_q;
  logic [CountW-1:0] host_d;
  logic              credit_q;
  logic              give;

  // credits owed to the host
  assign give   = init_done_i && (owed_q != '0);
  assign owed_d = owed_q - CountW'(give) + CountW'(free_i);

  // The host may use a credit from the cycle after its pulse, so the pulse on
  // credit_q joins the host count only at the next edge. A message in the
  // cycle of the pulse finds the count without it.
  assign accept_o = msg_valid_i && (host_q != '0);
  assign host_d   = host_q + CountW'(credit_q) - CountW'(accept_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= CountW'(Depth);
      host_q   <= '0;
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_d;
      host_q   <= host_d;
      credit_q <= give;
    end
  end

  assign credit_o = credit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_credit_total, 32'(owed_q) + 32'(host_q) + 32'(credit_q) <= Depth, clk_i,
              rst_ni)
  `HWD_ASSERT(a_free_bounded, free_i |-> 32'(owed_q) + 32'(host_q) + 32'(credit_q) < Depth,
              clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_msg_valid_known, msg_valid_i, clk_i, rst_ni)

  // credits from pulses of earlier cycles, counted from the ports alone
`ifndef SYNTHESIS
  logic [CountW-1:0] earlier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_q <= '0;
    end else begin
      earlier_q <= earlier_q + CountW'(credit_o) - CountW'(accept_o);
    end
  end

  `HWD_ASSERT(a_accept_earlier_pulse, accept_o |-> earlier_q != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_refuse_without_credit, msg_valid_i && (earlier_q != '0) |-> accept_o, clk_i,
              rst_ni)
`endif

endmodule

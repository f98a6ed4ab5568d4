// =============================================================================
// hwd_credit_rx_chk.sv : H2D credit return against reference counts
// =============================================================================

module hwd_credit_rx_chk #(
  parameter  int unsigned Depth  = 32,
  // room for one credit over the limit, so an overrun cannot wrap unseen
  localparam int unsigned CountW = $clog2(Depth + 2)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,
  input logic msg_valid_i,
  input logic free_i
);

  logic accept;
  logic credit;

  hwd_credit_rx #(
    .Depth (Depth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .msg_valid_i (msg_valid_i),
    .accept_o    (accept),
    .free_i      (free_i),
    .credit_o    (credit)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  // Credits held by the host, entries in use and credits still owed. The
  // host may use a pulse's credit from the next cycle on, so a message in the
  // cycle of the pulse finds only the credits of earlier pulses.
  logic [CountW-1:0] host_q;
  logic [CountW-1:0] used_q;
  logic [CountW-1:0] owed_now;
  logic              init_done_q;
  logic              owing_q;

  assign owed_now = CountW'(Depth) - host_q - CountW'(credit) - used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q      <= '0;
      used_q      <= '0;
      init_done_q <= 1'b0;
      owing_q     <= 1'b0;
    end else begin
      host_q      <= host_q + CountW'(credit) - CountW'(accept);
      used_q      <= used_q + CountW'(accept) - CountW'(free_i);
      init_done_q <= init_done_i;
      owing_q     <= (owed_now != 0);
    end
  end

  // ===========================================================================
  // FIFO side
  // ===========================================================================

  // an entry is freed only after its message was accepted
  always_comb if (rst_ni) assume (!free_i || (used_q != 0));

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // never more credits out than entries
      assert (host_q + CountW'(credit) + used_q <= CountW'(Depth));

      // a message is taken exactly when an earlier pulse left the host a credit
      assert (accept == (msg_valid_i && (host_q != 0)));

      // no pulse before init done
      assert (!credit || init_done_q);

      // an owed credit is returned on the next cycle, so none is lost
      assert (!(init_done_q && owing_q) || credit);
    end
  end

endmodule

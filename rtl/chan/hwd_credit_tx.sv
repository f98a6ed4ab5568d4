// =============================================================================
// hwd_credit_tx.sv : D2H link credit counter
// =============================================================================

module hwd_credit_tx
  import hwd_pkg::*;
#(
  parameter int unsigned Width = CreditW
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic credit_i,
  input  logic send_i,
  output logic avail_o
);

  `include "hwd_assert.svh"

  localparam logic [Width-1:0] MaxCount = '1;

  logic [Width-1:0] count_q;
  logic [Width-1:0] count_d;

  assign avail_o = (count_q != '0);

  // A credit that would overflow the counter is dropped, so the block sends
  // less than it may and never more.
  always_comb begin
    count_d = count_q;
    if (credit_i && !(count_q == MaxCount && !send_i)) begin
      count_d = count_d + 1'b1;
    end
    if (send_i) begin
      count_d = count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  `HWD_ASSERT(a_send_needs_credit, send_i |-> avail_o, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_credit_known, credit_i, clk_i, rst_ni)

endmodule

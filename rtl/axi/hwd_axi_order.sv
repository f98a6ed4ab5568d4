// =============================================================================
// hwd_axi_order.sv : per-ID linked lists of buffer entries
// =============================================================================

module hwd_axi_order
  import hwd_pkg::*;
#(
  parameter int unsigned NumEntries = 64,
  localparam int unsigned NumIds    = 1 << AxiIdW,
  localparam int unsigned IdxW      = $clog2(NumEntries)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          push_i,
  input  logic [AxiIdW-1:0]             push_id_i,
  input  logic [IdxW-1:0]               push_idx_i,
  input  logic                          pop_i,
  input  logic [AxiIdW-1:0]             pop_id_i,
  output logic [NumIds-1:0]             head_valid_o,
  output logic [NumIds-1:0][IdxW-1:0]   head_idx_o
);

  `include "hwd_assert.svh"

  logic [NumIds-1:0]           valid_q;
  logic [NumIds-1:0][IdxW-1:0] head_q;
  logic [NumIds-1:0][IdxW-1:0] tail_q;
  logic [IdxW-1:0]             next_q [NumEntries];
  logic                        pop_single;
  logic                        push_empty;

  assign head_valid_o = valid_q;
  assign head_idx_o   = head_q;

  // a pop of the only entry empties the list unless the same ID pushes
  assign pop_single = pop_i && (head_q[pop_id_i] == tail_q[pop_id_i]);
  assign push_empty = !valid_q[push_id_i] || (pop_single && (pop_id_i == push_id_i));

  // ===========================================================================
  // Heads and tails
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (pop_i) begin
        if (pop_single) begin
          valid_q[pop_id_i] <= 1'b0;
        end else begin
          head_q[pop_id_i] <= next_q[head_q[pop_id_i]];
        end
      end
      if (push_i) begin
        valid_q[push_id_i] <= 1'b1;
        tail_q[push_id_i]  <= push_idx_i;
        if (push_empty) begin
          head_q[push_id_i] <= push_idx_i;
        end
      end
    end
  end

  // ===========================================================================
  // Links, payload only
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push_i && !push_empty) begin
      next_q[tail_q[push_id_i]] <= push_idx_i;
    end
  end

  `HWD_ASSERT(a_order_pop_nonempty, pop_i |-> valid_q[pop_id_i], clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_order_push_known, push_i, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_order_pop_known, pop_i, clk_i, rst_ni)

endmodule

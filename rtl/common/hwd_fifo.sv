// =============================================================================
// hwd_fifo.sv : flop FIFO with valid/ready ends
// =============================================================================

module hwd_fifo #(
  parameter int unsigned Depth = 4,
  parameter type         T     = logic,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  T                  push_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output T                  pop_o,
  output logic [CountW-1:0] count_o
);

  `include "hwd_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T                  mem_q [Depth];
  logic [PtrW-1:0]   rd_ptr_q;
  logic [PtrW-1:0]   wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o  = (count_q != '0);
  assign pop_o        = mem_q[rd_ptr_q];
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage, payload only
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_i;
    end
  end

  `HWD_ASSERT(a_fifo_count_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  `HWD_ASSERT(a_fifo_ptr_count,
              ((32'(wr_ptr_q) + Depth - 32'(rd_ptr_q)) % Depth) == (32'(count_q) % Depth),
              clk_i, rst_ni)
  `HWD_ASSERT(a_fifo_push_held, push_valid_i && !push_ready_o |=> push_valid_i, clk_i, rst_ni)

endmodule

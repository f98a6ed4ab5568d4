// =============================================================================
// hwd_axi_fill_land.sv : landing registers for one H2D Data lane
// =============================================================================

module hwd_axi_fill_land
  import hwd_pkg::*;
#(
  parameter int unsigned PortId = 0,
  parameter int unsigned Depth  = 4,
  localparam int unsigned PtrW   = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic     [NumBanks-1:0]       fill_valid_i,
  input  rb_fill_t [NumBanks-1:0]       fill_i,
  output logic                          fill_ready_o,
  output logic                          pop_valid_o,
  input  logic                          pop_ready_i,
  output rb_fill_t                      pop_o
);

  `include "hwd_assert.svh"

  rb_fill_t            mem_q [Depth];
  logic [PtrW-1:0]     rd_ptr_q;
  logic [PtrW-1:0]     wr_ptr_q;
  logic [CountW-1:0]   count_q;
  logic [NumBanks-1:0] mine;
  logic [CountW-1:0]   arriving;
  logic                pop;

  // Several slices can hold a half for this lane at once, and one ready takes
  // them all, so ready asks for room for every half offered to this port.
  always_comb begin
    arriving = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      mine[b]  = fill_valid_i[b] && (fill_i[b].port == port_t'(PortId));
      arriving = arriving + CountW'(mine[b]);
    end
  end

  assign fill_ready_o = (32'(count_q) + 32'(arriving)) <= Depth;
  assign pop_valid_o  = (count_q != '0);
  assign pop_o        = mem_q[rd_ptr_q];
  assign pop          = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (fill_ready_o) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(arriving);
        count_q  <= count_q + arriving - CountW'(pop);
      end else begin
        count_q <= count_q - CountW'(pop);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
    end
  end

  // halves take consecutive slots in bank order
  logic [NumBanks-1:0][PtrW-1:0] slot;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      slot[b] = wr_ptr_q;
      for (int unsigned a = 0; a < b; a++) begin
        slot[b] = slot[b] + PtrW'(mine[a]);
      end
    end
  end

  // payload only
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fill_ready_o && mine[b]) begin
        mem_q[slot[b]] <= fill_i[b];
      end
    end
  end

  `HWD_ASSERT(a_land_bound, count_q <= CountW'(Depth), clk_i, rst_ni)
  `HWD_ASSERT(a_land_depth_pow2, (Depth & (Depth - 1)) == 0, clk_i, rst_ni)

endmodule

// =============================================================================
// hwd_axi_free.sv : free entry list with registered next index
// =============================================================================

module hwd_axi_free #(
  parameter int unsigned NumEntries = 64,
  localparam int unsigned IdxW      = $clog2(NumEntries)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  alloc_i,
  input  logic [NumEntries-1:0] release_i,
  output logic                  free_valid_o,
  output logic [IdxW-1:0]       free_idx_o,
  output logic [NumEntries-1:0] busy_o
);

  `include "hwd_assert.svh"

  logic [NumEntries-1:0] busy_q;
  logic [NumEntries-1:0] busy_d;
  logic [NumEntries-1:0] taken;
  logic                  free_valid_d;
  logic [IdxW-1:0]       free_idx_d;

  assign busy_o = busy_q;
  assign taken  = alloc_i ? (NumEntries'(1) << free_idx_o) : '0;
  assign busy_d = (busy_q | taken) & ~release_i;

  // lowest free entry for the next cycle
  always_comb begin
    free_valid_d = 1'b0;
    free_idx_d   = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (!busy_d[i]) begin
        free_valid_d = 1'b1;
        free_idx_d   = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      free_valid_o <= 1'b0;
      free_idx_o   <= '0;
    end else begin
      busy_q       <= busy_d;
      free_valid_o <= free_valid_d;
      free_idx_o   <= free_idx_d;
    end
  end

  `HWD_ASSERT(a_free_alloc_valid, alloc_i |-> free_valid_o, clk_i, rst_ni)
  `HWD_ASSERT(a_free_alloc_idle, alloc_i |-> !busy_q[free_idx_o], clk_i, rst_ni)
  `HWD_ASSERT(a_free_release_busy, (release_i & ~busy_q) == '0, clk_i, rst_ni)

endmodule

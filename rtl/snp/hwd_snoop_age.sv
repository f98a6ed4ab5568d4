// =============================================================================
// hwd_snoop_age.sv : slot age matrix and oldest-first selects
// =============================================================================

module hwd_snoop_age #(
  parameter int unsigned Entries = 32,
  parameter int unsigned NumSel  = 1,
  localparam int unsigned IdxW   = $clog2(Entries)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // new entry, younger than every live one
  input  logic                             alloc_valid_i,
  input  logic [IdxW-1:0]                  alloc_idx_i,
  input  logic [Entries-1:0]               live_i,

  // oldest of each candidate set
  input  logic [NumSel-1:0][Entries-1:0]   cand_i,
  output logic [NumSel-1:0][Entries-1:0]   oldest_o,

  // youngest of one candidate set
  input  logic [Entries-1:0]               young_cand_i,
  output logic [Entries-1:0]               youngest_o
);

  `include "hwd_assert.svh"

  // older_q[i][j] is set when entry j arrived before entry i
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] younger;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc_valid_i) begin
      for (int i = 0; i < Entries; i++) begin
        if (IdxW'(i) == alloc_idx_i) begin
          older_q[i]    <= live_i;
          older_q[i][i] <= 1'b0;
        end else begin
          older_q[i][alloc_idx_i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        younger[i][j] = older_q[j][i];
      end
    end
  end

  // ===========================================================================
  // Selects
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NumSel; s++) begin
      for (int i = 0; i < Entries; i++) begin
        oldest_o[s][i] = cand_i[s][i] && ((cand_i[s] & older_q[i]) == '0);
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_youngest
    assign youngest_o[i] = young_cand_i[i] && ((young_cand_i & younger[i]) == '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic order_ok;

  // every pair of live entries is ordered exactly one way
  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      if (older_q[i][i]) begin
        order_ok = 1'b0;
      end
      for (int j = i + 1; j < Entries; j++) begin
        if (live_i[i] && live_i[j] && (older_q[i][j] == older_q[j][i])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  `HWD_ASSERT(a_age_order, order_ok, clk_i, rst_ni)
  `HWD_ASSERT(a_alloc_not_live, alloc_valid_i |-> !live_i[alloc_idx_i], clk_i, rst_ni)
  for (genvar s = 0; s < NumSel; s++) begin : g_sel_chk
    `HWD_ASSERT_ONEHOT0(a_oldest_onehot, oldest_o[s], clk_i, rst_ni)
    `HWD_ASSERT(a_oldest_found, |cand_i[s] |-> |oldest_o[s], clk_i, rst_ni)
  end
  `HWD_ASSERT_ONEHOT0(a_youngest_onehot, youngest_o, clk_i, rst_ni)
  `HWD_ASSERT(a_youngest_found, |young_cand_i |-> |youngest_o, clk_i, rst_ni)

endmodule

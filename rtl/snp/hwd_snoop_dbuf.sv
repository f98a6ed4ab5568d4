// =============================================================================
// hwd_snoop_dbuf.sv : snoop data buffer lines and their reservation
// =============================================================================

module hwd_snoop_dbuf
  import hwd_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // one line per presenting bank
  input  logic      [NumBanks-1:0]          reserve_req_i,
  output logic      [NumBanks-1:0]          reserve_gnt_o,
  output sdb_idx_t  [NumBanks-1:0]          reserve_idx_o,

  // lines from the data arrays
  input  logic      [NumBanks-1:0]          line_valid_i,
  input  data_out_t [NumBanks-1:0]          line_i,

  // give back and read
  input  logic      [SnpDataLines-1:0]      release_i,
  output logic      [SnpDataLines-1:0]      full_o,
  input  sdb_idx_t                          rd_idx_i,
  output line_t                             rd_data_o
);

  `include "hwd_assert.svh"

  typedef logic [SnpDataLines-1:0] sdb_vec_t;

  function automatic sdb_idx_t first_set(sdb_vec_t vec);
    sdb_idx_t idx;
    idx = '0;
    for (int i = SnpDataLines - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = sdb_idx_t'(i);
      end
    end
    return idx;
  endfunction

  sdb_vec_t           busy_q;
  sdb_vec_t           full_q;
  sdb_vec_t           reserved;
  sdb_vec_t           filled;
  line_t              data_q [SnpDataLines];
  line_t              fill_sel [SnpDataLines];
  logic   [BankW-1:0] rotate_q;

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // Banks take free lines in an order that rotates every cycle, so a bank
  // cannot be starved of lines when most of them are in use.
  always_comb begin
    sdb_vec_t left;
    left          = ~busy_q;
    reserved      = '0;
    reserve_gnt_o = '0;
    reserve_idx_o = '0;
    for (int k = 0; k < NumBanks; k++) begin
      logic [BankW-1:0] bank;
      bank                = rotate_q + BankW'(k);
      reserve_idx_o[bank] = first_set(left);
      if (reserve_req_i[bank] && (|left)) begin
        reserve_gnt_o[bank]            = 1'b1;
        reserved[reserve_idx_o[bank]]  = 1'b1;
        left[reserve_idx_o[bank]]      = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Line state and data
  // ===========================================================================

  always_comb begin
    filled = '0;
    for (int i = 0; i < SnpDataLines; i++) begin
      fill_sel[i] = line_i[0].data;
      for (int b = 0; b < NumBanks; b++) begin
        if (line_valid_i[b] && (line_i[b].dst == DstSnoop) &&
            (line_i[b].sdb_idx == sdb_idx_t'(i))) begin
          filled[i]   = 1'b1;
          fill_sel[i] = line_i[b].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      full_q   <= '0;
      rotate_q <= '0;
    end else begin
      busy_q   <= (busy_q | reserved) & ~release_i;
      full_q   <= (full_q | filled) & ~release_i;
      rotate_q <= rotate_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SnpDataLines; i++) begin
      if (filled[i]) begin
        data_q[i] <= fill_sel[i];
      end
    end
  end

  assign full_o    = full_q;
  assign rd_data_o = data_q[rd_idx_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_release_busy, (release_i & ~busy_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_fill_busy, (filled & ~busy_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_fill_once, (filled & full_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_full_busy, (full_q & ~busy_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_gnt_req, (reserve_gnt_o & ~reserve_req_i) == '0, clk_i, rst_ni)

endmodule

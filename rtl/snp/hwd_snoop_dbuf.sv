// =============================================================================
// hwd_snoop_dbuf.sv : snoop data buffer, one line per slot
// =============================================================================

module hwd_snoop_dbuf
  import hwd_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // lines from the data arrays
  input  logic      [NumBanks-1:0]          line_valid_i,
  input  data_out_t [NumBanks-1:0]          line_i,

  // line copied from a victim entry
  input  logic                              copy_valid_i,
  input  sdb_idx_t                          copy_idx_i,
  input  line_t                             copy_data_i,

  // empty and read
  input  logic      [SnpDataLines-1:0]      clear_i,
  output logic      [SnpDataLines-1:0]      full_o,
  input  sdb_idx_t                          rd_idx_i,
  output line_t                             rd_data_o
);

  `include "hwd_assert.svh"

  typedef logic [SnpDataLines-1:0] sdb_vec_t;

  // Packed, so that synthesis keeps the lines in flops.
  logic     [SnpDataLines-1:0][LineW-1:0] data_q;
  sdb_vec_t                               full_q;
  sdb_vec_t                               filled;
  sdb_vec_t                               copied;
  logic     [SnpDataLines-1:0][LineW-1:0] fill_sel;
  logic     [SnpDataLines-1:0]            writers_ok;

  // ===========================================================================
  // Writes
  // ===========================================================================

  always_comb begin
    filled     = '0;
    copied     = '0;
    writers_ok = '1;
    for (int i = 0; i < SnpDataLines; i++) begin
      int writers;
      writers     = 0;
      fill_sel[i] = copy_data_i;
      for (int b = 0; b < NumBanks; b++) begin
        if (line_valid_i[b] && (line_i[b].dst == DstSnoop) &&
            (line_i[b].sdb_idx == sdb_idx_t'(i))) begin
          filled[i]   = 1'b1;
          fill_sel[i] = line_i[b].data;
          writers     = writers + 1;
        end
      end
      if (copy_valid_i && (copy_idx_i == sdb_idx_t'(i))) begin
        copied[i] = 1'b1;
        writers   = writers + 1;
      end
      writers_ok[i] = (writers <= 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      full_q <= (full_q | filled | copied) & ~clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SnpDataLines; i++) begin
      if (filled[i] || copied[i]) begin
        data_q[i] <= fill_sel[i];
      end
    end
  end

  assign full_o    = full_q;
  assign rd_data_o = data_q[rd_idx_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_write_once, ((filled | copied) & full_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_one_writer, &writers_ok, clk_i, rst_ni)
  `HWD_ASSERT(a_clear_full, (clear_i & ~full_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_clear_not_written, (clear_i & (filled | copied)) == '0, clk_i, rst_ni)

endmodule

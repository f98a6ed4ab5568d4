// =============================================================================
// hwd_axi_spill.sv : per-bank wait lists for line requests
// =============================================================================

module hwd_axi_spill
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
#(
  parameter int unsigned NumEntries = 64
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // lines from the split or the W walk
  input  logic                           in_valid_i,
  input  bank_t                          in_bank_i,
  input  line_req_t                      in_i,

  // lines to the bank queues
  output logic      [NumBanks-1:0]       out_valid_o,
  input  logic      [NumBanks-1:0]       out_ready_i,
  output line_req_t [NumBanks-1:0]       out_o
);

  `include "hwd_assert.svh"

  localparam int unsigned CountW = $clog2(NumEntries + 1);

  // ===========================================================================
  // Wait lists
  // ===========================================================================

  // A line that its bank queue cannot take waits here, linked into its bank's
  // list by its buffer line index, which no other live line shares. A bank
  // with a list takes the list head, and new lines join the tail. The index
  // field of an entry is never read, because the slot number is the index.
  line_req_t entry_q [NumEntries];
  buf_idx_t  next_q  [NumEntries];

  logic     [NumBanks-1:0]             waiting;
  logic     [NumBanks-1:0]             join_list;
  logic     [NumBanks-1:0]             leave_list;
  buf_idx_t [NumBanks-1:0]             head_q;
  buf_idx_t [NumBanks-1:0]             tail_q;
  logic     [NumBanks-1:0][CountW-1:0] count_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      waiting[b]     = (count_q[b] != '0);
      out_valid_o[b] = waiting[b] || (in_valid_i && (in_bank_i == bank_t'(b)));
      out_o[b]       = in_i;
      if (waiting[b]) begin
        out_o[b]         = entry_q[head_q[b]];
        out_o[b].buf_idx = head_q[b];
      end
      leave_list[b]  = waiting[b] && out_ready_i[b];
      join_list[b]   = in_valid_i && (in_bank_i == bank_t'(b)) &&
                       (waiting[b] || !out_ready_i[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        count_q[b] <= count_q[b] + CountW'(join_list[b]) - CountW'(leave_list[b]);
        if (join_list[b]) begin
          tail_q[b] <= in_i.buf_idx;
        end
        if (join_list[b] && (count_q[b] == CountW'(leave_list[b]))) begin
          head_q[b] <= in_i.buf_idx;
        end else if (leave_list[b]) begin
          head_q[b] <= next_q[head_q[b]];
        end
      end
    end
  end

  // Payload only. A line joins only the list of its own bank. The tail of an
  // empty list is stale and may by now sit in another bank's list, so its
  // link is left alone.
  always_ff @(posedge clk_i) begin
    if (|join_list) begin
      entry_q[in_i.buf_idx] <= in_i;
    end
    if (|(join_list & waiting)) begin
      next_q[tail_q[in_bank_i]] <= in_i.buf_idx;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // buffer lines in some list, for the checks only
  logic [NumEntries-1:0] listed_q;
  int unsigned           total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (leave_list[b]) begin
          listed_q[head_q[b]] <= 1'b0;
        end
      end
      if (in_valid_i && (join_list != '0)) begin
        listed_q[in_i.buf_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    total = 0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      total += 32'(count_q[b]);
    end
  end

  `HWD_ASSERT(a_join_unique, in_valid_i |-> !listed_q[in_i.buf_idx], clk_i, rst_ni)
  `HWD_ASSERT(a_listed_total, $countones(listed_q) == total, clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_join_one, join_list, clk_i, rst_ni)

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `HWD_ASSERT_STABLE(a_out_held, out_valid_o[b], out_ready_i[b], out_o[b], clk_i, rst_ni)
    `HWD_ASSERT(a_head_listed, waiting[b] |-> listed_q[head_q[b]], clk_i, rst_ni)
    `HWD_ASSERT(a_tail_listed, waiting[b] |-> listed_q[tail_q[b]], clk_i, rst_ni)
    `HWD_ASSERT(a_out_bank, out_valid_o[b] |-> addr_bank(out_o[b].addr) == bank_t'(b), clk_i,
                rst_ni)
  end
`endif

  `HWD_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)

endmodule

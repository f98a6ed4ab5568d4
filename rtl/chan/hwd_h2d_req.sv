// =============================================================================
// hwd_h2d_req.sv : H2D Request queue ordered behind responses
// =============================================================================

module hwd_h2d_req
  import hwd_pkg::*;
#(
  localparam int unsigned PendingW = $clog2(H2dRspDepth + 2)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                init_done_i,

  // link
  input  logic                link_valid_i,
  input  h2d_req_t            link_i,
  output logic                credit_o,

  // snoop engine
  output logic                snp_valid_o,
  input  logic                snp_ready_i,
  output h2d_req_t            snp_o,
  input  logic                slot_free_i,

  // responses ahead of each snoop
  input  logic [1:0]          rsp_deliver_i,
  input  logic [PendingW-1:0] rsp_pending_i,

  // errors
  output err_evt_t            credit_err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned Depth  = H2dReqDepth;
  localparam int unsigned PtrW   = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic push;

  // H2D Request credits follow the snoop slots, not the queue entries.
  hwd_credit_rx #(
    .Depth (Depth)
  ) u_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .msg_valid_i (link_valid_i),
    .accept_o    (push),
    .free_i      (slot_free_i),
    .credit_o    (credit_o)
  );

  // ===========================================================================
  // Queue
  // ===========================================================================

  // Each entry counts the H2D responses that arrived no later than it and have
  // not yet been taken by their unit. It leaves in the cycle its last one is
  // taken or later, so a GO is always seen by its slice before a snoop that
  // the host sent after it.
  h2d_req_t            mem_q   [Depth];
  logic [PendingW-1:0] older_q [Depth];
  logic [PtrW-1:0]     wr_ptr_q;
  logic [PtrW-1:0]     rd_ptr_q;
  logic [CountW-1:0]   count_q;
  logic                head_valid;
  logic                pop;

  assign head_valid = (count_q != '0) && (older_q[rd_ptr_q] <= PendingW'(rsp_deliver_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (push && (wr_ptr_q == PtrW'(i))) begin
          older_q[i] <= rsp_pending_i;
        end else if (older_q[i] > PendingW'(rsp_deliver_i)) begin
          older_q[i] <= older_q[i] - PendingW'(rsp_deliver_i);
        end else begin
          older_q[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= link_i;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic     out_valid_q;
  h2d_req_t out_q;

  assign pop = head_valid && (!out_valid_q || snp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (pop) begin
      out_valid_q <= 1'b1;
    end else if (snp_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q <= mem_q[rd_ptr_q];
    end
  end

  assign snp_valid_o = out_valid_q;
  assign snp_o       = out_q;

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    credit_err_o       = '0;
    credit_err_o.valid = link_valid_i && !push;
    credit_err_o.cls   = ErrReqCredit;
    credit_err_o.uqid  = link_i.uqid;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_queue_no_overflow, push |-> (count_q != CountW'(Depth)) || pop, clk_i, rst_ni)
  `HWD_ASSERT(a_queue_count_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  `HWD_ASSERT(a_queue_ptr_count,
              ((32'(wr_ptr_q) + Depth - 32'(rd_ptr_q)) % Depth) == (32'(count_q) % Depth),
              clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_snp_stable, out_valid_q, snp_ready_i, out_q, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_link_valid_known, link_valid_i, clk_i, rst_ni)

endmodule

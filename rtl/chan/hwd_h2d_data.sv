// =============================================================================
// hwd_h2d_data.sv : one H2D Data lane, FIFO and CQID routing
// =============================================================================

module hwd_h2d_data
  import hwd_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     init_done_i,

  // link
  input  logic                     link_valid_i,
  input  h2d_data_t                link_i,
  output logic                     credit_o,

  // tracker slices
  output logic      [NumBanks-1:0] trk_valid_o,
  input  logic      [NumBanks-1:0] trk_ready_i,
  output h2d_data_t                data_o,

  // errors
  output err_evt_t                 credit_err_o,
  output err_evt_t                 route_err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned Depth    = H2dLaneDepth;
  localparam int unsigned PtrW     = $clog2(Depth);
  localparam int unsigned CountW   = $clog2(Depth + 1);
  // The register file wrapper tiles 64-row macros, so a lane deeper than 16
  // halves uses the lower part of one 64-row array. A lane of 16 halves or
  // fewer fits in flops, where the wrapper needs no tile.
  localparam int unsigned RamDepth = (Depth > 16) ? 64 : Depth;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  typedef struct packed {
    cqid_t cqid;
    logic  half;
  } data_meta_t;

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic push;
  logic pop;

  hwd_credit_rx #(
    .Depth (Depth)
  ) u_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .msg_valid_i (link_valid_i),
    .accept_o    (push),
    .free_i      (pop),
    .credit_o    (credit_o)
  );

  // ===========================================================================
  // FIFO, CQID in flops and half data in a register file
  // ===========================================================================

  data_meta_t        meta_q [Depth];
  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              head_valid;
  data_meta_t        head;
  logic              ram_read;

  assign head_valid = (count_q != '0);
  assign head       = meta_q[rd_ptr_q];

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

  always_ff @(posedge clk_i) begin
    if (push) begin
      meta_q[wr_ptr_q] <= '{cqid: link_i.cqid, half: link_i.half};
    end
  end

  // The array output register is the payload of the lane's output stage. It
  // is read only when that stage loads, so it holds while a slice stalls.
  hwd_rf_1r1w #(
    .Depth (RamDepth),
    .Width (HalfW)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (push),
    .waddr_i (RamAddrW'(wr_ptr_q)),
    .wdata_i (link_i.data),
    .wmask_i ('1),
    .re_i    (ram_read),
    .raddr_i (RamAddrW'(rd_ptr_q)),
    .rdata_o (data_o.data)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [NumBanks-1:0] trk_valid_q;
  data_meta_t          out_q;
  logic                out_accept;
  logic                head_bad;
  logic                drop;

  assign head_bad   = head.cqid[CqidW-1];
  assign out_accept = ((trk_valid_q & trk_ready_i) != '0);
  assign drop       = head_valid && head_bad;
  assign ram_read   = head_valid && !head_bad && ((trk_valid_q == '0) || out_accept);
  assign pop        = drop || ram_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= '0;
    end else if (ram_read) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        trk_valid_q[b] <= (head.cqid[TrkIdxW+:BankW] == bank_t'(b));
      end
    end else if (out_accept) begin
      trk_valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      out_q <= head;
    end
  end

  assign trk_valid_o = trk_valid_q;
  assign data_o.cqid = out_q.cqid;
  assign data_o.half = out_q.half;

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    credit_err_o       = '0;
    credit_err_o.valid = link_valid_i && !push;
    credit_err_o.cls   = ErrDataCredit;
    credit_err_o.cqid  = link_i.cqid;

    route_err_o        = '0;
    route_err_o.valid  = drop;
    route_err_o.cls    = ErrDataCqid;
    route_err_o.cqid   = head.cqid;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_lane_no_overflow, push |-> count_q != CountW'(Depth), clk_i, rst_ni)
  `HWD_ASSERT(a_lane_ptr_count,
              ((32'(wr_ptr_q) + Depth - 32'(rd_ptr_q)) % Depth) == (32'(count_q) % Depth),
              clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_out_onehot, trk_valid_q, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_out_stable, trk_valid_q != '0, out_accept, {trk_valid_q, data_o}, clk_i,
                     rst_ni)
  `HWD_ASSERT_KNOWN(a_link_valid_known, link_valid_i, clk_i, rst_ni)

endmodule

// =============================================================================
// hwd_h2d_rsp.sv : H2D Response FIFO and CQID routing
// =============================================================================

module hwd_h2d_rsp
  import hwd_pkg::*;
#(
  localparam int unsigned PendingW = $clog2(H2dRspDepth + 2)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    init_done_i,

  // link
  input  logic                    link_valid_i,
  input  h2d_rsp_t                link_i,
  output logic                    credit_o,

  // tracker slices and victim buffer
  output logic     [NumBanks-1:0] trk_valid_o,
  input  logic     [NumBanks-1:0] trk_ready_i,
  output logic                    vb_valid_o,
  input  logic                    vb_ready_i,
  output h2d_rsp_t                rsp_o,

  // ordering against H2D Request
  output logic     [1:0]          deliver_o,
  output logic     [PendingW-1:0] pending_o,

  // errors
  output err_evt_t                credit_err_o,
  output err_evt_t                route_err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned CountW = $clog2(H2dRspDepth + 1);

  // ===========================================================================
  // Credits and FIFO
  // ===========================================================================

  logic              push;
  logic              pop;
  logic              head_valid;
  logic              push_ready;
  h2d_rsp_t          head;
  logic [CountW-1:0] fifo_count;

  hwd_credit_rx #(
    .Depth (H2dRspDepth)
  ) u_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .msg_valid_i (link_valid_i),
    .accept_o    (push),
    .free_i      (pop),
    .credit_o    (credit_o)
  );

  hwd_fifo #(
    .Depth (H2dRspDepth),
    .T     (h2d_rsp_t)
  ) u_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push),
    .push_ready_o (push_ready),
    .push_i       (link_i),
    .pop_valid_o  (head_valid),
    .pop_ready_i  (pop),
    .pop_o        (head),
    .count_o      (fifo_count)
  );

  // ===========================================================================
  // CQID decode
  // ===========================================================================

  logic head_to_trk;
  logic head_to_vb;
  logic head_bad;

  assign head_to_trk = (head.opcode == H2dGo) && !head.cqid[CqidW-1];
  assign head_to_vb  = (head.opcode inside {H2dWritePull, H2dCmp})
                    && (head.cqid >= cqid_t'(VicCqidBase))
                    && (head.cqid < cqid_t'(VicCqidBase + NumVictims));
  assign head_bad    = !head_to_trk && !head_to_vb;

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [NumBanks-1:0] trk_valid_q;
  logic                vb_valid_q;
  h2d_rsp_t            out_q;
  logic                out_accept;
  logic                out_free;
  logic                load;
  logic                drop;

  // A bad CQID is dropped only when the register is free, so responses leave
  // in arrival order and the snoop queue can count them.
  assign out_accept = ((trk_valid_q & trk_ready_i) != '0) || (vb_valid_q && vb_ready_i);
  assign out_free   = ((trk_valid_q == '0) && !vb_valid_q) || out_accept;
  assign drop       = head_valid && head_bad && out_free;
  assign load       = head_valid && !head_bad && out_free;
  assign pop        = drop || load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= '0;
      vb_valid_q  <= 1'b0;
    end else if (load) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        trk_valid_q[b] <= head_to_trk && (head.cqid[TrkIdxW+:BankW] == bank_t'(b));
      end
      vb_valid_q <= head_to_vb;
    end else if (out_accept) begin
      trk_valid_q <= '0;
      vb_valid_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= head;
    end
  end

  assign trk_valid_o = trk_valid_q;
  assign vb_valid_o  = vb_valid_q;
  assign rsp_o       = out_q;

  // ===========================================================================
  // Responses not yet delivered
  // ===========================================================================

  // A snoop accepted in this cycle waits for every response counted here,
  // including one accepted in the same cycle.
  assign deliver_o = 2'(out_accept) + 2'(drop);
  assign pending_o = PendingW'(fifo_count) + PendingW'((trk_valid_q != '0) || vb_valid_q)
                   + PendingW'(push) - PendingW'(deliver_o);

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    credit_err_o       = '0;
    credit_err_o.valid = link_valid_i && !push;
    credit_err_o.cls   = ErrRspCredit;
    credit_err_o.cqid  = link_i.cqid;
    credit_err_o.uqid  = link_i.uqid;

    route_err_o        = '0;
    route_err_o.valid  = drop;
    route_err_o.cls    = ErrRspCqid;
    route_err_o.cqid   = head.cqid;
    route_err_o.uqid   = head.uqid;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_push_has_room, push |-> push_ready, clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_out_onehot, {trk_valid_q, vb_valid_q}, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_out_stable, (trk_valid_q != '0) || vb_valid_q, out_accept,
                     {trk_valid_q, vb_valid_q, out_q}, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_link_valid_known, link_valid_i, clk_i, rst_ni)

endmodule

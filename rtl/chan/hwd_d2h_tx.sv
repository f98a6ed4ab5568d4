// =============================================================================
// hwd_d2h_tx.sv : D2H channel arbiters, credits and link registers
// =============================================================================

module hwd_d2h_tx
  import hwd_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // link
  output logic                      d2h_req_valid_o,
  output d2h_req_t                  d2h_req_o,
  input  logic                      d2h_req_credit_i,
  output logic                      d2h_rsp_valid_o,
  output d2h_rsp_t                  d2h_rsp_o,
  input  logic                      d2h_rsp_credit_i,
  output logic                      d2h_data_valid_o,
  output d2h_data_t                 d2h_data_o,
  input  logic                      d2h_data_credit_i,

  // request sources
  input  logic     [NumBanks-1:0]   trk_req_valid_i,
  output logic     [NumBanks-1:0]   trk_req_ready_o,
  input  d2h_req_t [NumBanks-1:0]   trk_req_i,
  input  logic                      vb_req_valid_i,
  output logic                      vb_req_ready_o,
  input  d2h_req_t                  vb_req_i,

  // response and data sources
  input  logic                      snp_rsp_valid_i,
  output logic                      snp_rsp_ready_o,
  input  d2h_rsp_t                  snp_rsp_i,
  input  logic                      snp_data_valid_i,
  output logic                      snp_data_ready_o,
  input  d2h_data_t                 snp_data_i,
  input  logic                      vb_data_valid_i,
  output logic                      vb_data_ready_o,
  input  d2h_data_t                 vb_data_i
);

  `include "hwd_assert.svh"

  localparam int unsigned NumReqSrc = NumBanks + 1;
  localparam int unsigned VbSrc     = NumBanks;

  // ===========================================================================
  // D2H Request
  // ===========================================================================

  logic                           req_credit;
  logic     [NumReqSrc-1:0]       req_valid;
  logic     [NumReqSrc-1:0]       req_gnt;
  d2h_req_t [NumReqSrc-1:0]       req_src;
  d2h_req_t                       req_sel;
  logic                           req_send;
  logic                           req_valid_q;
  d2h_req_t                       req_q;

  assign req_valid = {vb_req_valid_i, trk_req_valid_i};
  assign req_src   = {vb_req_i, trk_req_i};

  hwd_credit_tx u_req_credit (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .credit_i (d2h_req_credit_i),
    .send_i   (req_send),
    .avail_o  (req_credit)
  );

  logic [NumReqSrc-1:0] req_pick;
  logic                 req_any;

  hwd_rr_arb #(
    .NumReq (NumReqSrc)
  ) u_req_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_valid),
    .take_i  (req_credit && req_any),
    .valid_o (req_any),
    .gnt_o   (req_pick),
    .idx_o   ()
  );

  assign req_gnt = req_credit ? req_pick : '0;

  always_comb begin
    req_sel = '0;
    for (int unsigned i = 0; i < NumReqSrc; i++) begin
      if (req_gnt[i]) begin
        req_sel = req_src[i];
      end
    end
  end

  assign req_send        = (req_gnt != '0);
  assign trk_req_ready_o = req_gnt[NumBanks-1:0];
  assign vb_req_ready_o  = req_gnt[VbSrc];

  // ===========================================================================
  // D2H Response
  // ===========================================================================

  logic     rsp_credit;
  logic     rsp_send;
  logic     rsp_valid_q;
  d2h_rsp_t rsp_q;

  hwd_credit_tx u_rsp_credit (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .credit_i (d2h_rsp_credit_i),
    .send_i   (rsp_send),
    .avail_o  (rsp_credit)
  );

  assign snp_rsp_ready_o = rsp_credit;
  assign rsp_send        = snp_rsp_valid_i && rsp_credit;

  // ===========================================================================
  // D2H Data, snoop data ahead of pull data
  // ===========================================================================

  logic      data_credit;
  logic      data_send;
  logic      data_valid_q;
  d2h_data_t data_q;

  hwd_credit_tx u_data_credit (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .credit_i (d2h_data_credit_i),
    .send_i   (data_send),
    .avail_o  (data_credit)
  );

  assign snp_data_ready_o = data_credit;
  assign vb_data_ready_o  = data_credit && !snp_data_valid_i;
  assign data_send        = data_credit && (snp_data_valid_i || vb_data_valid_i);

  // ===========================================================================
  // Link registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      rsp_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= req_send;
      rsp_valid_q  <= rsp_send;
      data_valid_q <= data_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_send) begin
      req_q <= req_sel;
    end
    if (rsp_send) begin
      rsp_q <= snp_rsp_i;
    end
    if (data_send) begin
      data_q <= snp_data_valid_i ? snp_data_i : vb_data_i;
    end
  end

  assign d2h_req_valid_o  = req_valid_q;
  assign d2h_req_o        = req_q;
  assign d2h_rsp_valid_o  = rsp_valid_q;
  assign d2h_rsp_o        = rsp_q;
  assign d2h_data_valid_o = data_valid_q;
  assign d2h_data_o       = data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar i = 0; i < NumReqSrc; i++) begin : g_req_hold
    `HWD_ASSERT_STABLE(a_req_src_stable, req_valid[i], req_gnt[i], req_src[i], clk_i, rst_ni)
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_trk_cqid
    `HWD_ASSERT(a_trk_req_cqid,
                trk_req_valid_i[b] |-> trk_req_i[b].cqid[CqidW-1:TrkIdxW] == (CqidW - TrkIdxW)'(b),
                clk_i, rst_ni)
  end

  `HWD_ASSERT_STABLE(a_snp_rsp_stable, snp_rsp_valid_i, snp_rsp_ready_o, snp_rsp_i, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_snp_data_stable, snp_data_valid_i, snp_data_ready_o, snp_data_i, clk_i,
                     rst_ni)
  `HWD_ASSERT(a_snoop_data_first, vb_data_ready_o |-> !snp_data_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_vb_data_stable, vb_data_valid_i, vb_data_ready_o, vb_data_i, clk_i, rst_ni)
  `HWD_ASSERT(a_vb_req_cqid, vb_req_valid_i |-> vb_req_i.cqid >= cqid_t'(VicCqidBase), clk_i,
              rst_ni)
  `HWD_ASSERT_KNOWN(a_link_valid_known, {req_valid_q, rsp_valid_q, data_valid_q}, clk_i, rst_ni)

endmodule

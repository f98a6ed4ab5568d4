// =============================================================================
// hwd_chan_ctrl.sv : link credits, channel FIFOs, registers, flush
// =============================================================================

module hwd_chan_ctrl
  import hwd_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          init_done_i,

  // D2H channels at the link
  output logic                                          d2h_req_valid_o,
  output d2h_req_t                                      d2h_req_o,
  input  logic                                          d2h_req_credit_i,
  output logic                                          d2h_rsp_valid_o,
  output d2h_rsp_t                                      d2h_rsp_o,
  input  logic                                          d2h_rsp_credit_i,
  output logic                                          d2h_data_valid_o,
  output d2h_data_t                                     d2h_data_o,
  input  logic                                          d2h_data_credit_i,

  // H2D channels at the link
  input  logic                                          h2d_req_valid_i,
  input  h2d_req_t                                      h2d_req_i,
  output logic                                          h2d_req_credit_o,
  input  logic                                          h2d_rsp_valid_i,
  input  h2d_rsp_t                                      h2d_rsp_i,
  output logic                                          h2d_rsp_credit_o,
  input  logic         [NumDataLanes-1:0]               h2d_data_valid_i,
  input  h2d_data_t    [NumDataLanes-1:0]               h2d_data_i,
  output logic         [NumDataLanes-1:0]               h2d_data_credit_o,

  // APB and interrupt
  input  logic                                          apb_psel_i,
  input  logic                                          apb_penable_i,
  input  logic                                          apb_pwrite_i,
  input  logic         [ApbAddrW-1:0]                   apb_paddr_i,
  input  logic         [31:0]                           apb_pwdata_i,
  output logic         [31:0]                           apb_prdata_o,
  output logic                                          apb_pready_o,
  output logic                                          apb_pslverr_o,
  output logic                                          irq_o,
  output logic         [NumPorts-1:0]                   own_read_o,

  // D2H Request sources
  input  logic         [NumBanks-1:0]                   trk_req_valid_i,
  output logic         [NumBanks-1:0]                   trk_req_ready_o,
  input  d2h_req_t     [NumBanks-1:0]                   trk_req_i,
  input  logic                                          vb_req_valid_i,
  output logic                                          vb_req_ready_o,
  input  d2h_req_t                                      vb_req_i,

  // D2H Response and Data sources
  input  logic                                          snp_rsp_valid_i,
  output logic                                          snp_rsp_ready_o,
  input  d2h_rsp_t                                      snp_rsp_i,
  input  logic                                          snp_data_valid_i,
  output logic                                          snp_data_ready_o,
  input  d2h_data_t                                     snp_data_i,
  input  logic                                          vb_data_valid_i,
  output logic                                          vb_data_ready_o,
  input  d2h_data_t                                     vb_data_i,

  // H2D Request to the snoop engine
  output logic                                          snp_req_valid_o,
  input  logic                                          snp_req_ready_i,
  output h2d_req_t                                      snp_req_o,
  input  logic                                          snp_slot_free_i,

  // H2D Response routing
  output logic         [NumBanks-1:0]                   trk_rsp_valid_o,
  input  logic         [NumBanks-1:0]                   trk_rsp_ready_i,
  output h2d_rsp_t                                      trk_rsp_o,
  output logic                                          vb_rsp_valid_o,
  input  logic                                          vb_rsp_ready_i,
  output h2d_rsp_t                                      vb_rsp_o,

  // H2D Data routing
  output logic         [NumBanks-1:0][NumDataLanes-1:0] trk_data_valid_o,
  input  logic         [NumBanks-1:0][NumDataLanes-1:0] trk_data_ready_i,
  output h2d_data_t    [NumDataLanes-1:0]               trk_data_o,

  // flush engine
  output flush_range_t                                  flush_o,
  output logic         [NumBanks-1:0]                   flush_valid_o,
  input  logic         [NumBanks-1:0]                   flush_ready_i,
  output set_t         [NumBanks-1:0]                   flush_set_o,
  input  logic         [NumBanks-1:0]                   flush_result_valid_i,
  input  flush_result_t [NumBanks-1:0]                  flush_result_i,
  input  logic         [NumBanks-1:0]                   trk_inrange_i,
  input  logic                                          vb_inrange_i,

  // status and errors
  input  logic         [NumBanks-1:0][TrkIdxW:0]        trk_live_i,
  input  logic         [SnpSlotW:0]                     snp_live_i,
  input  logic         [VicIdxW:0]                      vb_live_i,
  input  err_evt_t     [NumErrSrc-1:0]                  err_i
);

  `include "hwd_assert.svh"

  // ===========================================================================
  // D2H channels
  // ===========================================================================

  hwd_d2h_tx u_d2h (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .d2h_req_valid_o   (d2h_req_valid_o),
    .d2h_req_o         (d2h_req_o),
    .d2h_req_credit_i  (d2h_req_credit_i),
    .d2h_rsp_valid_o   (d2h_rsp_valid_o),
    .d2h_rsp_o         (d2h_rsp_o),
    .d2h_rsp_credit_i  (d2h_rsp_credit_i),
    .d2h_data_valid_o  (d2h_data_valid_o),
    .d2h_data_o        (d2h_data_o),
    .d2h_data_credit_i (d2h_data_credit_i),
    .trk_req_valid_i   (trk_req_valid_i),
    .trk_req_ready_o   (trk_req_ready_o),
    .trk_req_i         (trk_req_i),
    .vb_req_valid_i    (vb_req_valid_i),
    .vb_req_ready_o    (vb_req_ready_o),
    .vb_req_i          (vb_req_i),
    .snp_rsp_valid_i   (snp_rsp_valid_i),
    .snp_rsp_ready_o   (snp_rsp_ready_o),
    .snp_rsp_i         (snp_rsp_i),
    .snp_data_valid_i  (snp_data_valid_i),
    .snp_data_ready_o  (snp_data_ready_o),
    .snp_data_i        (snp_data_i),
    .vb_data_valid_i   (vb_data_valid_i),
    .vb_data_ready_o   (vb_data_ready_o),
    .vb_data_i         (vb_data_i)
  );

  // ===========================================================================
  // H2D channels
  // ===========================================================================

  localparam int unsigned NumLocalErr = 3 + 2 * NumDataLanes;
  localparam int unsigned NumLogSrc   = NumErrSrc + NumLocalErr;

  localparam int unsigned PendingW = $clog2(H2dRspDepth + 2);

  logic       [1:0]             rsp_deliver;
  logic       [PendingW-1:0]    rsp_pending;
  err_evt_t                     req_credit_err;
  err_evt_t                     rsp_credit_err;
  err_evt_t                     rsp_route_err;
  err_evt_t [NumDataLanes-1:0]  data_credit_err;
  err_evt_t [NumDataLanes-1:0]  data_route_err;

  hwd_h2d_rsp u_h2d_rsp (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_i  (init_done_i),
    .link_valid_i (h2d_rsp_valid_i),
    .link_i       (h2d_rsp_i),
    .credit_o     (h2d_rsp_credit_o),
    .trk_valid_o  (trk_rsp_valid_o),
    .trk_ready_i  (trk_rsp_ready_i),
    .vb_valid_o   (vb_rsp_valid_o),
    .vb_ready_i   (vb_rsp_ready_i),
    .rsp_o        (trk_rsp_o),
    .deliver_o    (rsp_deliver),
    .pending_o    (rsp_pending),
    .credit_err_o (rsp_credit_err),
    .route_err_o  (rsp_route_err)
  );

  assign vb_rsp_o = trk_rsp_o;

  hwd_h2d_req u_h2d_req (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done_i),
    .link_valid_i  (h2d_req_valid_i),
    .link_i        (h2d_req_i),
    .credit_o      (h2d_req_credit_o),
    .snp_valid_o   (snp_req_valid_o),
    .snp_ready_i   (snp_req_ready_i),
    .snp_o         (snp_req_o),
    .slot_free_i   (snp_slot_free_i),
    .rsp_deliver_i (rsp_deliver),
    .rsp_pending_i (rsp_pending),
    .credit_err_o  (req_credit_err)
  );

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane
    logic [NumBanks-1:0] lane_valid;
    logic [NumBanks-1:0] lane_ready;

    hwd_h2d_data u_h2d_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .link_valid_i (h2d_data_valid_i[l]),
      .link_i       (h2d_data_i[l]),
      .credit_o     (h2d_data_credit_o[l]),
      .trk_valid_o  (lane_valid),
      .trk_ready_i  (lane_ready),
      .data_o       (trk_data_o[l]),
      .credit_err_o (data_credit_err[l]),
      .route_err_o  (data_route_err[l])
    );

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign trk_data_valid_o[b][l] = lane_valid[b];
      assign lane_ready[b]          = trk_data_ready_i[b][l];
    end
  end

  // ===========================================================================
  // Error log
  // ===========================================================================

  // Local channel errors follow the units' sources, so a unit's error wins
  // the first-error record when both occur in one cycle.
  err_evt_t [NumLogSrc-1:0]     err_src;
  logic     [NumErrClasses-1:0] err_status;
  logic                         err_first_valid;
  err_class_e                   err_first_cls;
  cqid_t                        err_first_cqid;
  uqid_t                        err_first_uqid;
  logic     [31:0]              err_count;
  logic                         err_event;
  logic     [NumErrClasses-1:0] err_status_clear;
  logic                         err_count_clear;

  assign err_src[NumErrSrc-1:0] = err_i;
  assign err_src[NumErrSrc+0]   = req_credit_err;
  assign err_src[NumErrSrc+1]   = rsp_credit_err;
  assign err_src[NumErrSrc+2]   = rsp_route_err;
  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane_err
    assign err_src[NumErrSrc+3+2*l] = data_credit_err[l];
    assign err_src[NumErrSrc+4+2*l] = data_route_err[l];
  end

  hwd_err_log #(
    .NumSrc (NumLogSrc)
  ) u_err_log (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .evt_i          (err_src),
    .status_clear_i (err_status_clear),
    .count_clear_i  (err_count_clear),
    .status_o       (err_status),
    .first_valid_o  (err_first_valid),
    .first_cls_o    (err_first_cls),
    .first_cqid_o   (err_first_cqid),
    .first_uqid_o   (err_first_uqid),
    .count_o        (err_count),
    .event_o        (err_event)
  );

  // ===========================================================================
  // Flush engine
  // ===========================================================================

  logic       flush_start;
  logic       flush_all;
  line_addr_t flush_base;
  line_addr_t flush_limit;
  logic       flush_busy;
  logic       flush_done;

  hwd_flush u_flush (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .start_i              (flush_start),
    .all_i                (flush_all),
    .base_i               (flush_base),
    .limit_i              (flush_limit),
    .busy_o               (flush_busy),
    .done_o               (flush_done),
    .flush_o              (flush_o),
    .flush_valid_o        (flush_valid_o),
    .flush_ready_i        (flush_ready_i),
    .flush_set_o          (flush_set_o),
    .flush_result_valid_i (flush_result_valid_i),
    .flush_result_i       (flush_result_i),
    .trk_inrange_i        (trk_inrange_i),
    .vb_inrange_i         (vb_inrange_i)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  hwd_regs u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pready_o       (apb_pready_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .irq_o              (irq_o),
    .own_read_o         (own_read_o),
    .init_done_i        (init_done_i),
    .trk_live_i         (trk_live_i),
    .snp_live_i         (snp_live_i),
    .vb_live_i          (vb_live_i),
    .flush_busy_i       (flush_busy),
    .flush_done_i       (flush_done),
    .flush_start_o      (flush_start),
    .flush_all_o        (flush_all),
    .flush_base_o       (flush_base),
    .flush_limit_o      (flush_limit),
    .err_status_i       (err_status),
    .err_first_valid_i  (err_first_valid),
    .err_first_cls_i    (err_first_cls),
    .err_first_cqid_i   (err_first_cqid),
    .err_first_uqid_i   (err_first_uqid),
    .err_count_i        (err_count),
    .err_event_i        (err_event),
    .err_status_clear_o (err_status_clear),
    .err_count_clear_o  (err_count_clear)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_STABLE(a_snp_req_stable, snp_req_valid_o, snp_req_ready_i, snp_req_o, clk_i, rst_ni)
  `HWD_ASSERT(a_init_done_held, init_done_i |=> init_done_i, clk_i, rst_ni)

endmodule

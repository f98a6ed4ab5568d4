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

endmodule

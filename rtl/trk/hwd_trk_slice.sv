// =============================================================================
// hwd_trk_slice.sv : 64 device request trackers of one bank
// =============================================================================

module hwd_trk_slice
  import hwd_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,

  // bank pipeline
  output logic                                          free_valid_o,
  output trk_idx_t                                      free_idx_o,
  input  logic                                          alloc_valid_i,
  input  trk_alloc_t                                    alloc_i,
  output logic                                          op_valid_o,
  input  logic                                          op_ready_i,
  output trk_op_t                                       op_o,
  input  logic                                          replay_valid_i,
  input  trk_replay_t                                   replay_i,
  input  trk_idx_t                                      query_idx_i,
  output trk_status_t                                   status_o,
  input  logic                                          park_valid_i,
  input  trk_idx_t                                      park_idx_i,
  input  logic                                          retire_valid_i,
  input  trk_idx_t                                      retire_idx_i,

  // D2H Request
  output logic                                          d2h_req_valid_o,
  input  logic                                          d2h_req_ready_i,
  output d2h_req_t                                      d2h_req_o,

  // H2D Response and Data
  input  logic                                          h2d_rsp_valid_i,
  output logic                                          h2d_rsp_ready_o,
  input  h2d_rsp_t                                      h2d_rsp_i,
  input  logic         [NumDataLanes-1:0]               h2d_data_valid_i,
  output logic         [NumDataLanes-1:0]               h2d_data_ready_o,
  input  h2d_data_t    [NumDataLanes-1:0]               h2d_data_i,

  // data array fills and commit register
  output logic         [NumDataLanes-1:0]               fill_valid_o,
  input  logic         [NumDataLanes-1:0]               fill_ready_i,
  output fill_half_t   [NumDataLanes-1:0]               fill_o,
  input  logic         [NumDataLanes-1:0]               fill_done_valid_i,
  input  fill_done_t   [NumDataLanes-1:0]               fill_done_i,
  input  logic                                          commit_loaded_i,

  // port read buffers and write line resend
  output logic         [NumDataLanes-1:0]               rb_fill_valid_o,
  output rb_fill_t     [NumDataLanes-1:0]               rb_fill_o,
  input  logic         [NumPorts-1:0][NumDataLanes-1:0] rb_fill_ready_i,
  output logic         [NumPorts-1:0]                   resend_valid_o,
  output buf_idx_t                                      resend_idx_o,
  input  logic         [NumPorts-1:0]                   resend_ready_i,

  // victim buffer
  input  logic                                          vb_release_valid_i,
  input  vic_idx_t                                      vb_release_idx_i,

  // flush, status and errors
  input  flush_range_t                                  flush_i,
  output logic                                          inrange_live_o,
  output logic         [TrkIdxW:0]                      live_count_o,
  output err_evt_t     [ErrPerSlice-1:0]                err_o
);

endmodule

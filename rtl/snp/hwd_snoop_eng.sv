// =============================================================================
// hwd_snoop_eng.sv : snoop slots, bank queues and responses
// =============================================================================

module hwd_snoop_eng
  import hwd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // H2D Request
  input  logic                           h2d_req_valid_i,
  output logic                           h2d_req_ready_o,
  input  h2d_req_t                       h2d_req_i,
  output logic                           slot_free_o,

  // bank pipelines
  output logic        [NumBanks-1:0]     op_valid_o,
  input  logic        [NumBanks-1:0]     op_ready_i,
  output snp_op_t     [NumBanks-1:0]     op_o,
  output logic        [NumBanks-1:0]     backlog_o,
  input  logic        [NumBanks-1:0]     result_valid_i,
  input  snp_result_t [NumBanks-1:0]     result_i,
  input  logic        [NumBanks-1:0]     retire_valid_i,
  input  trk_idx_t    [NumBanks-1:0]     retire_idx_i,

  // snoop data from the data arrays and the victim buffer
  input  logic        [NumBanks-1:0]     line_valid_i,
  input  data_out_t   [NumBanks-1:0]     line_i,
  output vic_idx_t                       vb_rd_idx_o,
  input  vb_line_t                       vb_rd_line_i,

  // D2H Response and Data
  output logic                           d2h_rsp_valid_o,
  input  logic                           d2h_rsp_ready_i,
  output d2h_rsp_t                       d2h_rsp_o,
  output logic                           d2h_data_valid_o,
  input  logic                           d2h_data_ready_i,
  output d2h_data_t                      d2h_data_o,

  // status and errors
  output logic        [SnpSlotW:0]       live_count_o,
  output err_evt_t                       err_o
);

endmodule

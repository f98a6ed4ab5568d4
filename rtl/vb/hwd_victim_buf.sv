// =============================================================================
// hwd_victim_buf.sv : victim lines and the write flow
// =============================================================================

module hwd_victim_buf
  import hwd_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // bank pipelines
  input  line_addr_t [NumBanks-1:0]     search_addr_i,
  output vb_search_t [NumBanks-1:0]     search_o,
  output logic       [NumBanks-1:0]     free_valid_o,
  output vic_idx_t   [NumBanks-1:0]     free_idx_o,
  input  logic       [NumBanks-1:0]     alloc_valid_i,
  input  vb_alloc_t  [NumBanks-1:0]     alloc_i,
  input  logic       [NumBanks-1:0]     snoop_valid_i,
  input  vb_snoop_t  [NumBanks-1:0]     snoop_i,

  // victim lines from the data arrays
  input  logic       [NumBanks-1:0]     line_valid_i,
  input  data_out_t  [NumBanks-1:0]     line_i,

  // snoop engine read
  input  vic_idx_t                      rd_idx_i,
  output vb_line_t                      rd_line_o,

  // D2H Request and Data
  output logic                          d2h_req_valid_o,
  input  logic                          d2h_req_ready_i,
  output d2h_req_t                      d2h_req_o,
  output logic                          d2h_data_valid_o,
  input  logic                          d2h_data_ready_i,
  output d2h_data_t                     d2h_data_o,

  // H2D Response
  input  logic                          h2d_rsp_valid_i,
  output logic                          h2d_rsp_ready_o,
  input  h2d_rsp_t                      h2d_rsp_i,
  output logic                          release_valid_o,
  output vic_idx_t                      release_idx_o,

  // flush, status and errors
  input  flush_range_t                  flush_i,
  output logic                          inrange_live_o,
  output logic       [VicIdxW:0]        live_count_o,
  output err_evt_t                      err_o
);

endmodule

// =============================================================================
// hwd_bank_pipe.sv : bank lookup pipeline, tag and state arrays
// =============================================================================

module hwd_bank_pipe
  import hwd_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  output logic                           init_done_o,

  // port requests
  input  logic       [NumPorts-1:0]      req_valid_i,
  output logic       [NumPorts-1:0]      req_ready_o,
  input  port_req_t  [NumPorts-1:0]      req_i,
  output logic       [NumPorts-1:0]      ack_valid_o,
  output bank_ack_t                      ack_o,
  output logic       [NumPorts-1:0]      done_valid_o,
  output bank_done_t                     done_o,
  output logic                           retry_kick_o,
  input  logic       [NumPorts-1:0]      land_pop_i,

  // snoops
  input  logic                           snp_valid_i,
  output logic                           snp_ready_o,
  input  snp_op_t                        snp_i,
  input  logic                           snp_backlog_i,
  output logic                           snp_result_valid_o,
  output snp_result_t                    snp_result_o,

  // tracker slice
  input  logic                           trk_free_valid_i,
  input  trk_idx_t                       trk_free_idx_i,
  output logic                           trk_alloc_valid_o,
  output trk_alloc_t                     trk_alloc_o,
  input  logic                           trk_op_valid_i,
  output logic                           trk_op_ready_o,
  input  trk_op_t                        trk_op_i,
  output logic                           trk_replay_valid_o,
  output trk_replay_t                    trk_replay_o,
  output trk_idx_t                       trk_query_idx_o,
  input  trk_status_t                    trk_status_i,
  output logic                           trk_park_valid_o,
  output trk_idx_t                       trk_park_idx_o,
  output logic                           retire_valid_o,
  output trk_idx_t                       retire_idx_o,

  // data array
  output logic                           data_op_valid_o,
  output data_op_t                       data_op_o,
  input  logic                           fill_stall_i,

  // victim buffer
  output line_addr_t                     vb_search_addr_o,
  input  vb_search_t                     vb_search_i,
  input  logic                           vb_free_valid_i,
  input  vic_idx_t                       vb_free_idx_i,
  output logic                           vb_alloc_valid_o,
  output vb_alloc_t                      vb_alloc_o,
  output logic                           vb_snoop_valid_o,
  output vb_snoop_t                      vb_snoop_o,
  input  logic                           vb_release_valid_i,

  // flush
  input  flush_range_t                   flush_i,
  input  logic                           flush_valid_i,
  output logic                           flush_ready_o,
  input  set_t                           flush_set_i,
  output logic                           flush_result_valid_o,
  output flush_result_t                  flush_result_o
);

endmodule

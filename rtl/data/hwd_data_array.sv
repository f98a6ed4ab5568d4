// =============================================================================
// hwd_data_array.sv : bank data macros, merge and fill queue
// =============================================================================

module hwd_data_array
  import hwd_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // D1 access and D2 line out
  input  logic                                  op_valid_i,
  input  data_op_t                              op_i,
  output logic                                  out_valid_o,
  output data_out_t                             out_o,

  // fill halves
  input  logic         [NumDataLanes-1:0]       fill_valid_i,
  output logic         [NumDataLanes-1:0]       fill_ready_o,
  input  fill_half_t   [NumDataLanes-1:0]       fill_i,
  output logic         [NumDataLanes-1:0]       fill_done_valid_o,
  output fill_done_t   [NumDataLanes-1:0]       fill_done_o,
  output logic                                  fill_stall_o,

  // commit register
  input  logic         [NumPorts-1:0]           resend_valid_i,
  input  resend_line_t [NumPorts-1:0]           resend_i,
  output logic                                  commit_loaded_o
);

endmodule

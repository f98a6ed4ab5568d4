// =============================================================================
// hwd_axi_port.sv : AXI4 slave port, line splitting and buffers
// =============================================================================

module hwd_axi_port
  import hwd_pkg::*;
#(
  parameter int unsigned PortId = 0
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             init_done_i,

  // AXI4 slave
  input  logic                                             ar_valid_i,
  output logic                                             ar_ready_o,
  input  axi_ax_t                                          ar_i,
  input  logic                                             aw_valid_i,
  output logic                                             aw_ready_o,
  input  axi_ax_t                                          aw_i,
  input  logic                                             w_valid_i,
  output logic                                             w_ready_o,
  input  axi_w_t                                           w_i,
  output logic                                             r_valid_o,
  input  logic                                             r_ready_i,
  output axi_r_t                                           r_o,
  output logic                                             b_valid_o,
  input  logic                                             b_ready_i,
  output axi_b_t                                           b_o,

  // line requests and their outcome, per bank
  output logic       [NumBanks-1:0]                        req_valid_o,
  input  logic       [NumBanks-1:0]                        req_ready_i,
  output port_req_t  [NumBanks-1:0]                        req_o,
  input  logic       [NumBanks-1:0]                        ack_valid_i,
  input  bank_ack_t  [NumBanks-1:0]                        ack_i,
  input  logic       [NumBanks-1:0]                        retry_kick_i,
  input  logic       [NumBanks-1:0]                        done_valid_i,
  input  bank_done_t [NumBanks-1:0]                        done_i,

  // lines from the data arrays
  input  logic       [NumBanks-1:0]                        line_valid_i,
  input  data_out_t  [NumBanks-1:0]                        line_i,
  output logic       [NumBanks-1:0]                        land_pop_o,

  // halves from H2D Data
  input  logic       [NumBanks-1:0][NumDataLanes-1:0]      fill_valid_i,
  input  rb_fill_t   [NumBanks-1:0][NumDataLanes-1:0]      fill_i,
  output logic       [NumDataLanes-1:0]                    fill_ready_o,

  // write line resend
  input  logic         [NumBanks-1:0]                      resend_valid_i,
  input  buf_idx_t     [NumBanks-1:0]                      resend_idx_i,
  output logic         [NumBanks-1:0]                      resend_ready_o,
  output logic         [NumBanks-1:0]                      resend_line_valid_o,
  output resend_line_t [NumBanks-1:0]                      resend_line_o
);

endmodule

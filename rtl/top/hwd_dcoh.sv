// =============================================================================
// hwd_dcoh.sv : CXL.cache device coherency engine, top level
// =============================================================================

module hwd_dcoh
  import hwd_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // AXI4 slave ports
  input  logic      [NumPorts-1:0]            axi_ar_valid_i,
  output logic      [NumPorts-1:0]            axi_ar_ready_o,
  input  axi_ax_t   [NumPorts-1:0]            axi_ar_i,
  input  logic      [NumPorts-1:0]            axi_aw_valid_i,
  output logic      [NumPorts-1:0]            axi_aw_ready_o,
  input  axi_ax_t   [NumPorts-1:0]            axi_aw_i,
  input  logic      [NumPorts-1:0]            axi_w_valid_i,
  output logic      [NumPorts-1:0]            axi_w_ready_o,
  input  axi_w_t    [NumPorts-1:0]            axi_w_i,
  output logic      [NumPorts-1:0]            axi_r_valid_o,
  input  logic      [NumPorts-1:0]            axi_r_ready_i,
  output axi_r_t    [NumPorts-1:0]            axi_r_o,
  output logic      [NumPorts-1:0]            axi_b_valid_o,
  input  logic      [NumPorts-1:0]            axi_b_ready_i,
  output axi_b_t    [NumPorts-1:0]            axi_b_o,

  // D2H channels
  output logic                                d2h_req_valid_o,
  output d2h_req_t                            d2h_req_o,
  input  logic                                d2h_req_credit_i,
  output logic                                d2h_rsp_valid_o,
  output d2h_rsp_t                            d2h_rsp_o,
  input  logic                                d2h_rsp_credit_i,
  output logic                                d2h_data_valid_o,
  output d2h_data_t                           d2h_data_o,
  input  logic                                d2h_data_credit_i,

  // H2D channels
  input  logic                                h2d_req_valid_i,
  input  h2d_req_t                            h2d_req_i,
  output logic                                h2d_req_credit_o,
  input  logic                                h2d_rsp_valid_i,
  input  h2d_rsp_t                            h2d_rsp_i,
  output logic                                h2d_rsp_credit_o,
  input  logic      [NumDataLanes-1:0]        h2d_data_valid_i,
  input  h2d_data_t [NumDataLanes-1:0]        h2d_data_i,
  output logic      [NumDataLanes-1:0]        h2d_data_credit_o,

  // APB registers
  input  logic                                apb_psel_i,
  input  logic                                apb_penable_i,
  input  logic                                apb_pwrite_i,
  input  logic      [ApbAddrW-1:0]            apb_paddr_i,
  input  logic      [31:0]                    apb_pwdata_i,
  output logic      [31:0]                    apb_prdata_o,
  output logic                                apb_pready_o,
  output logic                                apb_pslverr_o,
  output logic                                irq_o
);

  `include "hwd_assert.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  hwd_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Nets
  // ===========================================================================

  // port to bank, indexed [port][bank]
  logic         [NumPorts-1:0][NumBanks-1:0]                   preq_valid;
  logic         [NumPorts-1:0][NumBanks-1:0]                   preq_ready;
  port_req_t    [NumPorts-1:0][NumBanks-1:0]                   preq;
  logic         [NumPorts-1:0][NumBanks-1:0]                   land_pop;
  logic         [NumPorts-1:0][NumBanks-1:0]                   resend_valid;
  logic         [NumPorts-1:0][NumBanks-1:0]                   resend_ready;
  logic         [NumPorts-1:0][NumBanks-1:0]                   resend_line_valid;
  resend_line_t [NumPorts-1:0][NumBanks-1:0]                   resend_line;
  logic         [NumPorts-1:0][NumDataLanes-1:0]               rb_fill_ready;

  // bank to port, indexed [bank][port] or per bank
  logic         [NumBanks-1:0][NumPorts-1:0]                   breq_valid;
  logic         [NumBanks-1:0][NumPorts-1:0]                   breq_ready;
  port_req_t    [NumBanks-1:0][NumPorts-1:0]                   breq;
  logic         [NumBanks-1:0][NumPorts-1:0]                   ack_valid;
  bank_ack_t    [NumBanks-1:0]                                 ack;
  logic         [NumBanks-1:0][NumPorts-1:0]                   done_valid;
  bank_done_t   [NumBanks-1:0]                                 done;
  logic         [NumBanks-1:0]                                 retry_kick;
  logic         [NumBanks-1:0][NumPorts-1:0]                   bland_pop;
  logic         [NumBanks-1:0][NumPorts-1:0]                   bresend_line_valid;
  resend_line_t [NumBanks-1:0][NumPorts-1:0]                   bresend_line;
  logic         [NumPorts-1:0][NumBanks-1:0]                   pack_valid;
  logic         [NumPorts-1:0][NumBanks-1:0]                   pdone_valid;

  // bank pipeline
  logic         [NumBanks-1:0]                                 init_done;
  logic         [NumBanks-1:0]                                 snp_valid;
  logic         [NumBanks-1:0]                                 snp_ready;
  snp_op_t      [NumBanks-1:0]                                 snp_op;
  logic         [NumBanks-1:0]                                 snp_backlog;
  logic         [NumBanks-1:0]                                 snp_result_valid;
  snp_result_t  [NumBanks-1:0]                                 snp_result;
  logic         [NumBanks-1:0]                                 retire_valid;
  trk_idx_t     [NumBanks-1:0]                                 retire_idx;

  // tracker slice
  logic         [NumBanks-1:0]                                 trk_free_valid;
  trk_idx_t     [NumBanks-1:0]                                 trk_free_idx;
  logic         [NumBanks-1:0]                                 trk_alloc_valid;
  trk_alloc_t   [NumBanks-1:0]                                 trk_alloc;
  logic         [NumBanks-1:0]                                 trk_op_valid;
  logic         [NumBanks-1:0]                                 trk_op_ready;
  trk_op_t      [NumBanks-1:0]                                 trk_op;
  logic         [NumBanks-1:0]                                 trk_replay_valid;
  trk_replay_t  [NumBanks-1:0]                                 trk_replay;
  trk_idx_t     [NumBanks-1:0]                                 trk_query_idx;
  trk_status_t  [NumBanks-1:0]                                 trk_status;
  logic         [NumBanks-1:0]                                 trk_park_valid;
  trk_park_t    [NumBanks-1:0]                                 trk_park;
  line_addr_t   [NumBanks-1:0]                                 trk_probe_addr;
  logic         [NumBanks-1:0]                                 trk_probe_hit;
  trk_idx_t     [NumBanks-1:0]                                 trk_probe_idx;
  line_addr_t   [NumBanks-1:0]                                 trk_rdcurr_addr;
  logic         [NumBanks-1:0]                                 trk_rdcurr_hit;
  trk_idx_t     [NumBanks-1:0]                                 trk_rdcurr_idx;
  logic         [NumBanks-1:0]                                 trk_dpark_valid;
  trk_park_t    [NumBanks-1:0]                                 trk_dpark;
  logic         [NumBanks-1:0]                                 snp_park;
  logic         [NumBanks-1:0]                                 trk_req_valid;
  logic         [NumBanks-1:0]                                 trk_req_ready;
  d2h_req_t     [NumBanks-1:0]                                 trk_req;
  logic         [NumBanks-1:0]                                 trk_rsp_valid;
  logic         [NumBanks-1:0]                                 trk_rsp_ready;
  h2d_rsp_t                                                    trk_rsp;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               trk_data_valid;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               trk_data_ready;
  h2d_data_t    [NumDataLanes-1:0]                             trk_data;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               rb_fill_valid;
  rb_fill_t     [NumBanks-1:0][NumDataLanes-1:0]               rb_fill;
  logic         [NumBanks-1:0][NumPorts-1:0][NumDataLanes-1:0] brb_fill_ready;
  logic         [NumBanks-1:0][NumPorts-1:0]                   bresend_valid;
  resend_req_t  [NumBanks-1:0]                                 bresend;
  logic         [NumBanks-1:0][NumPorts-1:0]                   bresend_ready;
  logic         [NumBanks-1:0]                                 trk_inrange;
  logic         [NumBanks-1:0][TrkIdxW:0]                      trk_live;
  err_evt_t     [NumBanks-1:0][ErrPerSlice-1:0]                trk_err;

  // data array
  logic         [NumBanks-1:0]                                 data_op_valid;
  data_op_t     [NumBanks-1:0]                                 data_op;
  logic         [NumBanks-1:0]                                 host_rd_valid;
  trk_idx_t     [NumBanks-1:0]                                 host_rd_idx;
  logic         [NumBanks-1:0]                                 data_out_valid;
  data_out_t    [NumBanks-1:0]                                 data_out;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               fill_valid;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               fill_ready;
  fill_half_t   [NumBanks-1:0][NumDataLanes-1:0]               fill;
  logic         [NumBanks-1:0][NumDataLanes-1:0]               fill_done_valid;
  fill_done_t   [NumBanks-1:0][NumDataLanes-1:0]               fill_done;
  logic         [NumBanks-1:0]                                 fill_stall;
  logic         [NumBanks-1:0]                                 fill_hold;
  logic         [NumBanks-1:0]                                 commit_loaded;
  commit_idx_t  [NumBanks-1:0]                                 commit_loaded_idx;

  // victim buffer
  line_addr_t   [NumBanks-1:0]                                 vb_search_addr;
  vb_search_t   [NumBanks-1:0]                                 vb_search;
  logic         [NumBanks-1:0]                                 vb_free_valid;
  vic_idx_t     [NumBanks-1:0]                                 vb_free_idx;
  logic         [NumBanks-1:0]                                 vb_want;
  logic         [NumBanks-1:0]                                 vb_alloc_valid;
  vb_alloc_t    [NumBanks-1:0]                                 vb_alloc;
  logic         [NumBanks-1:0]                                 vb_snoop_valid;
  vb_snoop_t    [NumBanks-1:0]                                 vb_snoop;
  vic_idx_t                                                    vb_rd_idx;
  vb_line_t                                                    vb_rd_line;
  logic                                                        vb_req_valid;
  logic                                                        vb_req_ready;
  d2h_req_t                                                    vb_req;
  logic                                                        vb_data_valid;
  logic                                                        vb_data_ready;
  d2h_data_t                                                   vb_data;
  logic                                                        vb_rsp_valid;
  logic                                                        vb_rsp_ready;
  h2d_rsp_t                                                    vb_rsp;
  logic                                                        vb_release_valid;
  vic_idx_t                                                    vb_release_idx;
  logic                                                        vb_inrange;
  logic         [VicIdxW:0]                                    vb_live;
  err_evt_t                                                    vb_err;

  // snoop engine
  logic                                                        snp_req_valid;
  logic                                                        snp_req_ready;
  h2d_req_t                                                    snp_req;
  logic                                                        snp_slot_free;
  logic                                                        snp_rsp_valid;
  logic                                                        snp_rsp_ready;
  d2h_rsp_t                                                    snp_rsp;
  logic                                                        snp_data_valid;
  logic                                                        snp_data_ready;
  d2h_data_t                                                   snp_data;
  logic         [SnpSlotW:0]                                   snp_live;
  err_evt_t                                                    snp_err;

  // flush
  flush_range_t                                                flush_range;
  logic         [NumBanks-1:0]                                 flush_valid;
  logic         [NumBanks-1:0]                                 flush_ready;
  set_t         [NumBanks-1:0]                                 flush_set;
  logic         [NumBanks-1:0]                                 flush_result_valid;
  flush_result_t [NumBanks-1:0]                                flush_result;

  err_evt_t     [NumErrSrc-1:0]                                err_all;
  logic         [NumPorts-1:0]                                 own_read;

  logic                                                        all_init_done;

  assign all_init_done = &init_done;

  // ===========================================================================
  // Port and bank crossbar wiring
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_xbar_p
    for (genvar b = 0; b < NumBanks; b++) begin : g_xbar_b
      assign breq_valid[b][p]         = preq_valid[p][b];
      assign preq_ready[p][b]         = breq_ready[b][p];
      assign breq[b][p]               = preq[p][b];
      assign pack_valid[p][b]         = ack_valid[b][p];
      assign pdone_valid[p][b]        = done_valid[b][p];
      assign bland_pop[b][p]          = land_pop[p][b];
      assign resend_valid[p][b]       = bresend_valid[b][p];
      assign bresend_ready[b][p]      = resend_ready[p][b];
      assign bresend_line_valid[b][p] = resend_line_valid[p][b];
      assign bresend_line[b][p]       = resend_line[p][b];
      assign brb_fill_ready[b][p]     = rb_fill_ready[p];
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_err
    for (genvar k = 0; k < ErrPerSlice; k++) begin : g_err_k
      assign err_all[b*ErrPerSlice+k] = trk_err[b][k];
    end
  end
  assign err_all[NumBanks*ErrPerSlice]   = vb_err;
  assign err_all[NumBanks*ErrPerSlice+1] = snp_err;

  // ===========================================================================
  // AXI port blocks
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    hwd_axi_port #(
      .PortId (p)
    ) u_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .init_done_i         (all_init_done),
      .own_read_i          (own_read[p]),
      .ar_valid_i          (axi_ar_valid_i[p]),
      .ar_ready_o          (axi_ar_ready_o[p]),
      .ar_i                (axi_ar_i[p]),
      .aw_valid_i          (axi_aw_valid_i[p]),
      .aw_ready_o          (axi_aw_ready_o[p]),
      .aw_i                (axi_aw_i[p]),
      .w_valid_i           (axi_w_valid_i[p]),
      .w_ready_o           (axi_w_ready_o[p]),
      .w_i                 (axi_w_i[p]),
      .r_valid_o           (axi_r_valid_o[p]),
      .r_ready_i           (axi_r_ready_i[p]),
      .r_o                 (axi_r_o[p]),
      .b_valid_o           (axi_b_valid_o[p]),
      .b_ready_i           (axi_b_ready_i[p]),
      .b_o                 (axi_b_o[p]),
      .req_valid_o         (preq_valid[p]),
      .req_ready_i         (preq_ready[p]),
      .req_o               (preq[p]),
      .ack_valid_i         (pack_valid[p]),
      .ack_i               (ack),
      .retry_kick_i        (retry_kick),
      .done_valid_i        (pdone_valid[p]),
      .done_i              (done),
      .line_valid_i        (data_out_valid),
      .line_i              (data_out),
      .land_pop_o          (land_pop[p]),
      .fill_valid_i        (rb_fill_valid),
      .fill_i              (rb_fill),
      .fill_ready_o        (rb_fill_ready[p]),
      .resend_valid_i      (resend_valid[p]),
      .resend_i            (bresend),
      .resend_ready_o      (resend_ready[p]),
      .resend_line_valid_o (resend_line_valid[p]),
      .resend_line_o       (resend_line[p])
    );
  end

  // ===========================================================================
  // Banks: pipeline, data array, tracker slice
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    hwd_bank_pipe #(
      .BankId (b)
    ) u_pipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .init_done_o          (init_done[b]),
      .req_valid_i          (breq_valid[b]),
      .req_ready_o          (breq_ready[b]),
      .req_i                (breq[b]),
      .ack_valid_o          (ack_valid[b]),
      .ack_o                (ack[b]),
      .done_valid_o         (done_valid[b]),
      .done_o               (done[b]),
      .retry_kick_o         (retry_kick[b]),
      .land_pop_i           (bland_pop[b]),
      .snp_valid_i          (snp_valid[b]),
      .snp_ready_o          (snp_ready[b]),
      .snp_i                (snp_op[b]),
      .snp_backlog_i        (snp_backlog[b]),
      .snp_park_o           (snp_park[b]),
      .snp_result_valid_o   (snp_result_valid[b]),
      .snp_result_o         (snp_result[b]),
      .trk_free_valid_i     (trk_free_valid[b]),
      .trk_free_idx_i       (trk_free_idx[b]),
      .trk_alloc_valid_o    (trk_alloc_valid[b]),
      .trk_alloc_o          (trk_alloc[b]),
      .trk_op_valid_i       (trk_op_valid[b]),
      .trk_op_ready_o       (trk_op_ready[b]),
      .trk_op_i             (trk_op[b]),
      .trk_replay_valid_o   (trk_replay_valid[b]),
      .trk_replay_o         (trk_replay[b]),
      .trk_query_idx_o      (trk_query_idx[b]),
      .trk_status_i         (trk_status[b]),
      .trk_park_valid_o     (trk_park_valid[b]),
      .trk_park_o           (trk_park[b]),
      .trk_probe_addr_o     (trk_probe_addr[b]),
      .trk_probe_hit_i      (trk_probe_hit[b]),
      .trk_probe_idx_i      (trk_probe_idx[b]),
      .trk_rdcurr_addr_o    (trk_rdcurr_addr[b]),
      .trk_rdcurr_hit_i     (trk_rdcurr_hit[b]),
      .trk_rdcurr_idx_i     (trk_rdcurr_idx[b]),
      .trk_dpark_valid_o    (trk_dpark_valid[b]),
      .trk_dpark_o          (trk_dpark[b]),
      .retire_valid_o       (retire_valid[b]),
      .retire_idx_o         (retire_idx[b]),
      .data_op_valid_o      (data_op_valid[b]),
      .data_op_o            (data_op[b]),
      .host_rd_valid_o      (host_rd_valid[b]),
      .host_rd_idx_o        (host_rd_idx[b]),
      .fill_stall_i         (fill_stall[b]),
      .fill_hold_i          (fill_hold[b]),
      .vb_search_addr_o     (vb_search_addr[b]),
      .vb_search_i          (vb_search[b]),
      .vb_free_valid_i      (vb_free_valid[b]),
      .vb_free_idx_i        (vb_free_idx[b]),
      .vb_want_o            (vb_want[b]),
      .vb_alloc_valid_o     (vb_alloc_valid[b]),
      .vb_alloc_o           (vb_alloc[b]),
      .vb_snoop_valid_o     (vb_snoop_valid[b]),
      .vb_snoop_o           (vb_snoop[b]),
      .vb_release_valid_i   (vb_release_valid),
      .flush_i              (flush_range),
      .flush_valid_i        (flush_valid[b]),
      .flush_ready_o        (flush_ready[b]),
      .flush_set_i          (flush_set[b]),
      .flush_result_valid_o (flush_result_valid[b]),
      .flush_result_o       (flush_result[b])
    );

    hwd_data_array #(
      .BankId (b)
    ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .op_valid_i        (data_op_valid[b]),
      .op_i              (data_op[b]),
      .host_rd_valid_i   (host_rd_valid[b]),
      .host_rd_idx_i     (host_rd_idx[b]),
      .out_valid_o       (data_out_valid[b]),
      .out_o             (data_out[b]),
      .fill_valid_i      (fill_valid[b]),
      .fill_ready_o      (fill_ready[b]),
      .fill_i            (fill[b]),
      .fill_done_valid_o (fill_done_valid[b]),
      .fill_done_o       (fill_done[b]),
      .fill_stall_o      (fill_stall[b]),
      .fill_hold_o       (fill_hold[b]),
      .resend_valid_i    (bresend_line_valid[b]),
      .resend_i          (bresend_line[b]),
      .commit_loaded_o     (commit_loaded[b]),
      .commit_loaded_idx_o (commit_loaded_idx[b])
    );

    hwd_trk_slice #(
      .BankId (b)
    ) u_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .free_valid_o       (trk_free_valid[b]),
      .free_idx_o         (trk_free_idx[b]),
      .alloc_valid_i      (trk_alloc_valid[b]),
      .alloc_i            (trk_alloc[b]),
      .op_valid_o         (trk_op_valid[b]),
      .op_ready_i         (trk_op_ready[b]),
      .op_o               (trk_op[b]),
      .replay_valid_i     (trk_replay_valid[b]),
      .replay_i           (trk_replay[b]),
      .query_idx_i        (trk_query_idx[b]),
      .status_o           (trk_status[b]),
      .park_valid_i       (trk_park_valid[b]),
      .park_i             (trk_park[b]),
      .probe_addr_i       (trk_probe_addr[b]),
      .probe_hit_o        (trk_probe_hit[b]),
      .probe_idx_o        (trk_probe_idx[b]),
      .dpark_valid_i      (trk_dpark_valid[b]),
      .dpark_i            (trk_dpark[b]),
      .rdcurr_addr_i      (trk_rdcurr_addr[b]),
      .rdcurr_hit_o       (trk_rdcurr_hit[b]),
      .rdcurr_idx_o       (trk_rdcurr_idx[b]),
      .retire_valid_i     (retire_valid[b]),
      .retire_idx_i       (retire_idx[b]),
      .d2h_req_valid_o    (trk_req_valid[b]),
      .d2h_req_ready_i    (trk_req_ready[b]),
      .d2h_req_o          (trk_req[b]),
      .h2d_rsp_valid_i    (trk_rsp_valid[b]),
      .h2d_rsp_ready_o    (trk_rsp_ready[b]),
      .h2d_rsp_i          (trk_rsp),
      .h2d_data_valid_i   (trk_data_valid[b]),
      .h2d_data_ready_o   (trk_data_ready[b]),
      .h2d_data_i         (trk_data),
      .fill_valid_o       (fill_valid[b]),
      .fill_ready_i       (fill_ready[b]),
      .fill_o             (fill[b]),
      .fill_done_valid_i  (fill_done_valid[b]),
      .fill_done_i        (fill_done[b]),
      .commit_loaded_i    (commit_loaded[b]),
      .commit_loaded_idx_i (commit_loaded_idx[b]),
      .rb_fill_valid_o    (rb_fill_valid[b]),
      .rb_fill_o          (rb_fill[b]),
      .rb_fill_ready_i    (brb_fill_ready[b]),
      .resend_valid_o     (bresend_valid[b]),
      .resend_o           (bresend[b]),
      .resend_ready_i     (bresend_ready[b]),
      .vb_release_valid_i (vb_release_valid),
      .vb_release_idx_i   (vb_release_idx),
      .flush_i            (flush_range),
      .inrange_live_o     (trk_inrange[b]),
      .live_count_o       (trk_live[b]),
      .err_o              (trk_err[b])
    );
  end

  // ===========================================================================
  // Victim buffer
  // ===========================================================================

  hwd_victim_buf u_vb (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .search_addr_i    (vb_search_addr),
    .search_o         (vb_search),
    .free_valid_o     (vb_free_valid),
    .free_idx_o       (vb_free_idx),
    .want_i           (vb_want),
    .alloc_valid_i    (vb_alloc_valid),
    .alloc_i          (vb_alloc),
    .snoop_valid_i    (vb_snoop_valid),
    .snoop_i          (vb_snoop),
    .line_valid_i     (data_out_valid),
    .line_i           (data_out),
    .rd_idx_i         (vb_rd_idx),
    .rd_line_o        (vb_rd_line),
    .d2h_req_valid_o  (vb_req_valid),
    .d2h_req_ready_i  (vb_req_ready),
    .d2h_req_o        (vb_req),
    .d2h_data_valid_o (vb_data_valid),
    .d2h_data_ready_i (vb_data_ready),
    .d2h_data_o       (vb_data),
    .h2d_rsp_valid_i  (vb_rsp_valid),
    .h2d_rsp_ready_o  (vb_rsp_ready),
    .h2d_rsp_i        (vb_rsp),
    .release_valid_o  (vb_release_valid),
    .release_idx_o    (vb_release_idx),
    .flush_i          (flush_range),
    .inrange_live_o   (vb_inrange),
    .live_count_o     (vb_live),
    .err_o            (vb_err)
  );

  // ===========================================================================
  // Snoop engine
  // ===========================================================================

  hwd_snoop_eng u_snoop (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .h2d_req_valid_i  (snp_req_valid),
    .h2d_req_ready_o  (snp_req_ready),
    .h2d_req_i        (snp_req),
    .slot_free_o      (snp_slot_free),
    .op_valid_o       (snp_valid),
    .op_ready_i       (snp_ready),
    .op_o             (snp_op),
    .op_park_i        (snp_park),
    .backlog_o        (snp_backlog),
    .result_valid_i   (snp_result_valid),
    .result_i         (snp_result),
    .retire_valid_i   (retire_valid),
    .retire_idx_i     (retire_idx),
    .line_valid_i     (data_out_valid),
    .line_i           (data_out),
    .vb_rd_idx_o      (vb_rd_idx),
    .vb_rd_line_i     (vb_rd_line),
    .d2h_rsp_valid_o  (snp_rsp_valid),
    .d2h_rsp_ready_i  (snp_rsp_ready),
    .d2h_rsp_o        (snp_rsp),
    .d2h_data_valid_o (snp_data_valid),
    .d2h_data_ready_i (snp_data_ready),
    .d2h_data_o       (snp_data),
    .live_count_o     (snp_live),
    .err_o            (snp_err)
  );

  // ===========================================================================
  // Channel and control block
  // ===========================================================================

  hwd_chan_ctrl u_chan (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .init_done_i          (all_init_done),
    .d2h_req_valid_o      (d2h_req_valid_o),
    .d2h_req_o            (d2h_req_o),
    .d2h_req_credit_i     (d2h_req_credit_i),
    .d2h_rsp_valid_o      (d2h_rsp_valid_o),
    .d2h_rsp_o            (d2h_rsp_o),
    .d2h_rsp_credit_i     (d2h_rsp_credit_i),
    .d2h_data_valid_o     (d2h_data_valid_o),
    .d2h_data_o           (d2h_data_o),
    .d2h_data_credit_i    (d2h_data_credit_i),
    .h2d_req_valid_i      (h2d_req_valid_i),
    .h2d_req_i            (h2d_req_i),
    .h2d_req_credit_o     (h2d_req_credit_o),
    .h2d_rsp_valid_i      (h2d_rsp_valid_i),
    .h2d_rsp_i            (h2d_rsp_i),
    .h2d_rsp_credit_o     (h2d_rsp_credit_o),
    .h2d_data_valid_i     (h2d_data_valid_i),
    .h2d_data_i           (h2d_data_i),
    .h2d_data_credit_o    (h2d_data_credit_o),
    .apb_psel_i           (apb_psel_i),
    .apb_penable_i        (apb_penable_i),
    .apb_pwrite_i         (apb_pwrite_i),
    .apb_paddr_i          (apb_paddr_i),
    .apb_pwdata_i         (apb_pwdata_i),
    .apb_prdata_o         (apb_prdata_o),
    .apb_pready_o         (apb_pready_o),
    .apb_pslverr_o        (apb_pslverr_o),
    .irq_o                (irq_o),
    .own_read_o           (own_read),
    .trk_req_valid_i      (trk_req_valid),
    .trk_req_ready_o      (trk_req_ready),
    .trk_req_i            (trk_req),
    .vb_req_valid_i       (vb_req_valid),
    .vb_req_ready_o       (vb_req_ready),
    .vb_req_i             (vb_req),
    .snp_rsp_valid_i      (snp_rsp_valid),
    .snp_rsp_ready_o      (snp_rsp_ready),
    .snp_rsp_i            (snp_rsp),
    .snp_data_valid_i     (snp_data_valid),
    .snp_data_ready_o     (snp_data_ready),
    .snp_data_i           (snp_data),
    .vb_data_valid_i      (vb_data_valid),
    .vb_data_ready_o      (vb_data_ready),
    .vb_data_i            (vb_data),
    .snp_req_valid_o      (snp_req_valid),
    .snp_req_ready_i      (snp_req_ready),
    .snp_req_o            (snp_req),
    .snp_slot_free_i      (snp_slot_free),
    .trk_rsp_valid_o      (trk_rsp_valid),
    .trk_rsp_ready_i      (trk_rsp_ready),
    .trk_rsp_o            (trk_rsp),
    .vb_rsp_valid_o       (vb_rsp_valid),
    .vb_rsp_ready_i       (vb_rsp_ready),
    .vb_rsp_o             (vb_rsp),
    .trk_data_valid_o     (trk_data_valid),
    .trk_data_ready_i     (trk_data_ready),
    .trk_data_o           (trk_data),
    .flush_o              (flush_range),
    .flush_valid_o        (flush_valid),
    .flush_ready_i        (flush_ready),
    .flush_set_o          (flush_set),
    .flush_result_valid_i (flush_result_valid),
    .flush_result_i       (flush_result),
    .trk_inrange_i        (trk_inrange),
    .vb_inrange_i         (vb_inrange),
    .trk_live_i           (trk_live),
    .snp_live_i           (snp_live),
    .vb_live_i            (vb_live),
    .err_i                (err_all)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The credit and consumption counters below exist only for the assertions.
`ifndef SYNTHESIS

  // ---------------------------------------------------------------------------
  // D2H link credits
  // ---------------------------------------------------------------------------

  localparam int unsigned NumD2h      = 3;
  localparam int unsigned LinkCreditW = CreditW + 1;
  localparam int unsigned MaxHeld     = (1 << CreditW) - 1;

  logic [NumD2h-1:0]                  d2h_valid;
  logic [NumD2h-1:0]                  d2h_credit;
  logic [NumD2h-1:0][LinkCreditW-1:0] d2h_held_q;

  assign d2h_valid  = {d2h_data_valid_o, d2h_rsp_valid_o, d2h_req_valid_o};
  assign d2h_credit = {d2h_data_credit_i, d2h_rsp_credit_i, d2h_req_credit_i};

  // credits the host has given and the block has not used, before this cycle
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d2h_held_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumD2h; c++) begin
        d2h_held_q[c] <= d2h_held_q[c] + LinkCreditW'(d2h_credit[c]) -
                         LinkCreditW'(d2h_valid[c]);
      end
    end
  end

  for (genvar c = 0; c < NumD2h; c++) begin : g_d2h_check
    `HWD_ASSERT(a_d2h_sent_with_credit, d2h_valid[c] |-> d2h_held_q[c] != '0, clk_i, rst_n)
    `HWD_ASSERT(a_tb_violation_d2h_credit_limit, d2h_held_q[c] <= LinkCreditW'(MaxHeld), clk_i,
                rst_n)
  end

  `HWD_ASSERT_KNOWN(a_d2h_valid_known, d2h_valid, clk_i, rst_n)
  `HWD_ASSERT(a_d2h_req_known, d2h_req_valid_o |-> !$isunknown(d2h_req_o), clk_i, rst_n)
  `HWD_ASSERT(a_d2h_rsp_known, d2h_rsp_valid_o |-> !$isunknown(d2h_rsp_o), clk_i, rst_n)
  `HWD_ASSERT(a_d2h_data_known, d2h_data_valid_o |-> !$isunknown(d2h_data_o), clk_i, rst_n)

  // ---------------------------------------------------------------------------
  // H2D credit return
  // ---------------------------------------------------------------------------

  // A Request entry is consumed when its snoop slot frees, Response and Data
  // entries when they leave their FIFO. A message that arrives while the
  // host holds no credit is dropped and consumes nothing.
  localparam int unsigned NumH2d  = 2 + NumDataLanes;
  localparam int unsigned H2dCntW = $clog2(H2dReqDepth + 2) + 1;

  logic [NumH2d-1:0]              h2d_valid;
  logic [NumH2d-1:0]              h2d_credit;
  logic [NumH2d-1:0]              h2d_accept;
  logic [NumH2d-1:0]              h2d_consumed;
  logic [NumH2d-1:0][H2dCntW-1:0] h2d_depth;
  logic [NumH2d-1:0][H2dCntW-1:0] h2d_unsent_q;
  logic [NumH2d-1:0][H2dCntW-1:0] h2d_host_q;
  logic [NumH2d-1:0][H2dCntW-1:0] h2d_inside_q;

  assign h2d_valid       = {h2d_data_valid_i, h2d_rsp_valid_i, h2d_req_valid_i};
  assign h2d_credit      = {h2d_data_credit_o, h2d_rsp_credit_o, h2d_req_credit_o};
  assign h2d_consumed[0] = snp_slot_free;
  assign h2d_consumed[1] = u_chan.u_h2d_rsp.pop;
  assign h2d_depth[0]    = H2dCntW'(H2dReqDepth);
  assign h2d_depth[1]    = H2dCntW'(H2dRspDepth);

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_h2d_lane
    assign h2d_consumed[2+l] = u_chan.g_lane[l].u_h2d_data.pop;
    assign h2d_depth[2+l]    = H2dCntW'(H2dLaneDepth);
  end

  // a credit is usable from the cycle after its pulse
  always_comb begin
    for (int unsigned c = 0; c < NumH2d; c++) begin
      h2d_accept[c] = h2d_valid[c] && (h2d_host_q[c] != '0);
    end
  end

  // counts before this cycle: credits not yet returned out of the depth and
  // the entries consumed, credits held by the host, messages inside the block
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      h2d_unsent_q <= h2d_depth;
      h2d_host_q   <= '0;
      h2d_inside_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumH2d; c++) begin
        h2d_unsent_q[c] <= h2d_unsent_q[c] + H2dCntW'(h2d_consumed[c]) -
                           H2dCntW'(h2d_credit[c]);
        h2d_host_q[c]   <= h2d_host_q[c] + H2dCntW'(h2d_credit[c]) - H2dCntW'(h2d_accept[c]);
        h2d_inside_q[c] <= h2d_inside_q[c] + H2dCntW'(h2d_accept[c]) -
                           H2dCntW'(h2d_consumed[c]);
      end
    end
  end

  for (genvar c = 0; c < NumH2d; c++) begin : g_h2d_check
    `HWD_ASSERT(a_h2d_credit_has_room, h2d_credit[c] |-> h2d_unsent_q[c] != '0, clk_i, rst_n)
    `HWD_ASSERT(a_h2d_consumed_received, h2d_consumed[c] |-> h2d_inside_q[c] != '0, clk_i,
                rst_n)
  end

`endif

  // ---------------------------------------------------------------------------
  // AXI ports
  // ---------------------------------------------------------------------------

  // R LAST against the burst length is checked by the testbench.
  for (genvar p = 0; p < NumPorts; p++) begin : g_axi_check
    `HWD_ASSERT_STABLE(a_r_held, axi_r_valid_o[p], axi_r_ready_i[p], axi_r_o[p], clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_b_held, axi_b_valid_o[p], axi_b_ready_i[p], axi_b_o[p], clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_tb_violation_ar_held, axi_ar_valid_i[p], axi_ar_ready_o[p], axi_ar_i[p],
                       clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_tb_violation_aw_held, axi_aw_valid_i[p], axi_aw_ready_o[p], axi_aw_i[p],
                       clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_tb_violation_w_held, axi_w_valid_i[p], axi_w_ready_o[p], axi_w_i[p],
                       clk_i, rst_n)
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  logic apb_access;

  assign apb_access = apb_psel_i && apb_penable_i;

  `HWD_ASSERT(a_tb_violation_apb_enable_selected, apb_penable_i |-> apb_psel_i, clk_i, rst_n)
  `HWD_ASSERT(a_tb_violation_apb_setup_first,
              apb_access |-> $past(apb_psel_i) && (!$past(apb_penable_i) || !$past(apb_pready_o)),
              clk_i, rst_n)
  `HWD_ASSERT(a_tb_violation_apb_access_next, apb_psel_i && !apb_penable_i |=> apb_access, clk_i,
              rst_n)
  `HWD_ASSERT(a_tb_violation_apb_held,
              apb_access |-> $stable(apb_paddr_i) && $stable(apb_pwrite_i) &&
                             (!apb_pwrite_i || $stable(apb_pwdata_i)),
              clk_i, rst_n)
  `HWD_ASSERT(a_tb_violation_apb_access_ends, apb_access && apb_pready_o |=> !apb_penable_i,
              clk_i, rst_n)
  `HWD_ASSERT(a_apb_ready, apb_access |-> apb_pready_o, clk_i, rst_n)
  `HWD_ASSERT_KNOWN(a_tb_violation_apb_select_known, {apb_psel_i, apb_penable_i}, clk_i, rst_n)

  // ---------------------------------------------------------------------------
  // Internal channels, held until ready
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      `HWD_ASSERT_STABLE(a_port_req_held, breq_valid[b][p], breq_ready[b][p], breq[b][p], clk_i,
                         rst_n)
      // urgent may rise while a resend waits, but never falls before ready
      `HWD_ASSERT(a_resend_held, bresend_valid[b][p] && !bresend_ready[b][p] |=>
                  bresend_valid[b][p] && $stable({bresend[b].buf_idx, bresend[b].commit_idx}) &&
                  (bresend[b].urgent || !$past(bresend[b].urgent)), clk_i, rst_n)
    end

    for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane
      `HWD_ASSERT_STABLE(a_h2d_data_held, trk_data_valid[b][l], trk_data_ready[b][l], trk_data[l],
                         clk_i, rst_n)
      `HWD_ASSERT_STABLE(a_fill_held, fill_valid[b][l], fill_ready[b][l], fill[b][l], clk_i,
                         rst_n)
      `HWD_ASSERT_STABLE(a_rb_fill_held, rb_fill_valid[b][l],
                         brb_fill_ready[b][rb_fill[b][l].port][l], rb_fill[b][l], clk_i, rst_n)
    end

    `HWD_ASSERT_STABLE(a_snoop_op_held, snp_valid[b], snp_ready[b], snp_op[b], clk_i, rst_n)
    `HWD_ASSERT(a_snoop_park_taken, snp_park[b] |-> snp_valid[b] && snp_ready[b], clk_i, rst_n)
    // A held op changes only to an urgent completion of another tracker, and
    // its urgent bit never falls before ready.
    `HWD_ASSERT(a_trk_op_held, trk_op_valid[b] && !trk_op_ready[b] |=> trk_op_valid[b] &&
                ($stable({trk_op[b].kind, trk_op[b].idx, trk_op[b].opcode, trk_op[b].addr,
                          trk_op[b].has_way, trk_op[b].way, trk_op[b].write, trk_op[b].port,
                          trk_op[b].buf_idx}) ||
                 ((trk_op[b].kind == TrkOpComplete) && trk_op[b].urgent &&
                  !$past(trk_op[b].urgent) && (trk_op[b].idx != $past(trk_op[b].idx)))) &&
                (trk_op[b].urgent || !$past(trk_op[b].urgent)), clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_trk_req_held, trk_req_valid[b], trk_req_ready[b], trk_req[b], clk_i,
                       rst_n)
    `HWD_ASSERT_STABLE(a_trk_rsp_held, trk_rsp_valid[b], trk_rsp_ready[b], trk_rsp, clk_i, rst_n)
    `HWD_ASSERT_STABLE(a_flush_held, flush_valid[b], flush_ready[b], flush_set[b], clk_i, rst_n)
  end

  `HWD_ASSERT_STABLE(a_vb_req_held, vb_req_valid, vb_req_ready, vb_req, clk_i, rst_n)
  `HWD_ASSERT_STABLE(a_vb_rsp_held, vb_rsp_valid, vb_rsp_ready, vb_rsp, clk_i, rst_n)
  `HWD_ASSERT_STABLE(a_vb_data_held, vb_data_valid, vb_data_ready, vb_data, clk_i, rst_n)
  `HWD_ASSERT_STABLE(a_snoop_req_held, snp_req_valid, snp_req_ready, snp_req, clk_i, rst_n)
  `HWD_ASSERT_STABLE(a_snoop_rsp_held, snp_rsp_valid, snp_rsp_ready, snp_rsp, clk_i, rst_n)
  `HWD_ASSERT_STABLE(a_snoop_data_held, snp_data_valid, snp_data_ready, snp_data, clk_i, rst_n)

endmodule

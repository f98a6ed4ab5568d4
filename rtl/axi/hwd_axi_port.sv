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
  input  logic                                             own_read_i,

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
  input  resend_req_t  [NumBanks-1:0]                      resend_i,
  output logic         [NumBanks-1:0]                      resend_ready_o,
  output logic         [NumBanks-1:0]                      resend_line_valid_o,
  output resend_line_t [NumBanks-1:0]                      resend_line_o
);

  import hwd_axi_pkg::*;

  `include "hwd_assert.svh"

  // ===========================================================================
  // Init gate
  // ===========================================================================

  logic init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
    end else if (init_done_i) begin
      init_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Read split and read buffer
  // ===========================================================================

  logic                rb_free_valid;
  buf_idx_t            rb_free_idx;
  logic                rb_alloc;
  rd_line_t            rb_line;
  logic                rd_line_valid;
  bank_t               rd_line_bank;
  line_req_t           rd_line;

  hwd_axi_rd_split u_rd_split (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (init_q),
    .own_read_i      (own_read_i),
    .ar_valid_i      (ar_valid_i),
    .ar_ready_o      (ar_ready_o),
    .ar_i            (ar_i),
    .rb_free_valid_i (rb_free_valid),
    .rb_free_idx_i   (rb_free_idx),
    .rb_alloc_o      (rb_alloc),
    .rb_line_o       (rb_line),
    .line_valid_o    (rd_line_valid),
    .line_bank_o     (rd_line_bank),
    .line_o          (rd_line)
  );

  hwd_axi_rd_buf #(
    .PortId (PortId)
  ) u_rd_buf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .free_valid_o (rb_free_valid),
    .free_idx_o   (rb_free_idx),
    .alloc_i      (rb_alloc),
    .alloc_line_i (rb_line),
    .done_valid_i (done_valid_i),
    .done_i       (done_i),
    .line_valid_i (line_valid_i),
    .line_i       (line_i),
    .land_pop_o   (land_pop_o),
    .fill_valid_i (fill_valid_i),
    .fill_i       (fill_i),
    .fill_ready_o (fill_ready_o),
    .r_valid_o    (r_valid_o),
    .r_ready_i    (r_ready_i),
    .r_o          (r_o)
  );

  // ===========================================================================
  // Write collection and write buffer
  // ===========================================================================

  logic                wr_line_valid;
  bank_t               wr_line_bank;
  line_req_t           wr_line;
  logic                wb_read;
  buf_idx_t            wb_read_idx;
  line_t               wb_data;
  line_be_t            wb_be;

  hwd_axi_wr u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_i  (init_q),
    .aw_valid_i   (aw_valid_i),
    .aw_ready_o   (aw_ready_o),
    .aw_i         (aw_i),
    .w_valid_i    (w_valid_i),
    .w_ready_o    (w_ready_o),
    .w_i          (w_i),
    .b_valid_o    (b_valid_o),
    .b_ready_i    (b_ready_i),
    .b_o          (b_o),
    .line_valid_o (wr_line_valid),
    .line_bank_o  (wr_line_bank),
    .line_o       (wr_line),
    .done_valid_i (done_valid_i),
    .done_i       (done_i),
    .rd_valid_i   (wb_read),
    .rd_idx_i     (wb_read_idx),
    .rd_data_o    (wb_data),
    .rd_be_o      (wb_be)
  );

  // ===========================================================================
  // Bank wait lists
  // ===========================================================================

  // Lines that their bank cannot take wait here, so a bank that refuses for a
  // long time never holds back the split or the W beats of other banks.
  logic      [NumBanks-1:0] rd_bank_valid;
  logic      [NumBanks-1:0] rd_bank_ready;
  line_req_t [NumBanks-1:0] rd_bank_line;
  logic      [NumBanks-1:0] wr_bank_valid;
  logic      [NumBanks-1:0] wr_bank_ready;
  line_req_t [NumBanks-1:0] wr_bank_line;

  hwd_axi_spill #(
    .NumEntries (RdBufLines)
  ) u_rd_spill (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (rd_line_valid),
    .in_bank_i   (rd_line_bank),
    .in_i        (rd_line),
    .out_valid_o (rd_bank_valid),
    .out_ready_i (rd_bank_ready),
    .out_o       (rd_bank_line)
  );

  hwd_axi_spill #(
    .NumEntries (WrBufLines)
  ) u_wr_spill (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (wr_line_valid),
    .in_bank_i   (wr_line_bank),
    .in_i        (wr_line),
    .out_valid_o (wr_bank_valid),
    .out_ready_i (wr_bank_ready),
    .out_o       (wr_bank_line)
  );

  // ===========================================================================
  // Bank queues
  // ===========================================================================

  logic     [NumBanks-1:0] load_req;
  buf_idx_t [NumBanks-1:0] load_idx;
  logic     [NumBanks-1:0] load_gnt;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    hwd_axi_bank_q u_bank_q (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_valid_i   (rd_bank_valid[b]),
      .rd_ready_o   (rd_bank_ready[b]),
      .rd_i         (rd_bank_line[b]),
      .wr_valid_i   (wr_bank_valid[b]),
      .wr_ready_o   (wr_bank_ready[b]),
      .wr_i         (wr_bank_line[b]),
      .wb_rd_req_o  (load_req[b]),
      .wb_rd_idx_o  (load_idx[b]),
      .wb_rd_gnt_i  (load_gnt[b]),
      .wb_rd_data_i (wb_data),
      .wb_rd_be_i   (wb_be),
      .req_valid_o  (req_valid_o[b]),
      .req_ready_i  (req_ready_i[b]),
      .req_o        (req_o[b]),
      .ack_valid_i  (ack_valid_i[b]),
      .ack_i        (ack_i[b]),
      .retry_kick_i (retry_kick_i[b])
    );
  end

  // ===========================================================================
  // Write buffer read port
  // ===========================================================================

  // Resends go ahead of the port's own issue, because a commit line waits on
  // each of them. Urgent ones, which a parked snoop waits on, go first of all.
  logic [NumBanks-1:0] resend_urgent;
  logic [NumBanks-1:0] resend_req;
  logic                resend_any;
  bank_t               resend_bank;
  logic                load_any;
  bank_t               load_bank;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      resend_urgent[b] = resend_valid_i[b] && resend_i[b].urgent;
    end
  end

  assign resend_req = (resend_urgent != '0) ? resend_urgent : resend_valid_i;

  hwd_rr_arb #(
    .NumReq (NumBanks)
  ) u_resend_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (resend_req),
    .take_i  (resend_any),
    .valid_o (resend_any),
    .gnt_o   (),
    .idx_o   (resend_bank)
  );

  hwd_rr_arb #(
    .NumReq (NumBanks)
  ) u_load_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (load_req),
    .take_i  (load_any && !resend_any),
    .valid_o (load_any),
    .gnt_o   (),
    .idx_o   (load_bank)
  );

  always_comb begin
    resend_ready_o = '0;
    load_gnt       = '0;
    if (resend_any) begin
      resend_ready_o[resend_bank] = 1'b1;
    end else if (load_any) begin
      load_gnt[load_bank] = 1'b1;
    end
  end

  assign wb_read     = resend_any || load_any;
  assign wb_read_idx = resend_any ? resend_i[resend_bank].buf_idx : load_idx[load_bank];

  // ===========================================================================
  // Resend lines
  // ===========================================================================

  logic        resend_pending_q;
  bank_t       resend_bank_q;
  commit_idx_t resend_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_pending_q    <= 1'b0;
      resend_bank_q       <= '0;
      resend_commit_q     <= '0;
      resend_line_valid_o <= '0;
    end else begin
      resend_pending_q    <= resend_any;
      resend_bank_q       <= resend_bank;
      resend_commit_q     <= resend_i[resend_bank].commit_idx;
      resend_line_valid_o <= '0;
      if (resend_pending_q) begin
        resend_line_valid_o[resend_bank_q] <= 1'b1;
      end
    end
  end

  // payload only
  always_ff @(posedge clk_i) begin
    if (resend_pending_q) begin
      resend_line_o[resend_bank_q].commit_idx <= resend_commit_q;
      resend_line_o[resend_bank_q].be         <= wb_be;
      resend_line_o[resend_bank_q].data       <= wb_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_ONEHOT0(a_load_gnt_onehot, load_gnt, clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_resend_ready_onehot, resend_ready_o, clk_i, rst_ni)
  `HWD_ASSERT(a_no_ar_before_init, !init_q |-> !ar_ready_o, clk_i, rst_ni)
  `HWD_ASSERT(a_no_aw_before_init, !init_q |-> !aw_ready_o && !w_ready_o, clk_i, rst_ni)

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    // urgent may rise while a resend waits, but never falls before ready
    `HWD_ASSERT(a_resend_held, resend_valid_i[b] && !resend_ready_o[b] |=> resend_valid_i[b] &&
                $stable({resend_i[b].buf_idx, resend_i[b].commit_idx}) &&
                (resend_i[b].urgent || !$past(resend_i[b].urgent)), clk_i, rst_ni)
    `HWD_ASSERT(a_urgent_first,
                resend_ready_o[b] && !resend_i[b].urgent |-> (resend_urgent == '0), clk_i, rst_ni)
  end

  // ===========================================================================
  // Per-ID order of R and B
  // ===========================================================================

  // The lengths of open read bursts and the counts of finished write bursts
  // are kept per ID in simulation only, as the reference for the checks.
`ifndef SYNTHESIS
  localparam int unsigned OpenDepth = RdBufLines + 8;
  localparam int unsigned OpenW     = $clog2(OpenDepth + 1);
  localparam int unsigned OpenPtrW  = $clog2(OpenDepth);
  localparam int unsigned AwWaits   = 4;
  localparam int unsigned AwWaitW   = $clog2(AwWaits + 1);
  localparam int unsigned AwIdxW    = $clog2(AwWaits);

  function automatic logic [OpenPtrW-1:0] open_next(logic [OpenPtrW-1:0] ptr);
    return (32'(ptr) == OpenDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  logic [AxiLenW-1:0] r_len_q [NumIds][OpenDepth];
  logic [OpenPtrW-1:0] r_head_q [NumIds];
  logic [OpenPtrW-1:0] r_tail_q [NumIds];
  logic [OpenW-1:0]    r_open_q [NumIds];
  logic [AxiLenW-1:0]  r_beat_q [NumIds];
  axi_id_t             aw_wait_q [AwWaits];
  logic [AwWaitW-1:0]  aw_wait_count_q;
  logic [OpenW-1:0]    b_owed_q [NumIds];
  logic                ar_take;
  logic                r_take;
  logic                aw_take;
  logic                w_end;
  logic                b_take;
  axi_id_t             w_end_id;

  assign ar_take  = ar_valid_i && ar_ready_o;
  assign r_take   = r_valid_o && r_ready_i;
  assign aw_take  = aw_valid_i && aw_ready_o;
  assign w_end    = w_valid_i && w_ready_o && w_i.last;
  assign b_take   = b_valid_o && b_ready_i;
  assign w_end_id = aw_wait_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_count_q <= '0;
      for (int unsigned i = 0; i < NumIds; i++) begin
        r_head_q[i] <= '0;
        r_tail_q[i] <= '0;
        r_open_q[i] <= '0;
        r_beat_q[i] <= '0;
        b_owed_q[i] <= '0;
      end
    end else begin
      // read bursts
      if (ar_take) begin
        r_len_q[ar_i.id][r_tail_q[ar_i.id]] <= ar_i.len;
        r_tail_q[ar_i.id] <= open_next(r_tail_q[ar_i.id]);
      end
      if (r_take) begin
        r_beat_q[r_o.id] <= r_o.last ? '0 : r_beat_q[r_o.id] + 1'b1;
      end
      if (r_take && r_o.last) begin
        r_head_q[r_o.id] <= open_next(r_head_q[r_o.id]);
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        r_open_q[i] <= r_open_q[i] + OpenW'(ar_take && (ar_i.id == axi_id_t'(i))) -
                       OpenW'(r_take && r_o.last && (r_o.id == axi_id_t'(i)));
      end

      // write bursts, whose W beats follow the AWs in order
      aw_wait_count_q <= aw_wait_count_q + AwWaitW'(aw_take) - AwWaitW'(w_end);
      if (w_end) begin
        for (int unsigned k = 0; k + 1 < AwWaits; k++) begin
          aw_wait_q[k] <= aw_wait_q[k+1];
        end
      end
      if (aw_take) begin
        aw_wait_q[AwIdxW'(aw_wait_count_q - AwWaitW'(w_end))] <= aw_i.id;
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        b_owed_q[i] <= b_owed_q[i] + OpenW'(w_end && (w_end_id == axi_id_t'(i))) -
                       OpenW'(b_take && (b_o.id == axi_id_t'(i)));
      end
    end
  end

  `HWD_ASSERT(a_r_open_room, ar_take |-> 32'(r_open_q[ar_i.id]) < OpenDepth, clk_i, rst_ni)
  `HWD_ASSERT(a_r_owed, r_valid_o |-> r_open_q[r_o.id] != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_r_burst_beats, r_valid_o |-> r_o.last == (r_beat_q[r_o.id] ==
              r_len_q[r_o.id][r_head_q[r_o.id]]), clk_i, rst_ni)
  `HWD_ASSERT(a_w_after_aw, w_valid_i && w_ready_o |-> aw_wait_count_q != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_aw_wait_room, aw_take |-> aw_wait_count_q < AwWaitW'(AwWaits), clk_i, rst_ni)
  `HWD_ASSERT(a_b_owed, b_valid_o |-> b_owed_q[b_o.id] != '0, clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// hwd_bank_pipe.sv : bank lookup pipeline, tag and state arrays
// =============================================================================

module hwd_bank_pipe
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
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
  output logic                           snp_park_o,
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
  output trk_park_t                      trk_park_o,
  output line_addr_t                     trk_probe_addr_o,
  input  logic                           trk_probe_hit_i,
  input  trk_idx_t                       trk_probe_idx_i,
  output logic                           trk_dpark_valid_o,
  output trk_park_t                      trk_dpark_o,
  output line_addr_t                     trk_rdcurr_addr_o,
  input  logic                           trk_rdcurr_hit_i,
  input  trk_idx_t                       trk_rdcurr_idx_i,
  output logic                           retire_valid_o,
  output trk_idx_t                       retire_idx_o,

  // data array
  output logic                           data_op_valid_o,
  output data_op_t                       data_op_o,
  output logic                           host_rd_valid_o,
  output trk_idx_t                       host_rd_idx_o,
  input  logic                           fill_stall_i,
  input  logic                           fill_hold_i,

  // victim buffer
  output line_addr_t                     vb_search_addr_o,
  input  vb_search_t                     vb_search_i,
  input  logic                           vb_free_valid_i,
  input  vic_idx_t                       vb_free_idx_i,
  output logic                           vb_want_o,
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

  `include "hwd_assert.svh"

  // ===========================================================================
  // Stage A
  // ===========================================================================

  logic                      grant;
  logic                      dpark;
  pipe_op_t                  a_op;
  pipe_wdata_t               a_wdata;
  logic                      tag_write;
  logic                      credit_ret_valid;
  port_t                     credit_ret_port;
  logic                      tags_init_done;

  logic                      t1_valid_q;
  pipe_op_t                  t1_op_q;
  pipe_wdata_t               t1_wdata_q;
  logic                      t1_kill_q;
  logic                      t2_valid_q;
  pipe_op_t                  t2_op_q;
  pipe_wdata_t               t2_wdata_q;
  logic                      t2_kill_q;

  hwd_bank_arb #(
    .BankId (BankId)
  ) u_arb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (tags_init_done),
    .req_valid_i        (req_valid_i),
    .req_ready_o        (req_ready_o),
    .req_i              (req_i),
    .snp_valid_i        (snp_valid_i),
    .snp_ready_o        (snp_ready_o),
    .snp_i              (snp_i),
    .snp_backlog_i      (snp_backlog_i),
    .snp_park_o         (snp_park_o),
    .probe_hit_i        (trk_probe_hit_i),
    .trk_op_valid_i     (trk_op_valid_i),
    .trk_op_ready_o     (trk_op_ready_o),
    .trk_op_i           (trk_op_i),
    .flush_valid_i      (flush_valid_i),
    .flush_ready_o      (flush_ready_o),
    .flush_set_i        (flush_set_i),
    .tag_write_i        (tag_write),
    .fill_stall_i       (fill_stall_i),
    .fill_hold_i        (fill_hold_i),
    .credit_ret_valid_i (credit_ret_valid),
    .credit_ret_port_i  (credit_ret_port),
    .land_pop_i         (land_pop_i),
    .park_o             (dpark),
    .grant_o            (grant),
    .op_o               (a_op),
    .wdata_o            (a_wdata)
  );

  // ===========================================================================
  // Park at presentation
  // ===========================================================================

  assign trk_probe_addr_o  = snp_i.addr;
  assign trk_dpark_valid_o = dpark;
  assign trk_dpark_o       = '{idx: trk_probe_idx_i, slot: snp_i.slot, opcode: snp_i.opcode};

  // ===========================================================================
  // Same-line refusal
  // ===========================================================================

  // A refused port request also refuses the younger requests of its port to
  // the same line that are already in A or T1, so they keep their order in
  // the port's retry list.
  logic refuse;
  logic t1_kill_d;
  logic t2_kill_d;

  assign t1_kill_d = refuse && (a_op.kind == OpPort) && (a_op.port == t2_op_q.port)
                     && (a_op.addr == t2_op_q.addr);
  assign t2_kill_d = t1_kill_q
                     || (refuse && (t1_op_q.kind == OpPort) && (t1_op_q.port == t2_op_q.port)
                         && (t1_op_q.addr == t2_op_q.addr));

  // ===========================================================================
  // RdCurr lookup
  // ===========================================================================

  // The slice compares the T1 line with its RdCurr trackers without a way
  // and registers the result. A tracker allocated at T2 in that cycle is
  // forwarded here, and one retired at T2 in that cycle is masked at T2.
  logic     rdcurr_new;
  logic     rdcurr_fwd_q;
  trk_idx_t rdcurr_fwd_idx_q;
  logic     retire_q;
  trk_idx_t retire_idx_q;
  logic     rdcurr_hit;
  trk_idx_t rdcurr_idx;

  assign trk_rdcurr_addr_o = t1_op_q.addr;

  assign rdcurr_new = trk_alloc_valid_o && !trk_alloc_o.has_way
                      && (trk_alloc_o.opcode == D2hRdCurr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdcurr_fwd_q     <= 1'b0;
      rdcurr_fwd_idx_q <= '0;
      retire_q         <= 1'b0;
      retire_idx_q     <= '0;
    end else begin
      rdcurr_fwd_q     <= rdcurr_new && t1_valid_q && (t1_op_q.kind == OpPort)
                          && (t1_op_q.addr == t2_op_q.addr);
      rdcurr_fwd_idx_q <= trk_alloc_o.idx;
      retire_q         <= retire_valid_o;
      retire_idx_q     <= retire_idx_o;
    end
  end

  assign rdcurr_hit = rdcurr_fwd_q
                      || (trk_rdcurr_hit_i && !(retire_q && (retire_idx_q == trk_rdcurr_idx_i)));
  assign rdcurr_idx = rdcurr_fwd_q ? rdcurr_fwd_idx_q : trk_rdcurr_idx_i;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t1_kill_q  <= 1'b0;
      t2_kill_q  <= 1'b0;
    end else begin
      t1_valid_q <= grant;
      t2_valid_q <= t1_valid_q;
      t1_kill_q  <= grant && t1_kill_d;
      t2_kill_q  <= t1_valid_q && t2_kill_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      t1_op_q    <= a_op;
      t1_wdata_q <= a_wdata;
    end
    if (t1_valid_q) begin
      t2_op_q    <= t1_op_q;
      t2_wdata_q <= t1_wdata_q;
    end
  end

  assign init_done_o = tags_init_done;

  // ===========================================================================
  // Stage T1
  // ===========================================================================

  tag_fwd_t   t2_tag;
  state_fwd_t t2_state;
  vic_fwd_t   t2_vic;
  t2_view_t   t2_view;

  hwd_bank_tags #(
    .BankId (BankId)
  ) u_tags (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_o        (tags_init_done),
    .rd_valid_i         (grant),
    .rd_set_i           (addr_set(a_op.addr)),
    .tag_write_o        (tag_write),
    .t1_valid_i         (t1_valid_q),
    .t1_addr_i          (t1_op_q.addr),
    .t1_trk_op_i        ((t1_op_q.kind == OpComplete) || (t1_op_q.kind == OpReplay)),
    .t1_trk_i           (t1_op_q.trk),
    .vb_search_addr_o   (vb_search_addr_o),
    .vb_search_i        (vb_search_i),
    .flush_all_i        (flush_i.all),
    .flush_base_i       (flush_i.base),
    .flush_limit_i      (flush_i.limit),
    .t2_tag_i           (t2_tag),
    .t2_state_i         (t2_state),
    .t2_vic_i           (t2_vic),
    .t2_view_o          (t2_view),
    .query_idx_o        (trk_query_idx_o)
  );

  // ===========================================================================
  // Host half read
  // ===========================================================================

  // The host halves of a write completion are read one stage early, so the
  // whole line is ready for the macros at T2. A write that replayed on E or
  // M finds the line its replay loaded.
  assign host_rd_valid_o = t1_valid_q && (t1_op_q.kind == OpComplete) && t1_op_q.write
                           && !t1_op_q.full && !t1_op_q.go_err;
  assign host_rd_idx_o   = t1_op_q.trk;

  // ===========================================================================
  // Stage T2
  // ===========================================================================

  t2_outcome_t t2_outcome;
  logic        flush_new;

  hwd_bank_decide #(
    .BankId (BankId)
  ) u_decide (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .t2_valid_i           (t2_valid_q),
    .t2_op_i              (t2_op_q),
    .t2_wdata_i           (t2_wdata_q),
    .t2_kill_i            (t2_kill_q),
    .rdcurr_hit_i         (rdcurr_hit),
    .rdcurr_idx_i         (rdcurr_idx),
    .view_i               (t2_view),
    .outcome_o            (t2_outcome),
    .trk_free_valid_i     (trk_free_valid_i),
    .trk_free_idx_i       (trk_free_idx_i),
    .trk_alloc_valid_o    (trk_alloc_valid_o),
    .trk_alloc_o          (trk_alloc_o),
    .trk_replay_valid_o   (trk_replay_valid_o),
    .trk_replay_o         (trk_replay_o),
    .trk_status_i         (trk_status_i),
    .trk_park_valid_o     (trk_park_valid_o),
    .trk_park_o           (trk_park_o),
    .retire_valid_o       (retire_valid_o),
    .retire_idx_o         (retire_idx_o),
    .data_op_valid_o      (data_op_valid_o),
    .data_op_o            (data_op_o),
    .vb_free_valid_i      (vb_free_valid_i),
    .vb_free_idx_i        (vb_free_idx_i),
    .vb_want_o            (vb_want_o),
    .vb_alloc_valid_o     (vb_alloc_valid_o),
    .vb_alloc_o           (vb_alloc_o),
    .vb_snoop_valid_o     (vb_snoop_valid_o),
    .vb_snoop_o           (vb_snoop_o),
    .flush_active_i       (flush_i.active),
    .flush_all_i          (flush_i.all),
    .flush_new_i          (flush_new),
    .flush_result_valid_o (flush_result_valid_o),
    .flush_result_o       (flush_result_o),
    .t2_tag_o             (t2_tag),
    .t2_state_o           (t2_state),
    .t2_vic_o             (t2_vic)
  );

  hwd_bank_answer u_answer (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .t2_valid_i         (t2_valid_q),
    .t2_op_i            (t2_op_q),
    .outcome_i          (t2_outcome),
    .park_slot_i        (trk_status_i.snp_slot),
    .vic_idx_i          (t2_view.vb.idx),
    .retire_valid_i     (retire_valid_o),
    .ack_valid_o        (ack_valid_o),
    .ack_o              (ack_o),
    .done_valid_o       (done_valid_o),
    .done_o             (done_o),
    .retry_kick_o       (retry_kick_o),
    .credit_ret_valid_o (credit_ret_valid),
    .credit_ret_port_o  (credit_ret_port),
    .refuse_valid_o     (refuse),
    .snp_result_valid_o (snp_result_valid_o),
    .snp_result_o       (snp_result_o),
    .vb_free_valid_i    (vb_free_valid_i),
    .vb_want_i          (vb_want_o),
    .vb_release_valid_i (vb_release_valid_i),
    .flush_active_i     (flush_i.active),
    .flush_new_o        (flush_new)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // parked snoops of this bank, for the answer checks
  logic     [NumSnpSlots-1:0] parked_q;
  trk_idx_t [NumSnpSlots-1:0] parked_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q     <= '0;
      parked_trk_q <= '0;
    end else begin
      if (snp_result_valid_o && !snp_result_o.park) begin
        parked_q[snp_result_o.slot] <= 1'b0;
      end
      if (trk_park_valid_o) begin
        parked_q[trk_park_o.slot]     <= 1'b1;
        parked_trk_q[trk_park_o.slot] <= trk_park_o.idx;
      end
      if (trk_dpark_valid_o) begin
        parked_q[trk_dpark_o.slot]     <= 1'b1;
        parked_trk_q[trk_dpark_o.slot] <= trk_dpark_o.idx;
      end
    end
  end

  // host half array entries loaded by replays on E or M and not yet retired
  logic [TrkPerBank-1:0] host_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_loaded_q <= '0;
    end else begin
      if (retire_valid_o) begin
        host_loaded_q[retire_idx_o] <= 1'b0;
      end
      if (data_op_valid_o && (data_op_o.dst == DstHost)) begin
        host_loaded_q[data_op_o.host_idx] <= 1'b1;
      end
    end
  end

  logic answer;

  assign answer = snp_result_valid_o && (t2_op_q.kind == OpComplete);

  `HWD_ASSERT(a_answer_was_parked,
              answer |-> parked_q[snp_result_o.slot]
              && (parked_trk_q[snp_result_o.slot] == t2_op_q.trk), clk_i, rst_ni)
  `HWD_ASSERT(a_snoop_not_parked, snp_result_valid_o && (t2_op_q.kind == OpSnoop)
              |-> !parked_q[snp_result_o.slot], clk_i, rst_ni)
  `HWD_ASSERT(a_dpark_slot_free, trk_dpark_valid_o |-> !parked_q[trk_dpark_o.slot],
              clk_i, rst_ni)
  `HWD_ASSERT(a_dpark_taken, trk_dpark_valid_o |-> snp_ready_o && snp_park_o, clk_i, rst_ni)
  `HWD_ASSERT(a_dpark_no_grant, trk_dpark_valid_o && grant |-> a_op.kind != OpSnoop,
              clk_i, rst_ni)
  `HWD_ASSERT(a_dpark_not_at_t2,
              trk_dpark_valid_o && t2_valid_q
              && ((t2_op_q.kind == OpComplete) || (t2_op_q.kind == OpReplay))
              |-> t2_op_q.trk != trk_dpark_o.idx, clk_i, rst_ni)
  `HWD_ASSERT(a_two_parks_apart, trk_dpark_valid_o && trk_park_valid_o
              |-> trk_dpark_o.slot != trk_park_o.slot, clk_i, rst_ni)
  `HWD_ASSERT(a_fill_hold_no_port, $past(fill_hold_i, 2) && t2_valid_q
              |-> (t2_op_q.kind != OpPort) && (t2_op_q.kind != OpFlush), clk_i, rst_ni)
  `HWD_ASSERT(a_owned_commit_loaded,
              t2_valid_q && (t2_op_q.kind == OpComplete) && t2_op_q.owned_replay
              && !t2_op_q.full |-> host_loaded_q[t2_op_q.trk], clk_i, rst_ni)
  `HWD_ASSERT(a_host_load_fresh,
              data_op_valid_o && (data_op_o.dst == DstHost) |-> !host_loaded_q[data_op_o.host_idx],
              clk_i, rst_ni)
  `HWD_ASSERT(a_rdcurr_fwd_alone, rdcurr_fwd_q |-> !trk_rdcurr_hit_i, clk_i, rst_ni)
  `HWD_COVER(c_rdcurr_fwd, t2_valid_q && (t2_op_q.kind == OpPort) && rdcurr_fwd_q, clk_i, rst_ni)
  `HWD_COVER(c_rdcurr_fwd_held, rdcurr_fwd_q && trk_alloc_valid_o && trk_alloc_o.rdcurr_wait,
             clk_i, rst_ni)
  `HWD_COVER(c_rdcurr_retire_masked, t2_valid_q && (t2_op_q.kind == OpPort) && trk_rdcurr_hit_i
             && !rdcurr_hit, clk_i, rst_ni)
  `HWD_ASSERT(a_kill_port_only, t2_valid_q && t2_kill_q |-> t2_op_q.kind == OpPort,
              clk_i, rst_ni)
  `HWD_ASSERT(a_no_grant_before_init, !tags_init_done |-> !grant, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_t2_valid_known, t2_valid_q, clk_i, rst_ni)

endmodule

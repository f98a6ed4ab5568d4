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
  input  trk_park_t                                     park_i,
  input  line_addr_t                                    probe_addr_i,
  output logic                                          probe_hit_o,
  output trk_idx_t                                      probe_idx_o,
  input  logic                                          dpark_valid_i,
  input  trk_park_t                                     dpark_i,
  input  line_addr_t                                    rdcurr_addr_i,
  output logic                                          rdcurr_hit_o,
  output trk_idx_t                                      rdcurr_idx_o,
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

  // data array fills and commit buffer
  output logic         [NumDataLanes-1:0]               fill_valid_o,
  input  logic         [NumDataLanes-1:0]               fill_ready_i,
  output fill_half_t   [NumDataLanes-1:0]               fill_o,
  input  logic         [NumDataLanes-1:0]               fill_done_valid_i,
  input  fill_done_t   [NumDataLanes-1:0]               fill_done_i,
  input  logic                                          commit_loaded_i,
  input  commit_idx_t                                   commit_loaded_idx_i,

  // port read buffers and write line resend
  output logic         [NumDataLanes-1:0]               rb_fill_valid_o,
  output rb_fill_t     [NumDataLanes-1:0]               rb_fill_o,
  input  logic         [NumPorts-1:0][NumDataLanes-1:0] rb_fill_ready_i,
  output logic         [NumPorts-1:0]                   resend_valid_o,
  output resend_req_t                                   resend_o,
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

  `include "hwd_assert.svh"

  import hwd_trk_pkg::*;

  // ===========================================================================
  // Tracker table
  // ===========================================================================

  trk_ctl_t      [  TrkPerBank-1:0] ctl_q;
  trk_ctl_t      [  TrkPerBank-1:0] ctl_d;
  trk_rec_t      [  TrkPerBank-1:0] rec_q;
  logic          [  TrkPerBank-1:0] live_vec;
  logic          [  TrkPerBank-1:0] inrange_vec;

  trk_go_evt_t                      go_evt;
  trk_half_evt_t [NumDataLanes-1:0] seen_evt;
  trk_half_evt_t [NumDataLanes-1:0] rcv_evt;
  logic                             issue_fire;
  trk_idx_t                         issue_idx;
  logic                             op_fire;

  trk_idx_t                         append_tail;
  logic                             retire_succ_valid;
  trk_idx_t                         retire_succ;
  trk_idx_t                         retire_tail;
  logic                             alloc_released;

  // flush range scan
  logic                             active_q;
  logic                             flush_start;
  trk_idx_t                         scan_ptr_q;
  logic          [     TrkIdxW:0]   scan_count_q;
  logic                             scan_live;
  logic                             scan_installs;
  line_addr_t                       scan_addr;
  logic                             scan_inrange;
  logic                             alloc_inrange;

  function automatic logic flush_covers(logic all, line_addr_t base, line_addr_t limit,
                                        line_addr_t addr);
    return all || ((addr >= base) && (addr <= limit));
  endfunction

  assign op_fire           = op_valid_o && op_ready_i;
  assign append_tail       = ctl_q[alloc_i.head].tail;
  assign retire_succ_valid = ctl_q[retire_idx_i].succ_valid;
  assign retire_succ       = ctl_q[retire_idx_i].succ;
  assign retire_tail       = ctl_q[retire_idx_i].tail;
  assign alloc_released    = vb_release_valid_i && (vb_release_idx_i == alloc_i.vb_idx);

  assign flush_start   = flush_i.active && !active_q;
  assign scan_live     = (ctl_q[scan_ptr_q].state != TrkFree);
  assign scan_installs = trk_installs(rec_q[scan_ptr_q].has_way, rec_q[scan_ptr_q].opcode);
  assign scan_addr     = rec_q[scan_ptr_q].addr;
  assign scan_inrange  = scan_live && scan_installs &&
                         flush_covers(flush_i.all, flush_i.base, flush_i.limit, scan_addr);
  assign alloc_inrange = trk_installs(alloc_i.has_way, alloc_i.opcode) &&
                         flush_covers(flush_i.all, flush_i.base, flush_i.limit, alloc_i.addr);

  // next state of every entry
  always_comb begin
    ctl_d = ctl_q;

    for (int i = 0; i < TrkPerBank; i++) begin
      trk_idx_t me;
      me = trk_idx_t'(i);

      // request sent
      if (issue_fire && (issue_idx == me)) begin
        ctl_d[i].state  = TrkIssued;
        ctl_d[i].issued = 1'b1;
      end

      // GO and halves
      if (go_evt.valid && (go_evt.idx == me)) begin
        ctl_d[i].got_go   = 1'b1;
        ctl_d[i].go_state = go_evt.state;
        ctl_d[i].go_err   = go_evt.err;
      end
      for (int l = 0; l < NumDataLanes; l++) begin
        if (seen_evt[l].valid && (seen_evt[l].idx == me)) begin
          ctl_d[i].seen[seen_evt[l].half] = 1'b1;
        end
        if (rcv_evt[l].valid && (rcv_evt[l].idx == me)) begin
          ctl_d[i].rcv[rcv_evt[l].half] = 1'b1;
        end
        if (fill_done_valid_i[l] && (fill_done_i[l].trk == me)) begin
          ctl_d[i].wr[fill_done_i[l].half] = 1'b1;
        end
      end

      // owned write waits for its resend
      // A write that ended with GO-I or an illegal GO state asks for no line
      // and completes from TrkIssued like a read.
      if ((ctl_q[i].state == TrkIssued) && rec_q[i].write && ctl_q[i].got_go &&
          !ctl_q[i].go_err &&
          trk_halves_done(ctl_q[i].rcv, ctl_q[i].wr, rec_q[i].has_way, rec_q[i].opcode)) begin
        ctl_d[i].state = TrkCommit;
      end

      // A replay in flight also waits in TrkComplete, for its replay result
      // or, as a read hit, for its retire.
      if (op_fire && (op_o.idx == me)) begin
        ctl_d[i].state = TrkComplete;
      end

      // replay outcome
      if (replay_valid_i && (replay_i.idx == me)) begin
        if (replay_i.outcome == ReplayOwned) begin
          ctl_d[i].state        = TrkCommit;
          ctl_d[i].got_go       = 1'b1;
          ctl_d[i].go_state     = MesiM;
          ctl_d[i].go_err       = 1'b0;
          ctl_d[i].owned_replay = 1'b1;
        end else begin
          ctl_d[i].state = TrkReady;
        end
      end

      // snoop parked at T2 or at presentation
      if (park_valid_i && (park_i.idx == me)) begin
        ctl_d[i].parked   = 1'b1;
        ctl_d[i].snp_slot = park_i.slot;
        ctl_d[i].snp_op   = park_i.opcode;
      end
      if (dpark_valid_i && (dpark_i.idx == me)) begin
        ctl_d[i].parked   = 1'b1;
        ctl_d[i].snp_slot = dpark_i.slot;
        ctl_d[i].snp_op   = dpark_i.opcode;
      end

      // victim entry released
      if ((ctl_q[i].state == TrkVbWait) && !ctl_q[i].rdcurr_wait && vb_release_valid_i &&
          (rec_q[i].vb_idx == vb_release_idx_i)) begin
        ctl_d[i].state = TrkReady;
      end

      // RdCurr of the line retired
      if ((ctl_q[i].state == TrkVbWait) && ctl_q[i].rdcurr_wait && retire_valid_i &&
          (rec_q[i].rdcurr_idx == retire_idx_i)) begin
        ctl_d[i].state       = TrkReady;
        ctl_d[i].rdcurr_wait = 1'b0;
      end

      // successor becomes the head
      if (retire_valid_i && retire_succ_valid && (retire_succ == me)) begin
        ctl_d[i].state = TrkReplay;
        ctl_d[i].tail  = retire_tail;
      end

      // chain append
      if (alloc_valid_i && alloc_i.chained) begin
        if (append_tail == me) begin
          ctl_d[i].succ_valid = 1'b1;
          ctl_d[i].succ       = alloc_i.idx;
        end
        if (alloc_i.head == me) begin
          ctl_d[i].tail = alloc_i.idx;
        end
      end

      // flush range refresh
      if (flush_i.active && (scan_ptr_q == me)) begin
        ctl_d[i].inrange = scan_inrange;
      end

      // retire and allocate
      if (retire_valid_i && (retire_idx_i == me)) begin
        ctl_d[i] = '0;
      end
      if (alloc_valid_i && (alloc_i.idx == me)) begin
        ctl_d[i]         = '0;
        ctl_d[i].tail    = alloc_i.idx;
        ctl_d[i].inrange = alloc_inrange;
        // A retire cannot share T2 with the allocation, so a held head
        // always starts waiting.
        if (alloc_i.chained) begin
          ctl_d[i].state = TrkChained;
        end else if (alloc_i.rdcurr_wait) begin
          ctl_d[i].state       = TrkVbWait;
          ctl_d[i].rdcurr_wait = 1'b1;
        end else if (alloc_i.vb_wait && !alloc_released) begin
          ctl_d[i].state = TrkVbWait;
        end else begin
          ctl_d[i].state = TrkReady;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  // request record
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TrkPerBank; i++) begin
      if (alloc_valid_i && (alloc_i.idx == trk_idx_t'(i))) begin
        rec_q[i].opcode     <= alloc_i.opcode;
        rec_q[i].addr       <= alloc_i.addr;
        rec_q[i].has_way    <= alloc_i.has_way;
        rec_q[i].way        <= alloc_i.way;
        rec_q[i].write      <= alloc_i.write;
        rec_q[i].full       <= alloc_i.full;
        rec_q[i].port       <= alloc_i.port;
        rec_q[i].buf_idx    <= alloc_i.buf_idx;
        rec_q[i].vb_idx     <= alloc_i.vb_idx;
        rec_q[i].rdcurr_idx <= alloc_i.rdcurr_idx;
      end else if (replay_valid_i && (replay_i.idx == trk_idx_t'(i))) begin
        // An owned replay completes like an ownership read that got GO-M.
        if (replay_i.outcome == ReplayOwned) begin
          rec_q[i].opcode <= rec_q[i].full ? D2hRdOwnNoData : D2hRdOwn;
        end else begin
          rec_q[i].opcode <= replay_i.opcode;
        end
      end
    end
  end

  // ===========================================================================
  // GO and data
  // ===========================================================================

  hwd_trk_rx #(
    .BankId (BankId)
  ) u_rx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctl_i            (ctl_q),
    .rec_i            (rec_q),
    .go_o             (go_evt),
    .seen_o           (seen_evt),
    .rcv_o            (rcv_evt),
    .h2d_rsp_valid_i  (h2d_rsp_valid_i),
    .h2d_rsp_ready_o  (h2d_rsp_ready_o),
    .h2d_rsp_i        (h2d_rsp_i),
    .h2d_data_valid_i (h2d_data_valid_i),
    .h2d_data_ready_o (h2d_data_ready_o),
    .h2d_data_i       (h2d_data_i),
    .fill_valid_o     (fill_valid_o),
    .fill_ready_i     (fill_ready_i),
    .fill_o           (fill_o),
    .rb_fill_valid_o  (rb_fill_valid_o),
    .rb_fill_o        (rb_fill_o),
    .rb_fill_ready_i  (rb_fill_ready_i),
    .err_o            (err_o)
  );

  // ===========================================================================
  // Picks
  // ===========================================================================

  hwd_trk_sched #(
    .BankId (BankId)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctl_i           (ctl_q),
    .rec_i           (rec_q),
    .free_valid_o    (free_valid_o),
    .free_idx_o      (free_idx_o),
    .alloc_valid_i   (alloc_valid_i),
    .d2h_req_valid_o (d2h_req_valid_o),
    .d2h_req_ready_i (d2h_req_ready_i),
    .d2h_req_o       (d2h_req_o),
    .issue_fire_o    (issue_fire),
    .issue_idx_o     (issue_idx),
    .op_valid_o      (op_valid_o),
    .op_ready_i      (op_ready_i),
    .op_o            (op_o),
    .resend_valid_o      (resend_valid_o),
    .resend_o            (resend_o),
    .resend_ready_i      (resend_ready_i),
    .commit_loaded_i     (commit_loaded_i),
    .commit_loaded_idx_i (commit_loaded_idx_i),
    .retire_valid_i      (retire_valid_i),
    .retire_idx_i        (retire_idx_i)
  );

  // ===========================================================================
  // Head lookup and presentation probe
  // ===========================================================================

  assign status_o.live       = (ctl_q[query_idx_i].state != TrkFree);
  assign status_o.owned      = ctl_q[query_idx_i].got_go;
  assign status_o.succ_valid = ctl_q[query_idx_i].succ_valid;
  assign status_o.succ       = ctl_q[query_idx_i].succ;
  assign status_o.parked     = ctl_q[query_idx_i].parked;
  assign status_o.snp_slot   = ctl_q[query_idx_i].snp_slot;
  assign status_o.snp_op     = ctl_q[query_idx_i].snp_op;

  // Only registered state qualifies a tracker, so the path is the address
  // compare and the pick. A tracker whose op is between A and T2 is left to
  // the pipeline, which decides the snoop at T2 after the op.
  logic [TrkPerBank-1:0] probe_owner;
  logic [TrkPerBank-1:0] probe_vec;

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_probe
    assign probe_owner[i] = live_vec[i] && ctl_q[i].got_go && !ctl_q[i].parked &&
                            (ctl_q[i].state != TrkComplete) &&
                            trk_installs(rec_q[i].has_way, rec_q[i].opcode);
    assign probe_vec[i]   = probe_owner[i] && (rec_q[i].addr == probe_addr_i);
  end

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_probe (
    .req_i   (probe_vec),
    .valid_o (probe_hit_o),
    .idx_o   (probe_idx_o)
  );

  // ===========================================================================
  // RdCurr lookup
  // ===========================================================================

  // A tracker allocated or retired at T2 in the compare cycle is missed
  // here. The pipeline forwards the allocation and masks the retire.
  logic [TrkPerBank-1:0] rdcurr_vec;
  logic [TrkPerBank-1:0] rdcurr_match;
  logic                  rdcurr_any;
  trk_idx_t              rdcurr_match_idx;
  logic                  rdcurr_hit_q;
  trk_idx_t              rdcurr_idx_q;

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_rdcurr
    assign rdcurr_vec[i]   = live_vec[i] && !rec_q[i].has_way && (rec_q[i].opcode == D2hRdCurr);
    assign rdcurr_match[i] = rdcurr_vec[i] && (rec_q[i].addr == rdcurr_addr_i);
  end

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_rdcurr (
    .req_i   (rdcurr_match),
    .valid_o (rdcurr_any),
    .idx_o   (rdcurr_match_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdcurr_hit_q <= 1'b0;
      rdcurr_idx_q <= '0;
    end else begin
      rdcurr_hit_q <= rdcurr_any;
      rdcurr_idx_q <= rdcurr_match_idx;
    end
  end

  assign rdcurr_hit_o = rdcurr_hit_q;
  assign rdcurr_idx_o = rdcurr_idx_q;

  // ===========================================================================
  // Flush range and occupancy
  // ===========================================================================

  logic             inrange_q;
  logic [TrkIdxW:0] live_count_q;

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_vec
    assign live_vec[i]    = (ctl_q[i].state != TrkFree);
    assign inrange_vec[i] = ctl_q[i].inrange;
  end

  // Flags are stale for a new range until every entry has been scanned once,
  // so the output is held high for the first 64 cycles of a flush. After that
  // a retire shows two cycles late, and an allocation is folded in directly
  // so that the output is high from the tracker's first live cycle. The
  // output is still low in the first cycle of a flush, which the flush engine
  // tolerates because it cannot finish before its set walk.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      scan_ptr_q   <= '0;
      scan_count_q <= '0;
      inrange_q    <= 1'b0;
    end else begin
      active_q  <= flush_i.active;
      inrange_q <= flush_i.active &&
                   (flush_start || (scan_count_q != (TrkIdxW + 1)'(TrkPerBank)) ||
                    (|inrange_vec) || (alloc_valid_i && alloc_inrange));
      if (flush_i.active) begin
        scan_ptr_q <= scan_ptr_q + 1'b1;
        if (flush_start) begin
          scan_count_q <= (TrkIdxW + 1)'(1);
        end else if (scan_count_q != (TrkIdxW + 1)'(TrkPerBank)) begin
          scan_count_q <= scan_count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= '0;
    end else begin
      live_count_q <= live_count_q + (TrkIdxW + 1)'(alloc_valid_i) -
                      (TrkIdxW + 1)'(retire_valid_i);
    end
  end

  assign inrange_live_o = inrange_q;
  assign live_count_o   = live_count_q;

  // ===========================================================================
  // Victim release history
  // ===========================================================================

  logic     release_q;
  vic_idx_t release_idx_q;
  logic     miss_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= 1'b0;
      release_idx_q <= '0;
      miss_alloc_q  <= 1'b0;
    end else begin
      release_q     <= vb_release_valid_i;
      release_idx_q <= vb_release_idx_i;
      miss_alloc_q  <= alloc_valid_i && alloc_i.issue && alloc_i.has_way;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_ONEHOT0(a_trk_t2_one_event,
                      {alloc_valid_i, retire_valid_i, replay_valid_i, park_valid_i}, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_trk_t2_known,
                    {alloc_valid_i, retire_valid_i, replay_valid_i, park_valid_i, dpark_valid_i,
                     op_ready_i}, clk_i, rst_ni)

  // allocation
  `HWD_ASSERT(a_trk_alloc_free, alloc_valid_i |-> free_valid_o && (alloc_i.idx == free_idx_o) &&
              (ctl_q[alloc_i.idx].state == TrkFree), clk_i, rst_ni)
  `HWD_ASSERT(a_trk_alloc_issue, alloc_valid_i |-> alloc_i.issue != alloc_i.chained,
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_alloc_head_live, alloc_valid_i && alloc_i.chained |->
              (ctl_q[alloc_i.head].state != TrkFree) && (ctl_q[alloc_i.head].state != TrkChained),
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_alloc_way, alloc_valid_i && (alloc_i.write ||
              (alloc_i.chained && (alloc_i.opcode != D2hRdCurr))) |-> alloc_i.has_way,
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_alloc_rdcurr, alloc_valid_i && (alloc_i.opcode == D2hRdCurr) |->
              !alloc_i.write && (alloc_i.chained || alloc_i.rdcurr_wait || !alloc_i.has_way),
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_alloc_held, alloc_valid_i && alloc_i.rdcurr_wait |->
              alloc_i.issue && alloc_i.has_way && !alloc_i.vb_wait, clk_i, rst_ni)

  // An entry released in the cycle of the T1 search is gone from the victim
  // buffer registers by then, so a waiter on it can only have been given the
  // new victim forwarded from the miss one cycle ahead, which took that entry.
  `HWD_ASSERT(a_trk_vb_wait_live, alloc_valid_i && !alloc_i.chained && alloc_i.vb_wait &&
              !alloc_released && release_q && (release_idx_q == alloc_i.vb_idx) |->
              miss_alloc_q, clk_i, rst_ni)

  // pipeline results name a tracker with its op in flight
  `HWD_ASSERT(a_trk_retire_live, retire_valid_i |-> ctl_q[retire_idx_i].state == TrkComplete,
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_replay_live, replay_valid_i |-> ctl_q[replay_i.idx].state == TrkComplete,
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_replay_owned_write, replay_valid_i && (replay_i.outcome == ReplayOwned) |->
              rec_q[replay_i.idx].write, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_park_owned, park_valid_i |-> (ctl_q[park_i.idx].state != TrkFree) &&
              ctl_q[park_i.idx].got_go && !ctl_q[park_i.idx].parked, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_dpark_owned, dpark_valid_i |-> live_vec[dpark_i.idx] &&
              ctl_q[dpark_i.idx].got_go && !ctl_q[dpark_i.idx].parked, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_park_one, park_valid_i && dpark_valid_i |-> park_i.idx != dpark_i.idx,
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_probe_one, $onehot0(probe_vec), clk_i, rst_ni)
  `HWD_ASSERT(a_trk_rdcurr_one, $onehot0(rdcurr_match), clk_i, rst_ni)

  // GO and halves counted once
  for (genvar l = 0; l < NumDataLanes; l++) begin : g_half_assert
    `HWD_ASSERT(a_trk_rcv_once, rcv_evt[l].valid |->
                ctl_q[rcv_evt[l].idx].seen[rcv_evt[l].half] &&
                !ctl_q[rcv_evt[l].idx].rcv[rcv_evt[l].half], clk_i, rst_ni)
    `HWD_ASSERT(a_trk_written_once, fill_done_valid_i[l] |->
                ctl_q[fill_done_i[l].trk].seen[fill_done_i[l].half] &&
                !ctl_q[fill_done_i[l].trk].wr[fill_done_i[l].half] &&
                trk_installs(rec_q[fill_done_i[l].trk].has_way, rec_q[fill_done_i[l].trk].opcode),
                clk_i, rst_ni)
  end
  `HWD_ASSERT(a_trk_go_once, go_evt.valid |-> !ctl_q[go_evt.idx].got_go, clk_i, rst_ni)

  // chains
  for (genvar i = 0; i < TrkPerBank; i++) begin : g_chain_assert
    `HWD_ASSERT(a_trk_succ_chained, live_vec[i] && ctl_q[i].succ_valid |->
                (ctl_q[i].succ != trk_idx_t'(i)) && (ctl_q[ctl_q[i].succ].state == TrkChained),
                clk_i, rst_ni)
    `HWD_ASSERT(a_trk_tail_open, live_vec[i] && (ctl_q[i].state != TrkChained) |->
                live_vec[ctl_q[i].tail] && !ctl_q[ctl_q[i].tail].succ_valid, clk_i, rst_ni)
    `HWD_ASSERT(a_trk_free_clean, !live_vec[i] |-> !ctl_q[i].succ_valid && !ctl_q[i].inrange &&
                !ctl_q[i].rdcurr_wait, clk_i, rst_ni)
    `HWD_ASSERT(a_trk_held_on_rdcurr, ctl_q[i].rdcurr_wait |->
                (ctl_q[i].state == TrkVbWait) && rdcurr_vec[rec_q[i].rdcurr_idx] &&
                (rec_q[rec_q[i].rdcurr_idx].addr == rec_q[i].addr), clk_i, rst_ni)
  end

  // occupancy
  `HWD_ASSERT(a_trk_live_count, 32'(live_count_q) == $countones(live_vec), clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_trk_out_known, {free_valid_o, op_valid_o, d2h_req_valid_o, resend_valid_o,
                    fill_valid_o, rb_fill_valid_o, inrange_live_o, live_count_o, probe_hit_o,
                    rdcurr_hit_o, rdcurr_idx_o}, clk_i, rst_ni)

  `HWD_COVER(c_trk_chain_wake, retire_valid_i && retire_succ_valid, clk_i, rst_ni)
  `HWD_COVER(c_trk_vb_same_cycle, alloc_valid_i && alloc_i.vb_wait && alloc_released,
             clk_i, rst_ni)
  `HWD_COVER(c_trk_full, live_count_q == (TrkIdxW + 1)'(TrkPerBank), clk_i, rst_ni)
  `HWD_COVER(c_trk_dpark, dpark_valid_i, clk_i, rst_ni)
  `HWD_COVER(c_trk_dpark_granted, dpark_valid_i && op_fire && (op_o.idx == dpark_i.idx),
             clk_i, rst_ni)

  // ===========================================================================
  // Completion, ownership and chain order
  // ===========================================================================

  // The flags and vectors below feed the checks only, so they are left out
  // of synthesis like the checks themselves.
`ifndef SYNTHESIS
  logic [TrkPerBank-1:0] completed_q;
  logic [TrkPerBank-1:0] owner_vec;
  logic [TrkPerBank-1:0] go_clash;
  logic [TrkPerBank-1:0] replay_clash;
  logic [TrkPerBank-1:0] ahead_live;
  logic [TrkPerBank-1:0] alloc_line_live;
  logic [TrkPerBank-1:0] alloc_line_rdcurr;
  logic [TrkPerBank-1:0] issue_line_rdcurr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
    end else begin
      for (int i = 0; i < TrkPerBank; i++) begin
        if (alloc_valid_i && (alloc_i.idx == trk_idx_t'(i))) begin
          completed_q[i] <= 1'b0;
        end else if (op_fire && (op_o.idx == trk_idx_t'(i)) && (op_o.kind == TrkOpComplete)) begin
          completed_q[i] <= 1'b1;
        end
      end
    end
  end

  // Ownership is only gained at a GO or an owned replay, so the other owners
  // of the line are compared there instead of pairwise in every cycle.
  for (genvar i = 0; i < TrkPerBank; i++) begin : g_owner
    assign owner_vec[i]    = live_vec[i] && ctl_q[i].got_go &&
                             trk_installs(rec_q[i].has_way, rec_q[i].opcode);
    assign go_clash[i]     = owner_vec[i] && (trk_idx_t'(i) != go_evt.idx) &&
                             (rec_q[i].addr == rec_q[go_evt.idx].addr);
    assign replay_clash[i] = owner_vec[i] && (trk_idx_t'(i) != replay_i.idx) &&
                             (rec_q[i].addr == rec_q[replay_i.idx].addr);
    assign ahead_live[i]   = live_vec[i] && ctl_q[i].succ_valid && (ctl_q[i].succ == op_o.idx);
    assign alloc_line_live[i]   = live_vec[i] && (rec_q[i].addr == alloc_i.addr);
    assign alloc_line_rdcurr[i] = rdcurr_vec[i] && (rec_q[i].addr == alloc_i.addr);
    assign issue_line_rdcurr[i] = rdcurr_vec[i] && (trk_idx_t'(i) != issue_idx) &&
                                  (rec_q[i].addr == rec_q[issue_idx].addr);
  end
`endif

  `HWD_ASSERT(a_trk_complete_once, op_fire |-> live_vec[op_o.idx] && !completed_q[op_o.idx],
              clk_i, rst_ni)
  `HWD_ASSERT(a_trk_free_not_live, free_valid_o |-> !live_vec[free_idx_o], clk_i, rst_ni)
  `HWD_ASSERT(a_trk_one_owner_go, go_evt.valid &&
              trk_installs(rec_q[go_evt.idx].has_way, rec_q[go_evt.idx].opcode) |->
              go_clash == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_one_owner_replay, replay_valid_i && (replay_i.outcome == ReplayOwned) |->
              replay_clash == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_chain_order, op_fire |-> (ctl_q[op_o.idx].state != TrkChained) &&
              (ahead_live == '0), clk_i, rst_ni)

  // RdCurr without a way ahead of the rest of its line
  `HWD_ASSERT(a_trk_rdcurr_first, alloc_valid_i && !alloc_i.chained && !alloc_i.has_way &&
              (alloc_i.opcode == D2hRdCurr) |-> alloc_line_live == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_rdcurr_held, alloc_valid_i && (alloc_line_rdcurr != '0) |->
              alloc_i.has_way && (alloc_i.chained ||
              (alloc_i.rdcurr_wait && alloc_line_rdcurr[alloc_i.rdcurr_idx])), clk_i, rst_ni)
  `HWD_ASSERT(a_trk_rdcurr_named, alloc_valid_i && alloc_i.rdcurr_wait |->
              alloc_line_rdcurr[alloc_i.rdcurr_idx], clk_i, rst_ni)
  `HWD_ASSERT(a_trk_rdcurr_sent_alone, issue_fire |-> issue_line_rdcurr == '0, clk_i, rst_ni)
  `HWD_COVER(c_trk_rdcurr_hit, rdcurr_hit_q, clk_i, rst_ni)
  `HWD_COVER(c_trk_rdcurr_held, alloc_valid_i && alloc_i.rdcurr_wait, clk_i, rst_ni)

endmodule

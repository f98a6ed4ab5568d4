// =============================================================================
// hwd_trk_slice_tb.sv : tracker slice unit testbench
// =============================================================================

module hwd_trk_slice_tb;
  import hwd_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Bank = 2;
  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned IdleLimit = 3000;
  localparam int unsigned T2Distance = 2;
  localparam int unsigned UnparkedLines = 4;
  localparam int unsigned PickSettle = 4;
  localparam int unsigned PortUrgentTurn = NumBanks;

  typedef enum int {
    PlanIssue,
    PlanOwned,
    PlanHit
  } plan_e;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                              clk;
  logic                                              rst_n;
  logic                                              free_valid;
  trk_idx_t                                          free_idx;
  logic                                              alloc_valid;
  trk_alloc_t                                        alloc;
  logic                                              op_valid;
  logic                                              op_ready;
  trk_op_t                                           op;
  logic                                              replay_valid;
  trk_replay_t                                       replay;
  trk_idx_t                                          query_idx;
  trk_status_t                                       status;
  logic                                              park_valid;
  trk_park_t                                         park;
  line_addr_t                                        probe_addr;
  logic                                              probe_hit;
  trk_idx_t                                          probe_idx;
  logic                                              dpark_valid;
  trk_park_t                                         dpark;
  line_addr_t                                        rdcurr_addr;
  logic                                              rdcurr_hit;
  trk_idx_t                                          rdcurr_idx;
  logic                                              retire_valid;
  trk_idx_t                                          retire_idx;
  logic                                              req_valid;
  logic                                              req_ready;
  d2h_req_t                                          req;
  logic                                              rsp_valid;
  logic                                              rsp_ready;
  h2d_rsp_t                                          rsp;
  logic         [NumDataLanes-1:0]                   data_valid;
  logic         [NumDataLanes-1:0]                   data_ready;
  h2d_data_t    [NumDataLanes-1:0]                   data;
  logic         [NumDataLanes-1:0]                   fill_valid;
  logic         [NumDataLanes-1:0]                   fill_ready;
  fill_half_t   [NumDataLanes-1:0]                   fill;
  logic         [NumDataLanes-1:0]                   fill_done_valid;
  fill_done_t   [NumDataLanes-1:0]                   fill_done;
  logic                                              commit_loaded;
  commit_idx_t                                       commit_loaded_idx;
  logic         [NumDataLanes-1:0]                   rb_valid;
  rb_fill_t     [NumDataLanes-1:0]                   rb;
  logic         [    NumPorts-1:0][NumDataLanes-1:0] rb_ready;
  logic         [    NumPorts-1:0]                   resend_valid;
  resend_req_t                                       resend;
  logic         [    NumPorts-1:0]                   resend_ready;
  logic                                              vb_release_valid;
  vic_idx_t                                          vb_release_idx;
  flush_range_t                                      flush;
  logic                                              inrange;
  logic         [       TrkIdxW:0]                   live_count;
  err_evt_t     [ ErrPerSlice-1:0]                   err;

  hwd_trk_slice #(
      .BankId(Bank)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .free_valid_o        (free_valid),
      .free_idx_o          (free_idx),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .op_valid_o          (op_valid),
      .op_ready_i          (op_ready),
      .op_o                (op),
      .replay_valid_i      (replay_valid),
      .replay_i            (replay),
      .query_idx_i         (query_idx),
      .status_o            (status),
      .park_valid_i        (park_valid),
      .park_i              (park),
      .probe_addr_i        (probe_addr),
      .probe_hit_o         (probe_hit),
      .probe_idx_o         (probe_idx),
      .dpark_valid_i       (dpark_valid),
      .dpark_i             (dpark),
      .rdcurr_addr_i       (rdcurr_addr),
      .rdcurr_hit_o        (rdcurr_hit),
      .rdcurr_idx_o        (rdcurr_idx),
      .retire_valid_i      (retire_valid),
      .retire_idx_i        (retire_idx),
      .d2h_req_valid_o     (req_valid),
      .d2h_req_ready_i     (req_ready),
      .d2h_req_o           (req),
      .h2d_rsp_valid_i     (rsp_valid),
      .h2d_rsp_ready_o     (rsp_ready),
      .h2d_rsp_i           (rsp),
      .h2d_data_valid_i    (data_valid),
      .h2d_data_ready_o    (data_ready),
      .h2d_data_i          (data),
      .fill_valid_o        (fill_valid),
      .fill_ready_i        (fill_ready),
      .fill_o              (fill),
      .fill_done_valid_i   (fill_done_valid),
      .fill_done_i         (fill_done),
      .commit_loaded_i     (commit_loaded),
      .commit_loaded_idx_i (commit_loaded_idx),
      .rb_fill_valid_o     (rb_valid),
      .rb_fill_o           (rb),
      .rb_fill_ready_i     (rb_ready),
      .resend_valid_o      (resend_valid),
      .resend_o            (resend),
      .resend_ready_i      (resend_ready),
      .vb_release_valid_i  (vb_release_valid),
      .vb_release_idx_i    (vb_release_idx),
      .flush_i             (flush),
      .inrange_live_o      (inrange),
      .live_count_o        (live_count),
      .err_o               (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Tracker model
  // ===========================================================================

  typedef struct {
    bit          live;
    trk_alloc_t  a;
    d2h_req_op_e opcode;
    bit          vb_waiting;
    bit          rdcurr_waiting;
    bit          chain_waiting;
    bit          may_issue;
    bit          issued;
    bit          got_go;
    mesi_e       go_state;
    bit          go_err;
    bit [1:0]    recv;
    bit [1:0]    fill_taken;
    bit [1:0]    written;
    bit [1:0]    rb_taken;
    half_t       half_data[2];
    bit          owned_replay;
    bit          parked;
    longint      park_cycle;
    snp_slot_t   snp_slot;
    h2d_req_op_e snp_op;
    bit          resend_seen;
    bit          resend_taken;
    int          commit_line;
    bit          committed;
    bit          woken;
    bit          op_taken;
    int          succ;
    plan_e       plan;
    d2h_req_op_e plan_opcode;
  } trk_model_t;

  trk_model_t  model            [  TrkPerBank];

  // ===========================================================================
  // Test bookkeeping
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  int          errors;
  longint      cycle;
  longint      last_progress;
  longint      released_at;

  int          req_ready_pct;
  int          fill_ready_pct;
  int          rb_ready_pct;
  int          resend_ready_pct;
  int          op_ready_pct;
  int          fill_done_max;
  int          commit_delay_max;
  bit          op_hold;
  bit          resend_hold;
  bit          fill_done_hold;
  bit          commit_hold;
  bit          port_busy;
  bit          trace_resend;
  int          port_urgent_cycles;
  bit          verbose;

  h2d_rsp_t    rsp_queue        [           $];
  h2d_data_t   data_queue       [NumDataLanes] [$];

  typedef struct {
    err_class_e cls;
    int         src;
    cqid_t      cqid;
  } err_expect_t;

  err_expect_t err_expected[$];
  int          err_seen;

  typedef struct {
    longint   due;
    trk_idx_t trk;
    logic     half;
  } fill_pending_t;

  fill_pending_t fill_pending[$];

  typedef struct {
    longint  due;
    trk_op_t op;
  } t2_pending_t;

  t2_pending_t                t2_pending         [         $];

  typedef struct {
    longint      due;
    int          trk;
    commit_idx_t line;
  } commit_pending_t;

  commit_pending_t            commit_due         [         $];
  int                         commit_owner       [CommitDepth];

  int                         issue_count        [TrkPerBank];
  trk_op_t                    op_log             [         $];
  int                         resend_log         [         $];
  int                         retire_log         [         $];
  int                         parked_answers;

  // D2H issue order
  int                         issue_log          [         $];
  longint                     ready_since        [TrkPerBank];
  bit          [TrkPerBank-1:0] passed_by        [TrkPerBank];
  bit                         turn_failed        [TrkPerBank];
  longint                     req_offer_start;
  int                         fair_checks;
  int                         worst_wait;
  bit                         auto_answer;

  bit                         alloc_req;
  int                         alloc_done_idx;
  bit                         release_with_alloc;
  trk_alloc_t                 alloc_next;
  bit                         release_req;
  vic_idx_t                   release_next;
  bit                         park_req;
  trk_park_t                  park_next;
  bit                         dpark_req;
  trk_park_t                  dpark_next;
  bit                         probe_override;
  line_addr_t                 probe_next;
  bit                         eligible_q         [TrkPerBank];
  int                         probe_hits;
  bit                         query_override;
  bit                         rdcurr_override;
  line_addr_t                 rdcurr_next;
  bit                         rdcurr_expect_q;
  trk_idx_t                   rdcurr_expect_idx_q;
  int                         rdcurr_hits;
  trk_idx_t                   query_next;

  logic                       op_valid_q;
  trk_op_t                    op_q;
  logic                       op_ready_q;
  logic                       req_valid_q;
  d2h_req_t                   req_q;
  logic                       req_ready_q;
  logic        [NumPorts-1:0] resend_valid_q;
  resend_req_t                resend_q;
  logic        [NumPorts-1:0] resend_ready_q;

  // resend offers and the parked trackers waiting behind them
  bit                         resend_cause;
  bit                         waiter_prev;

  typedef struct {
    longint      cycle;
    int          port;
    resend_req_t r;
    bit          taken;
  } resend_trace_t;

  resend_trace_t              resend_trace       [         $];

  // offered ops, and ops displaced by an urgent completion
  typedef struct {
    longint  cycle;
    trk_op_t op;
    bit      taken;
  } op_trace_t;

  bit                         trace_op;

  // stage A model of the displaced completion test
  bit                         arb_model;
  bit                         arb_seen_urgent;
  int                         arb_starve;
  int                         arb_tags_left;
  int                         arb_snoops_used;
  int                         arb_stalls_used;
  longint                     arb_last_stall;
  op_trace_t                  op_trace           [         $];
  int                         displaced;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic cqid_t cqid_of(int idx);
    return cqid_t'((Bank << TrkIdxW) | idx);
  endfunction

  function automatic int live_total();
    int n = 0;
    for (int i = 0; i < TrkPerBank; i++) if (model[i].live) n++;
    return n;
  endfunction

  function automatic int halves_expected(d2h_req_op_e opcode);
    return (opcode == D2hRdOwnNoData) ? 0 : 2;
  endfunction

  function automatic bit go_legal(d2h_req_op_e opcode, mesi_e state);
    case (opcode)
      D2hRdShared:    return state inside {MesiS, MesiI};
      D2hRdOwn:       return state inside {MesiE, MesiM, MesiI};
      D2hRdOwnNoData: return state inside {MesiE, MesiI};
      default:        return 1'b0;
    endcase
  endfunction

  // every expected half is in the macro, or with the port for RdCurr
  function automatic bit halves_done(int i);
    if (halves_expected(model[i].opcode) == 0) return 1'b1;
    if (installs(i)) return &model[i].written;
    return &model[i].rb_taken;
  endfunction

  // a write ended by GO-I or an illegal GO writes nothing and needs no line
  function automatic bit resend_due(int i);
    if (!model[i].live || !model[i].a.write) return 1'b0;
    if (model[i].owned_replay) return 1'b1;
    // a tracker with a parked snoop asks once every half has arrived
    if (model[i].parked && model[i].got_go && !model[i].go_err && &model[i].recv) return 1'b1;
    return model[i].got_go && !model[i].go_err && halves_done(i);
  endfunction

  function automatic bit complete_due(int i);
    trk_model_t m = model[i];
    if (!m.live || m.op_taken || m.chain_waiting) return 1'b0;
    if (m.owned_replay) return m.committed;
    if (!m.issued) return 1'b0;
    if (m.opcode != D2hRdCurr && !m.got_go) return 1'b0;
    if (!halves_done(i)) return 1'b0;
    if (m.a.write && !m.go_err && !m.committed) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int chain_tail(int head);
    int t = head;
    while (model[t].succ >= 0) t = model[t].succ;
    return t;
  endfunction

  // a resend holds its commit buffer line until the tracker retires
  function automatic int outstanding_resends();
    int n = 0;
    for (int k = 0; k < CommitDepth; k++) if (commit_owner[k] >= 0) n++;
    return n;
  endfunction

  function automatic bit installs(int i);
    return model[i].a.has_way && model[i].opcode != D2hRdCurr;
  endfunction

  function automatic bit flush_covers(line_addr_t addr);
    return flush.active && (flush.all || (addr >= flush.base && addr <= flush.limit));
  endfunction

  function automatic void expect_err(err_class_e cls, int src, cqid_t cqid);
    err_expect_t e;
    e.cls  = cls;
    e.src  = src;
    e.cqid = cqid;
    err_expected.push_back(e);
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  // Inputs change at the falling edge, outputs are sampled one time unit later
  // so that combinational ready and status paths have settled.
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      apply_transfers();
    end
    drive_inputs();
    #1;
    sample_outputs();
  end

  task automatic drive_inputs();
    // pipeline side pulses
    alloc_valid       = 1'b0;
    alloc             = '0;
    replay_valid      = 1'b0;
    replay            = '0;
    retire_valid      = 1'b0;
    retire_idx        = '0;
    park_valid        = 1'b0;
    park              = '0;
    dpark_valid       = 1'b0;
    dpark             = '0;
    vb_release_valid  = 1'b0;
    vb_release_idx    = '0;
    fill_done_valid   = '0;
    fill_done         = '0;
    commit_loaded     = 1'b0;
    commit_loaded_idx = '0;
    query_idx         = query_override ? query_next : trk_idx_t'($urandom_range(TrkPerBank - 1));

    if (!rst_n) begin
      rsp_valid  = 1'b0;
      data_valid = '0;
      return;
    end

    // The pipeline allocates exactly the index offered in this cycle. An
    // allocation is a T2 event, so it waits while an op is at T2.
    if (alloc_req && free_valid && !(t2_pending.size() > 0 && t2_pending[0].due <= cycle)) begin
      alloc_valid    = 1'b1;
      alloc          = alloc_next;
      alloc.idx      = free_idx;
      alloc_done_idx = free_idx;
      alloc_req      = 1'b0;
      if (release_with_alloc) begin
        vb_release_valid   = 1'b1;
        vb_release_idx     = alloc.vb_idx;
        release_with_alloc = 1'b0;
      end
    end
    if (release_req) begin
      vb_release_valid = 1'b1;
      vb_release_idx   = release_next;
      release_req      = 1'b0;
    end
    if (park_req) begin
      park_valid = 1'b1;
      park       = park_next;
      park_req   = 1'b0;
    end
    if (dpark_req) begin
      dpark_valid = 1'b1;
      dpark       = dpark_next;
      dpark_req   = 1'b0;
    end

    // snoop address compare, mostly on the line of a live tracker
    probe_addr = pick_addr($urandom_range(255));
    if (probe_override) probe_addr = probe_next;
    else if (chance(60)) begin
      int t = $urandom_range(TrkPerBank - 1);
      if (model[t].live) probe_addr = model[t].a.addr;
    end

    // RdCurr lookup of the T1 op, mostly on the line of a live tracker
    rdcurr_addr = pick_addr($urandom_range(255));
    if (rdcurr_override) rdcurr_addr = rdcurr_next;
    else if (chance(60)) begin
      int t = $urandom_range(TrkPerBank - 1);
      if (model[t].live) rdcurr_addr = model[t].a.addr;
    end

    // T2 of accepted ops
    if (t2_pending.size() > 0 && t2_pending[0].due <= cycle) begin
      t2_pending_t t = t2_pending.pop_front();
      drive_t2(t.op);
    end

    // data array
    for (int l = 0; l < NumDataLanes; l++) begin
      if (!fill_done_hold && fill_pending.size() > 0 && fill_pending[0].due <= cycle) begin
        fill_pending_t f = fill_pending.pop_front();
        fill_done_valid[l] = 1'b1;
        fill_done[l].trk = f.trk;
        fill_done[l].half = f.half;
        model[f.trk].written[f.half] = 1'b1;
      end
    end
    // one commit line loaded per cycle, the earliest due first
    if (!commit_hold && commit_due.size() > 0 && commit_due[0].due <= cycle) begin
      commit_pending_t c = commit_due.pop_front();
      commit_loaded     = 1'b1;
      commit_loaded_idx = c.line;
      if (c.trk >= 0) model[c.trk].committed = 1'b1;
    end

    // host messages, held until taken
    rsp_valid = (rsp_queue.size() > 0);
    rsp       = rsp_valid ? rsp_queue[0] : '0;
    for (int l = 0; l < NumDataLanes; l++) begin
      data_valid[l] = (data_queue[l].size() > 0);
      data[l]       = data_valid[l] ? data_queue[l][0] : '0;
    end

    // consumer readiness
    req_ready = chance(req_ready_pct);
    op_ready  = !op_hold && chance(op_ready_pct);
    if (arb_model) op_ready = arb_model_ready();
    for (int l = 0; l < NumDataLanes; l++) begin
      fill_ready[l] = chance(fill_ready_pct);
      for (int p = 0; p < NumPorts; p++) rb_ready[p][l] = chance(rb_ready_pct);
    end
    for (int p = 0; p < NumPorts; p++) resend_ready[p] = !resend_hold && chance(resend_ready_pct);

    // A port kept busy by other banks' urgent resends takes none of this
    // bank's plain requests, and an urgent one only in its last round robin
    // turn.
    if (port_busy) begin
      resend_ready = '0;
      if (|resend_valid && resend.urgent) begin
        port_urgent_cycles++;
        if (port_urgent_cycles == PortUrgentTurn) begin
          resend_ready       = resend_valid;
          port_urgent_cycles = 0;
        end
      end else begin
        port_urgent_cycles = 0;
      end
    end
  endtask

  // T2 actions of the pipeline for an op granted two cycles earlier
  task automatic drive_t2(trk_op_t o);
    int i = o.idx;
    if (o.kind == TrkOpComplete) begin
      query_idx = o.idx;
      retire_valid = 1'b1;
      retire_idx = o.idx;
    end else begin
      case (model[i].plan)
        PlanHit: begin
          retire_valid = 1'b1;
          retire_idx   = o.idx;
        end
        PlanOwned: begin
          replay_valid   = 1'b1;
          replay.idx     = o.idx;
          replay.outcome = ReplayOwned;
          replay.opcode  = model[i].opcode;
        end
        default: begin
          replay_valid   = 1'b1;
          replay.idx     = o.idx;
          replay.outcome = ReplayIssue;
          replay.opcode  = model[i].plan_opcode;
        end
      endcase
    end
  endtask

  // ===========================================================================
  // Output checks, sampled before the rising edge
  // ===========================================================================

  bit                             fire_alloc;
  trk_alloc_t                     fire_alloc_v;
  bit                             fire_release;
  vic_idx_t                       fire_release_v;
  bit                             fire_park;
  trk_park_t                      fire_park_v;
  bit                             fire_dpark;
  trk_park_t                      fire_dpark_v;
  bit                             fire_retire;
  trk_idx_t                       fire_retire_v;
  bit                             fire_replay;
  trk_replay_t                    fire_replay_v;
  bit                             status_check;
  trk_status_t                    status_v;
  trk_idx_t                       status_idx;
  bit                             fire_req;
  d2h_req_t                       fire_req_v;
  bit                             fire_rsp;
  h2d_rsp_t                       fire_rsp_v;
  bit          [NumDataLanes-1:0] fire_data;
  h2d_data_t                      fire_data_v      [NumDataLanes];
  bit          [NumDataLanes-1:0] fire_fill;
  fill_half_t                     fire_fill_v      [NumDataLanes];
  bit          [NumDataLanes-1:0] fire_rb;
  rb_fill_t                       fire_rb_v        [NumDataLanes];
  bit                             fire_resend;
  int                             fire_resend_port;
  resend_req_t                    fire_resend_v;
  bit                             fire_op;
  trk_op_t                        fire_op_v;
  bit                             fire_commit;

  task automatic sample_outputs();
    fire_alloc   = 0;
    fire_release = 0;
    fire_park    = 0;
    fire_dpark   = 0;
    fire_retire  = 0;
    fire_replay  = 0;
    status_check = 0;
    fire_req     = 0;
    fire_rsp     = 0;
    fire_data    = '0;
    fire_fill    = '0;
    fire_rb      = '0;
    fire_resend  = 0;
    fire_op      = 0;
    fire_commit  = 0;
    if (!rst_n) begin
      released_at     = cycle;
      op_valid_q      = 1'b0;
      req_valid_q     = 1'b0;
      resend_valid_q  = '0;
      resend_cause    = 1'b0;
      waiter_prev     = 1'b0;
      flush_q         = 1'b0;
      idle_age        = FlushHold;
      rdcurr_expect_q = 1'b0;
      if (op_valid || req_valid || |resend_valid || |fill_valid || |rb_valid)
        fail("valid output high while in reset");
      return;
    end

    if (verbose && (alloc_valid || retire_valid || replay_valid || op_valid))
      $display(
          "[%0d] t=%0t alloc %0d/%0d free %0d/%0d retire %0d/%0d op %0d/%0d",
          cycle,
          $time,
          alloc_valid,
          alloc.idx,
          free_valid,
          free_idx,
          retire_valid,
          retire_idx,
          op_valid,
          op.idx
      );

    fire_alloc     = alloc_valid;
    fire_alloc_v   = alloc;
    fire_release   = vb_release_valid;
    fire_release_v = vb_release_idx;
    fire_park      = park_valid;
    fire_park_v    = park;
    fire_dpark     = dpark_valid;
    fire_dpark_v   = dpark;
    fire_retire    = retire_valid;
    fire_retire_v  = retire_idx;
    fire_replay    = replay_valid;
    fire_replay_v  = replay;
    fire_commit    = commit_loaded;

    // status lookup of a retiring completion
    if (retire_valid && model[retire_idx].op_taken) begin
      status_check = 1;
      status_v     = status;
      status_idx   = query_idx;
    end

    // handshake stability
    if (op_valid_q && !op_ready_q) begin
      trk_op_t held = op_q;
      trk_op_t now = op;
      held.urgent = 1'b0;
      now.urgent  = 1'b0;
      if (!op_valid) fail("op_valid dropped before op_ready");
      else if (held != now) begin
        if (op_q.urgent || !op.urgent || op.kind != TrkOpComplete || op.idx == op_q.idx)
          fail($sformatf("op for tracker %0d changed before op_ready to kind %0d urgent %0d %s %0d",
                         op_q.idx, op.kind, op.urgent, "for tracker", op.idx));
        else displaced++;
      end else if (op_q.urgent && !op.urgent) fail("op_o urgent fell before op_ready");
    end
    if (req_valid_q && !req_ready_q && (!req_valid || req != req_q))
      fail("d2h_req dropped or changed before ready");
    if (req_valid && !(req_valid_q && !req_ready_q)) req_offer_start = cycle;
    for (int p = 0; p < NumPorts; p++) begin
      if (resend_valid_q[p] && !resend_ready_q[p]) begin
        resend_req_t held = resend_q;
        resend_req_t now = resend;
        held.urgent = 1'b0;
        now.urgent  = 1'b0;
        if (!resend_valid[p] || held != now)
          fail($sformatf("resend to port %0d dropped or changed before ready", p));
        else if (resend_q.urgent && !resend.urgent)
          fail($sformatf("resend to port %0d lost urgent before ready", p));
      end
    end
    if ($countones(resend_valid) > 1) fail("resend_valid_o names more than one port");

    // free index offered
    if (free_valid && model[free_idx].live)
      fail($sformatf("free_idx_o %0d names a live tracker", free_idx));
    // the free index may need one cycle after reset to become valid
    if (!free_valid && live_total() < TrkPerBank - 1 && cycle > released_at + 2 && !fire_alloc)
      fail($sformatf("free_valid_o low with %0d live trackers", live_total()));

    // transfers at the coming edge
    fire_req   = req_valid && req_ready;
    fire_req_v = req;
    fire_rsp   = rsp_valid && rsp_ready;
    fire_rsp_v = rsp;
    for (int l = 0; l < NumDataLanes; l++) begin
      fire_data[l]   = data_valid[l] && data_ready[l];
      fire_data_v[l] = data[l];
      fire_fill[l]   = fill_valid[l] && fill_ready[l];
      fire_fill_v[l] = fill[l];
      fire_rb[l]     = rb_valid[l] && rb_ready[rb[l].port][l];
      fire_rb_v[l]   = rb[l];
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (resend_valid[p] && resend_ready[p]) begin
        fire_resend      = 1;
        fire_resend_port = p;
        fire_resend_v    = resend;
      end
    end
    fire_op   = op_valid && op_ready;
    fire_op_v = op;
    if (trace_op && op_valid) begin
      op_trace_t e;
      e.cycle = cycle;
      e.op    = op;
      e.taken = op_ready;
      op_trace.push_back(e);
    end

    // A request may be urgent when a tracker with a parked snoop waited
    // behind it in an earlier cycle of its offer or in the cycle it was
    // loaded.
    if (|resend_valid && !(|(resend_valid_q & ~resend_ready_q))) resend_cause = waiter_prev;
    for (int p = 0; p < NumPorts; p++) begin
      if (resend_valid[p]) begin
        resend_trace_t e;
        check_resend_offer(p, resend);
        if (!trace_resend) continue;
        e.cycle = cycle;
        e.port  = p;
        e.r     = resend;
        e.taken = resend_ready[p];
        resend_trace.push_back(e);
      end
    end
    waiter_prev = parked_waiter();
    if (|resend_valid) resend_cause |= waiter_prev;

    if (op_valid) check_op_offer(op);
    check_inrange();
    check_probe();
    check_rdcurr();

    // error outputs
    for (int k = 0; k < ErrPerSlice; k++) if (err[k].valid) check_err(k, err[k]);

    op_valid_q     = op_valid;
    op_q           = op;
    op_ready_q     = op_ready;
    req_valid_q    = req_valid;
    req_q          = req;
    req_ready_q    = req_ready;
    resend_valid_q = resend_valid;
    resend_q       = resend;
    resend_ready_q = resend_ready;
  endtask

  function automatic void check_op_offer(trk_op_t o);
    trk_model_t m = model[o.idx];
    string      who = $sformatf("op for tracker %0d", o.idx);
    bit         urgent_exp;
    if (!m.live) begin
      fail({who, " offered while free"});
      return;
    end
    if (o.kind == TrkOpComplete) begin
      if (!complete_due(o.idx)) begin
        fail($sformatf(
             "%s: completion offered early (go %0d halves %b/%b rb %b commit %0d)",
             who,
             m.got_go,
             m.written,
             m.recv,
             m.rb_taken,
             m.committed
             ));
        return;
      end
      if (o.opcode != m.opcode)
        fail($sformatf("%s: opcode %0d, expected %0d", who, o.opcode, m.opcode));
      if (!m.owned_replay && m.opcode != D2hRdCurr) begin
        if (o.go_err != m.go_err)
          fail($sformatf("%s: go_err %0d, expected %0d", who, o.go_err, m.go_err));
        if (!m.go_err && o.go_state != m.go_state)
          fail($sformatf("%s: go_state %0d, expected %0d", who, o.go_state, m.go_state));
      end
      if (m.committed && o.commit_idx != commit_idx_t'(m.commit_line))
        fail($sformatf("%s: commit_idx %0d, expected line %0d", who, o.commit_idx, m.commit_line));

      if (o.owned_replay != m.owned_replay)
        fail($sformatf("%s: owned_replay %0d, expected %0d", who, o.owned_replay, m.owned_replay));
      // An op already offered when the park shows in the table is raised in
      // the next cycle.
      urgent_exp = m.parked;
      if (o.urgent != urgent_exp && !(m.parked && !o.urgent && cycle == m.park_cycle))
        fail($sformatf("%s: urgent %0d, expected %0d", who, o.urgent, urgent_exp));
    end else begin
      if (!m.woken || m.op_taken) fail({who, ": replay offered for a tracker that was not woken"});
    end
    if (o.addr != m.a.addr || o.has_way != m.a.has_way || o.write != m.a.write ||
        o.full != m.a.full || o.port != m.a.port || o.buf_idx != m.a.buf_idx ||
        (m.a.has_way && o.way != m.a.way))
      fail({who, ": record fields differ from the allocation"});
  endfunction

  function automatic void check_resend_offer(int p, resend_req_t r);
    int hit = -1;
    int owner = commit_owner[r.commit_idx];
    for (int i = 0; i < TrkPerBank; i++)
    if (model[i].live && model[i].a.write && model[i].a.port == p &&
        model[i].a.buf_idx == r.buf_idx)
      hit = i;
    if (hit < 0) begin
      fail($sformatf("resend for port %0d line %0d names no live write tracker", p, r.buf_idx));
      return;
    end
    if (model[hit].got_go && model[hit].go_err)
      fail($sformatf("resend for tracker %0d that got GO-I or an illegal GO", hit));
    else if (!resend_due(hit))
      fail($sformatf("resend for tracker %0d before GO and its halves were written", hit));
    if (model[hit].resend_taken)
      fail($sformatf("second resend for tracker %0d", hit));

    // the named commit line is free, or its holder retires in this cycle
    if (owner >= 0 && owner != hit && !(retire_valid && retire_idx == trk_idx_t'(owner)))
      fail($sformatf("resend for tracker %0d names commit line %0d held by tracker %0d", hit,
                     r.commit_idx, owner));
    if (r.urgent && !model[hit].parked && !resend_cause)
      fail($sformatf("urgent resend for tracker %0d, no parked snoop on it or waiting behind it",
                     hit));
    if (!model[hit].resend_seen) begin
      if (outstanding_resends() >= CommitDepth && owner < 0)
        fail($sformatf("resend for tracker %0d while %0d resends hold the commit buffer", hit,
                       outstanding_resends()));
      if (!model[hit].parked && unparked_lines() >= UnparkedLines)
        fail($sformatf("resend for tracker %0d while unparked trackers hold %0d lines", hit,
                       unparked_lines()));
      if (model[hit].parked && !r.urgent && cycle > model[hit].park_cycle + 1)
        fail($sformatf("resend for tracker %0d with a parked snoop not urgent", hit));
      model[hit].resend_seen = 1'b1;
    end
  endfunction

  // a tracker with a parked snoop due for its resend and not yet offered one
  function automatic bit parked_waiter();
    for (int i = 0; i < TrkPerBank; i++)
      if (model[i].live && model[i].parked && resend_due(i) && !model[i].resend_seen) return 1'b1;
    return 1'b0;
  endfunction

  // lines held by trackers without a parked snoop, leaving out a holder that
  // retires in this cycle
  function automatic int unparked_lines();
    int n = 0;
    for (int k = 0; k < CommitDepth; k++) begin
      int t = commit_owner[k];
      if (t >= 0 && !model[t].parked && !(retire_valid && retire_idx == trk_idx_t'(t))) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // D2H issue order
  // ===========================================================================

  // Trackers issue round robin by index, so a tracker that waits ready sees
  // every other index issue at most once before its own turn. An offer may
  // be picked from readiness up to PickSettle cycles old, so only offers
  // that start later than that count against a waiting tracker.
  function automatic void check_issue_turn(int idx);
    for (int t = 0; t < TrkPerBank; t++) begin
      if (t == idx || ready_since[t] < 0 || req_offer_start < ready_since[t] + PickSettle) continue;
      fair_checks++;
      if (passed_by[t][idx] && !turn_failed[t]) begin
        fail($sformatf("tracker %0d issued twice while tracker %0d waited ready since cycle %0d",
                       idx, t, ready_since[t]));
        turn_failed[t] = 1'b1;
      end
      passed_by[t][idx] = 1'b1;
      if ($countones(passed_by[t]) > worst_wait) worst_wait = $countones(passed_by[t]);
    end
  endfunction

  function automatic void track_ready();
    for (int i = 0; i < TrkPerBank; i++) begin
      bit ready = model[i].live && model[i].may_issue && !model[i].issued;
      if (!ready) ready_since[i] = -1;
      else if (ready_since[i] < 0) begin
        ready_since[i] = cycle;
        passed_by[i]   = '0;
        turn_failed[i] = 1'b0;
      end
    end
  endfunction

  // ===========================================================================
  // Flush range flag
  // ===========================================================================

  // The flag must be high while a live tracker will install a line in range,
  // from the cycle after its allocation. It may also be high for the first 64
  // cycles of a flush, for 2 cycles after the last such tracker retires, and
  // in the first cycle after the flush ends.
  localparam int unsigned FlushHold = 64;
  localparam int unsigned RetireGrace = 2;

  bit     flush_q;
  longint flush_age;
  longint idle_age;
  longint last_may_cycle;
  int     flag_high_checks;
  int     flag_low_checks;

  function automatic void check_inrange();
    bit must = 0;
    bit may = 0;
    int who = -1;
    if (flush.active) begin
      flush_age = flush_q ? flush_age + 1 : 0;
      idle_age  = 0;
    end else begin
      idle_age = flush_q ? 0 : idle_age + 1;
    end
    flush_q = flush.active;

    for (int i = 0; i < TrkPerBank; i++) begin
      if (model[i].live && installs(i) && flush_covers(model[i].a.addr)) begin
        may = 1;
        // a tracker ended by GO-I installs nothing and need not count
        if (!(model[i].got_go && model[i].go_err)) begin
          must = 1;
          who  = i;
        end
      end
    end
    if (may) last_may_cycle = cycle;

    if (!flush.active) begin
      if (inrange && idle_age >= 1) fail("inrange_live_o high after the flush ended");
      return;
    end
    if (must && flush_age >= 1) begin
      flag_high_checks++;
      if (!inrange)
        fail($sformatf("inrange_live_o low with tracker %0d live in range (flush cycle %0d)", who,
                       flush_age));
    end else if (flush_age > FlushHold && cycle - last_may_cycle > RetireGrace) begin
      flag_low_checks++;
      if (inrange)
        fail($sformatf("inrange_live_o high with no tracker in range (flush cycle %0d)",
                       flush_age));
    end
  endfunction

  function automatic void record_park(trk_park_t k);
    int i = k.idx;
    if (!model[i].live || model[i].parked)
      fail($sformatf("testbench parked on tracker %0d that is free or parked", i));
    model[i].parked     = 1'b1;
    model[i].park_cycle = cycle;
    model[i].snp_slot   = k.slot;
    model[i].snp_op     = k.opcode;
  endfunction

  // ===========================================================================
  // Snoop address compare
  // ===========================================================================

  // A hit names a tracker of the line that owns it, installs, has no snoop
  // parked and no op between A and T2. A tracker ended by GO-I and an owned
  // replay may go either way. A tracker that has been eligible for a cycle
  // must be found, unless its op is granted or a snoop parks on it in this
  // cycle.
  function automatic bit probe_may(int i);
    trk_model_t m = model[i];
    return m.live && m.a.addr == probe_addr && (m.got_go || m.owned_replay) && installs(i) &&
        !m.parked && !m.op_taken;
  endfunction

  function automatic bit probe_eligible(int i);
    trk_model_t m = model[i];
    return m.live && m.got_go && !m.go_err && installs(i) && !m.parked && !m.op_taken;
  endfunction

  // The lookup is registered, so it answers for the line and the table of
  // the previous cycle.
  function automatic void check_rdcurr();
    bit       expect_hit = 1'b0;
    trk_idx_t expect_idx = '0;
    if (rdcurr_hit !== rdcurr_expect_q)
      fail($sformatf("RdCurr lookup gave %0d, expected %0d", rdcurr_hit, rdcurr_expect_q));
    else if (rdcurr_expect_q && rdcurr_idx !== rdcurr_expect_idx_q)
      fail($sformatf("RdCurr lookup named tracker %0d, expected %0d", rdcurr_idx,
                     rdcurr_expect_idx_q));
    if (rdcurr_expect_q) rdcurr_hits++;
    for (int i = 0; i < TrkPerBank; i++)
    if (model[i].live && !model[i].a.has_way && model[i].opcode == D2hRdCurr &&
        model[i].a.addr == rdcurr_addr) begin
      if (expect_hit) fail($sformatf("two RdCurr trackers without a way on line %0h", rdcurr_addr));
      expect_hit = 1'b1;
      expect_idx = trk_idx_t'(i);
    end
    rdcurr_expect_q     = expect_hit;
    rdcurr_expect_idx_q = expect_idx;
  endfunction

  function automatic void check_probe();
    int must = -1;
    for (int i = 0; i < TrkPerBank; i++) begin
      bit e = probe_eligible(i);
      bit busy = (fire_op && fire_op_v.idx == trk_idx_t'(i)) ||
          (park_valid && park.idx == trk_idx_t'(i)) || (dpark_valid && dpark.idx == trk_idx_t'(i));
      if (e && eligible_q[i] && !busy && model[i].a.addr == probe_addr) must = i;
      eligible_q[i] = e;
    end
    if (probe_hit) begin
      if (!probe_may(probe_idx))
        fail($sformatf("probe of %h hit tracker %0d (live %0d go %0d replay %0d park %0d op %0d)",
                       probe_addr, probe_idx, model[probe_idx].live, model[probe_idx].got_go,
                       model[probe_idx].owned_replay, model[probe_idx].parked,
                       model[probe_idx].op_taken));
      else probe_hits++;
    end else if (must >= 0)
      fail($sformatf("probe of %h missed tracker %0d that owns the line", probe_addr, must));
  endfunction

  function automatic void check_err(int src, err_evt_t e);
    err_seen++;
    for (int j = 0; j < err_expected.size(); j++) begin
      if (err_expected[j].cls == e.cls && err_expected[j].src == src && err_expected[j].cqid == e.cqid) begin
        err_expected.delete(j);
        return;
      end
    end
    fail($sformatf("unexpected error class %0d on err_o[%0d] cqid %0d", e.cls, src, e.cqid));
  endfunction

  // ===========================================================================
  // Model updates at the rising edge
  // ===========================================================================

  task automatic apply_transfers();
    bit progress = 0;

    if (fire_alloc) begin
      trk_alloc_t a = fire_alloc_v;
      int         i = a.idx;
      trk_model_t m;
      if (model[i].live) fail($sformatf("allocation of live tracker %0d", i));
      m               = model[i];
      m.live          = 1'b1;
      m.a             = a;
      m.opcode        = a.opcode;
      m.vb_waiting    = a.vb_wait && !(fire_release && fire_release_v == a.vb_idx);
      m.rdcurr_waiting = a.rdcurr_wait;
      m.chain_waiting = a.chained;
      m.may_issue     = a.issue && !a.chained && !m.vb_waiting && !m.rdcurr_waiting;
      m.issued        = 0;
      m.got_go        = 0;
      m.go_err        = 0;
      m.recv          = '0;
      m.fill_taken    = '0;
      m.written       = '0;
      m.rb_taken      = '0;
      m.owned_replay  = 0;
      m.parked        = 0;
      m.snp_slot      = '0;
      m.snp_op        = SnpData;
      m.commit_line   = -1;
      m.resend_seen   = 0;
      m.resend_taken  = 0;
      m.committed     = 0;
      m.woken         = 0;
      m.op_taken      = 0;
      m.succ          = -1;
      m.plan          = PlanIssue;
      m.plan_opcode   = D2hRdShared;
      model[i]        = m;
      issue_count[i]  = 0;
      if (a.chained) model[chain_tail(a.head)].succ = i;
      progress = 1;
    end

    if (fire_release) begin
      for (int i = 0; i < TrkPerBank; i++) begin
        if (model[i].live && model[i].vb_waiting && model[i].a.vb_idx == fire_release_v &&
            !(fire_alloc && fire_alloc_v.idx == i)) begin
          model[i].vb_waiting = 1'b0;
          model[i].may_issue  = model[i].a.issue && !model[i].chain_waiting &&
                                !model[i].rdcurr_waiting;
        end
      end
    end

    if (fire_park) record_park(fire_park_v);
    if (fire_dpark) record_park(fire_dpark_v);

    if (fire_req) begin
      int i = fire_req_v.cqid[TrkIdxW-1:0];
      if (fire_req_v.cqid != cqid_of(i))
        fail($sformatf("D2H cqid %0d does not carry bank %0d", fire_req_v.cqid, Bank));
      else if (!model[i].live) fail($sformatf("D2H request for free tracker %0d", i));
      else if (!model[i].may_issue)
        fail($sformatf("D2H request for tracker %0d that may not issue", i));
      else if (model[i].issued) fail($sformatf("D2H request for tracker %0d sent twice", i));
      else begin
        if (fire_req_v.opcode != model[i].opcode)
          fail($sformatf(
               "D2H opcode %0d for tracker %0d, expected %0d", fire_req_v.opcode, i, model[i].opcode
               ));
        if (fire_req_v.addr != model[i].a.addr)
          fail($sformatf("D2H address wrong for tracker %0d", i));
        model[i].issued = 1'b1;
        if (auto_answer) answer_issue(i);
      end
      check_issue_turn(i);
      issue_log.push_back(i);
      issue_count[i]++;
      progress = 1;
    end

    if (fire_rsp) begin
      void'(rsp_queue.pop_front());
      take_go(fire_rsp_v);
      progress = 1;
    end

    for (int l = 0; l < NumDataLanes; l++) begin
      if (fire_data[l]) begin
        void'(data_queue[l].pop_front());
        take_half(l, fire_data_v[l]);
        progress = 1;
      end
    end

    for (int l = 0; l < NumDataLanes; l++) begin
      if (fire_fill[l]) begin
        fill_half_t f = fire_fill_v[l];
        trk_model_t m = model[f.trk];
        fill_pending_t p;
        half_t expect_data = m.recv[f.half] ? m.half_data[f.half] : presented_half(f.trk, f.half);
        if (!m.live || !m.a.has_way || !(m.recv[f.half] || presented(
                f.trk, f.half
            )) || m.fill_taken[f.half])
          fail($sformatf("fill for tracker %0d half %0d not expected", f.trk, f.half));
        else if (f.write != m.a.write)
          fail($sformatf("fill for tracker %0d half %0d write %0d, expected %0d", f.trk, f.half,
                         f.write, m.a.write));
        else if (f.data != expect_data)
          fail($sformatf("fill for tracker %0d half %0d has wrong data", f.trk, f.half));
        else if (!f.write && (f.set != addr_set(m.a.addr) || f.way != m.a.way))
          fail($sformatf("fill for tracker %0d half %0d has wrong set or way", f.trk, f.half));
        model[f.trk].fill_taken[f.half] = 1'b1;
        p.due = cycle + 1 + $urandom_range(fill_done_max);
        p.trk = f.trk;
        p.half = f.half;
        fill_pending.push_back(p);
        fill_pending.sort() with (item.due);
        progress = 1;
      end
      if (fire_rb[l]) begin
        rb_fill_t r = fire_rb_v[l];
        int       hit = -1;
        for (int i = 0; i < TrkPerBank; i++)
        if (model[i].live && !model[i].a.write && model[i].a.port == r.port && model[i].a.buf_idx == r.buf_idx)
          hit = i;
        if (hit < 0)
          fail($sformatf("read buffer half for port %0d line %0d names no read", r.port, r.buf_idx
               ));
        else if (!(model[hit].recv[r.half] || presented(
                hit, r.half
            )) || model[hit].rb_taken[r.half])
          fail($sformatf("read buffer half %0d of tracker %0d not expected", r.half, hit));
        else if (r.data != (model[hit].recv[r.half] ? model[hit].half_data[r.half] : presented_half(
                hit, r.half
            )))
          fail($sformatf("read buffer half %0d of tracker %0d has wrong data", r.half, hit));
        else model[hit].rb_taken[r.half] = 1'b1;
        progress = 1;
      end
    end

    if (fire_resend) begin
      commit_pending_t c;
      c.trk  = -1;
      c.line = fire_resend_v.commit_idx;
      for (int i = 0; i < TrkPerBank; i++) begin
        if (model[i].live && model[i].a.write && model[i].a.port == fire_resend_port &&
            model[i].a.buf_idx == fire_resend_v.buf_idx) begin
          model[i].resend_taken = 1'b1;
          model[i].commit_line  = fire_resend_v.commit_idx;
          resend_log.push_back(i);
          c.trk = i;
        end
      end
      commit_owner[c.line] = c.trk;
      c.due = cycle + 1 + $urandom_range(commit_delay_max);
      commit_due.push_back(c);
      commit_due.sort() with (item.due);
      progress = 1;
    end

    if (fire_op) begin
      t2_pending_t t;
      if (verbose)
        $display(
            "[%0d] op %0d kind %0d urgent %0d",
            cycle,
            fire_op_v.idx,
            fire_op_v.kind,
            fire_op_v.urgent
        );
      model[fire_op_v.idx].op_taken = 1'b1;
      op_log.push_back(fire_op_v);
      t.due = cycle + T2Distance - 1;
      t.op  = fire_op_v;
      t2_pending.push_back(t);
      progress = 1;
    end

    if (status_check) begin
      int i = fire_retire_v;
      if (status_idx == i) begin
        bit succ_exp = (model[i].succ >= 0);
        if (!status_v.live) fail($sformatf("status of completing tracker %0d not live", i));
        if (status_v.succ_valid != succ_exp)
          fail(
              $sformatf(
              "status of tracker %0d succ_valid %0d, expected %0d", i, status_v.succ_valid, succ_exp
              ));
        else if (succ_exp && status_v.succ != trk_idx_t'(model[i].succ))
          fail($sformatf(
               "status of tracker %0d succ %0d, expected %0d", i, status_v.succ, model[i].succ));
        if (status_v.parked != model[i].parked)
          fail($sformatf("status of completing tracker %0d parked %0d, expected %0d", i,
                         status_v.parked, model[i].parked));
        else if (model[i].parked && (status_v.snp_slot != model[i].snp_slot ||
                                     status_v.snp_op != model[i].snp_op))
          fail($sformatf("status of tracker %0d names slot %0d op %0d, expected slot %0d op %0d",
                         i, status_v.snp_slot, status_v.snp_op, model[i].snp_slot,
                         model[i].snp_op));
        else if (model[i].parked) parked_answers++;
      end
    end

    if (fire_replay) begin
      int i = fire_replay_v.idx;
      model[i].op_taken = 1'b0;
      model[i].woken    = 1'b0;
      if (fire_replay_v.outcome == ReplayOwned) begin
        model[i].owned_replay = 1'b1;
      end else begin
        model[i].opcode    = fire_replay_v.opcode;
        model[i].may_issue = !model[i].vb_waiting;
      end
      progress = 1;
    end

    if (fire_retire) begin
      int i = fire_retire_v;
      if (verbose) $display("[%0d] retire %0d", cycle, i);
      if (model[i].succ >= 0) begin
        int s = model[i].succ;
        model[s].chain_waiting = 1'b0;
        model[s].woken         = 1'b1;
      end
      // a head held for this RdCurr may send now
      for (int k = 0; k < TrkPerBank; k++) begin
        if (model[k].live && model[k].rdcurr_waiting && model[k].a.rdcurr_idx == trk_idx_t'(i)) begin
          model[k].rdcurr_waiting = 1'b0;
          model[k].may_issue      = model[k].a.issue && !model[k].vb_waiting;
        end
      end
      model[i].live = 1'b0;
      if (model[i].commit_line >= 0 && commit_owner[model[i].commit_line] == i)
        commit_owner[model[i].commit_line] = -1;
      retire_log.push_back(i);
      progress = 1;
    end

    track_ready();
    if (progress) last_progress = cycle;
  endtask

  // A slice may pass a half on before it takes it from the channel, so a
  // half still presented at the H2D input is accepted as its source.
  function automatic bit presented(int idx, logic half);
    for (int l = 0; l < NumDataLanes; l++)
    if (data_queue[l].size() > 0 && data_queue[l][0].cqid == cqid_of(
            idx
        ) && data_queue[l][0].half == half)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic half_t presented_half(int idx, logic half);
    for (int l = 0; l < NumDataLanes; l++)
    if (data_queue[l].size() > 0 && data_queue[l][0].cqid == cqid_of(
            idx
        ) && data_queue[l][0].half == half)
      return data_queue[l][0].data;
    return '0;
  endfunction

  function automatic void take_go(h2d_rsp_t r);
    int i = r.cqid[TrkIdxW-1:0];
    bit own_cqid = (r.cqid < NumTrk) && (r.cqid[TrkIdxW+:BankW] == Bank);
    if (!own_cqid || !model[i].live || !model[i].issued || model[i].opcode == D2hRdCurr ||
        r.opcode != H2dGo) begin
      expect_err(ErrRspCqid, 0, r.cqid);
    end else if (model[i].got_go) begin
      expect_err(ErrDupGo, 0, r.cqid);
    end else begin
      model[i].got_go   = 1'b1;
      model[i].go_state = r.state;
      model[i].go_err   = (r.state == MesiI);
      if (!go_legal(model[i].opcode, r.state)) begin
        model[i].go_err = 1'b1;
        expect_err(ErrGoState, 0, r.cqid);
      end
    end
  endfunction

  function automatic void take_half(int lane, h2d_data_t d);
    int i = d.cqid[TrkIdxW-1:0];
    bit own_cqid = (d.cqid < NumTrk) && (d.cqid[TrkIdxW+:BankW] == Bank);
    if (!own_cqid || !model[i].live || !model[i].issued) begin
      expect_err(ErrDataCqid, 1 + lane, d.cqid);
    end else if (model[i].opcode == D2hRdOwnNoData) begin
      expect_err(ErrDataNone, 1 + lane, d.cqid);
    end else if (model[i].recv[d.half]) begin
      expect_err(ErrDupHalf, 1 + lane, d.cqid);
    end else begin
      model[i].recv[d.half]      = 1'b1;
      model[i].half_data[d.half] = d.data;
      // a half that no consumer takes counts as taken
      if (!model[i].a.has_way) model[i].fill_taken[d.half] = 1'b1;
      if (model[i].a.write) model[i].rb_taken[d.half] = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  function automatic void reset_model();
    for (int i = 0; i < TrkPerBank; i++) begin
      model[i].live  = 1'b0;
      model[i].succ  = -1;
      issue_count[i] = 0;
    end
    rsp_queue.delete();
    data_queue[0].delete();
    data_queue[1].delete();
    fill_pending.delete();
    t2_pending.delete();
    commit_due.delete();
    err_expected.delete();
    for (int k = 0; k < CommitDepth; k++) commit_owner[k] = -1;
    for (int i = 0; i < TrkPerBank; i++) eligible_q[i] = 1'b0;
    for (int i = 0; i < TrkPerBank; i++) ready_since[i] = -1;
    issue_log.delete();
    alloc_req          = 1'b0;
    dpark_req          = 1'b0;
    release_req        = 1'b0;
    release_with_alloc = 1'b0;
    park_req           = 1'b0;
  endfunction

  // Test steps run after the sample of their cycle, so their requests are
  // driven at the next falling edge whatever the process order.
  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      #2;
    end
  endtask

  function automatic line_addr_t pick_addr(int n);
    line_addr_t a;
    a = {$urandom(), $urandom()};
    a[BankW-1:0] = Bank;
    a[BankW+:8] = n[7:0];
    return a;
  endfunction

  function automatic half_t rand_half();
    half_t h;
    for (int k = 0; k < HalfW / 32; k++) h[32*k+:32] = $urandom();
    return h;
  endfunction

  // allocate one tracker and return its index
  task automatic do_alloc(input d2h_req_op_e opcode, input bit write, input bit has_way,
                          input bit chained, input int head, input bit vb_wait, input int vb_idx,
                          input line_addr_t addr, input int port, input int buf_idx, output int idx,
                          input bit with_release = 0, input bit rdcurr_wait = 0,
                          input int rdcurr_idx = 0);
    int n = 0;
    alloc_next         = '0;
    alloc_next.opcode  = opcode;
    alloc_next.issue   = !chained;
    alloc_next.addr    = addr;
    alloc_next.has_way = has_way;
    alloc_next.way     = way_t'($urandom_range(NumWays - 1));
    alloc_next.write   = write;
    alloc_next.full    = (opcode == D2hRdOwnNoData);
    alloc_next.port    = port_t'(port);
    alloc_next.buf_idx = buf_idx_t'(buf_idx);
    alloc_next.chained = chained;
    alloc_next.head    = trk_idx_t'(head < 0 ? 0 : head);
    alloc_next.vb_wait = vb_wait;
    alloc_next.vb_idx  = vic_idx_t'(vb_idx);
    alloc_next.rdcurr_wait = rdcurr_wait;
    alloc_next.rdcurr_idx  = trk_idx_t'(rdcurr_idx);
    alloc_req          = 1'b1;
    release_with_alloc = with_release;
    while (alloc_req) begin
      tick();
      if (++n > 200) begin
        fail("no free tracker offered");
        alloc_req = 1'b0;
        idx       = 0;
        return;
      end
    end
    idx = alloc_done_idx;
    if (verbose)
      $display(
          "[%0d] alloc %0d opcode %0d port %0d line %0d chained %0d",
          cycle,
          idx,
          opcode,
          port,
          buf_idx,
          chained
      );
    tick();
  endtask

  task automatic send_go(int idx, mesi_e state, int uqid = 0);
    h2d_rsp_t r;
    r.opcode = H2dGo;
    r.state  = state;
    r.cqid   = cqid_of(idx);
    r.uqid   = uqid_t'(uqid);
    rsp_queue.push_back(r);
  endtask

  task automatic send_half(int idx, int half, int lane = -1);
    h2d_data_t d;
    d.cqid = cqid_of(idx);
    d.half = half[0];
    d.data = rand_half();
    if (lane < 0) lane = $urandom_range(NumDataLanes - 1);
    data_queue[lane].push_back(d);
  endtask

  task automatic wait_issued(int idx, int limit = 500);
    int n = 0;
    while (!model[idx].issued) begin
      tick();
      if (++n > limit) begin
        fail($sformatf("tracker %0d never issued its D2H request", idx));
        return;
      end
    end
  endtask

  task automatic wait_free(int idx, int limit = 2000);
    int n = 0;
    while (model[idx].live) begin
      tick();
      if (++n > limit) begin
        fail($sformatf("tracker %0d never retired", idx));
        return;
      end
    end
  endtask

  task automatic wait_quiet(int limit = 3000);
    int n = 0;
    while (rsp_queue.size() > 0 || data_queue[0].size() > 0 || data_queue[1].size() > 0 ||
           live_total() > 0) begin
      tick();
      if (++n > limit) begin
        fail($sformatf("traffic did not drain, %0d trackers live", live_total()));
        return;
      end
    end
    tick(8);
  endtask

  // Snoops park only on a tracker that owns its line, so wait for its GO.
  task automatic wait_owned(int idx, int limit = 200);
    int n = 0;
    while (!(model[idx].got_go || model[idx].owned_replay)) begin
      tick();
      if (++n > limit) begin
        fail($sformatf("tracker %0d never got its GO", idx));
        return;
      end
    end
  endtask

  // a snoop parks on a tracker at T2
  task automatic park_snoop(int idx, int slot, h2d_req_op_e opcode);
    wait_owned(idx);
    park_next.idx    = trk_idx_t'(idx);
    park_next.slot   = snp_slot_t'(slot);
    park_next.opcode = opcode;
    park_req         = 1'b1;
    tick();
  endtask

  task automatic check_not_issued(int idx, int cycles);
    repeat (cycles) begin
      tick();
      if (model[idx].issued) return;
    end
  endtask

  task automatic check_live_count(string where);
    tick(3);
    if (live_count != live_total())
      fail($sformatf("%s: live_count_o %0d, expected %0d", where, live_count, live_total()));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // each opcode, both halves and GO in every order, one tracker at a time
  task automatic test_orders();
    int order[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    d2h_req_op_e ops[4] = '{D2hRdShared, D2hRdOwn, D2hRdOwnNoData, D2hRdCurr};
    foreach (ops[k]) begin
      for (int o = 0; o < 6; o++) begin
        int    idx;
        bit    write = ops[k] inside {D2hRdOwn, D2hRdOwnNoData};
        bit    has_way = (ops[k] != D2hRdCurr);
        mesi_e state = (ops[k] == D2hRdShared) ? MesiS : MesiE;
        do_alloc(ops[k], write, has_way, 0, -1, 0, 0, pick_addr(o), o % NumPorts, 8 * k + o, idx);
        wait_issued(idx);
        for (int s = 0; s < 3; s++) begin
          case (order[o][s])
            0: if (ops[k] != D2hRdCurr) send_go(idx, state, o);
            1: if (ops[k] != D2hRdOwnNoData) send_half(idx, 0);
            default: if (ops[k] != D2hRdOwnNoData) send_half(idx, 1);
          endcase
          tick($urandom_range(6));
        end
        wait_free(idx);
      end
    end
    check_live_count("after orders");
  endtask

  // many trackers, GO and halves shuffled over both lanes
  task automatic test_interleave();
    int idx [$];
    int msgs[$];
    for (int r = 0; r < 4; r++) begin
      idx.delete();
      msgs.delete();
      for (int n = 0; n < 40; n++) begin
        int t;
        int kind = $urandom_range(3);
        d2h_req_op_e opcode = (kind == 0) ? D2hRdShared : (kind == 1) ? D2hRdOwn :
                              (kind == 2) ? D2hRdOwnNoData : D2hRdCurr;
        do_alloc(opcode, kind inside {1, 2}, kind != 3, 0, -1, 0, 0, pick_addr(n), n % NumPorts,
                 (r * 40 + n) % 64, t);
        idx.push_back(t);
      end
      if (r == 0) check_live_count("40 live");
      foreach (idx[n]) wait_issued(idx[n]);
      foreach (idx[n]) begin
        d2h_req_op_e opcode = model[idx[n]].opcode;
        if (opcode != D2hRdCurr) msgs.push_back(idx[n] * 4 + 0);
        if (opcode != D2hRdOwnNoData) begin
          msgs.push_back(idx[n] * 4 + 1);
          msgs.push_back(idx[n] * 4 + 2);
        end
      end
      msgs.shuffle();
      foreach (msgs[m]) begin
        int t = msgs[m] / 4;
        case (msgs[m] % 4)
          0:
          send_go(t,
                  (model[t].opcode == D2hRdShared) ? MesiS :
                        (model[t].opcode == D2hRdOwnNoData || $urandom_range(
                  1) == 0) ? MesiE : MesiM);
          1: send_half(t, 0);
          default: send_half(t, 1);
        endcase
        if (chance(30)) tick();
      end
      wait_quiet(6000);
    end
    check_live_count("after interleave");
  endtask

  // full slice, then drain
  task automatic test_full();
    int idx[$];
    for (int n = 0; n < TrkPerBank; n++) begin
      int t;
      do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(n), n % NumPorts, n, t);
      idx.push_back(t);
    end
    tick(4);
    if (free_valid) fail("free_valid_o high with all 64 trackers live");
    check_live_count("64 live");
    foreach (idx[n]) wait_issued(idx[n]);
    foreach (idx[n]) begin
      send_half(idx[n], 1);
      send_go(idx[n], MesiS);
      send_half(idx[n], 0);
    end
    wait_quiet(8000);
    check_live_count("after full");
  endtask

  // every error class of the slice
  task automatic test_errors();
    int rd;
    int nodata;
    int curr;
    int head;
    int tail;

    // free tracker and foreign CQIDs
    send_go(5, MesiS);
    send_half(6, 0, 1);
    tick(20);

    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(1), 0, 1, rd);
    do_alloc(D2hRdOwnNoData, 1, 1, 0, -1, 0, 0, pick_addr(2), 1, 2, nodata);
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 0, 0, pick_addr(3), 2, 3, curr);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(4), 3, 4, head);
    do_alloc(D2hRdShared, 0, 1, 1, head, 0, 0, pick_addr(4), 0, 5, tail);
    wait_issued(rd);
    wait_issued(nodata);
    wait_issued(curr);
    wait_issued(head);

    // chained tracker not issued
    send_go(tail, MesiS);
    send_half(tail, 0, 0);
    tick(10);

    // GO for RdCurr
    send_go(curr, MesiS);
    // data for RdOwnNoData
    send_half(nodata, 1, 0);
    tick(10);

    // duplicate GO and half, illegal GO state
    send_go(rd, MesiE);
    tick(10);
    send_go(rd, MesiS);
    send_half(rd, 0, 0);
    tick(10);
    send_half(rd, 0, 1);
    send_half(rd, 1, 1);
    tick(10);


    // finish the live ones
    send_go(nodata, MesiE);
    send_half(curr, 0);
    send_half(curr, 1);
    send_go(head, MesiM);
    send_half(head, 0);
    send_half(head, 1);
    tick(40);
    wait_issued(tail);
    send_go(tail, MesiS);
    send_half(tail, 0);
    send_half(tail, 1);
    wait_quiet();
    if (err_expected.size() != 0)
      fail($sformatf(
           "%0d expected errors not reported, first class %0d",
           err_expected.size(),
           err_expected[0].cls
           ));
  endtask

  // chains: handover, replay issue, replay hit, replay owned
  task automatic test_chain();
    int head;
    int rd_hit;
    int wr_owned;
    int rd_miss;
    line_addr_t a = pick_addr(9);

    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, a, 0, 10, head);
    do_alloc(D2hRdShared, 0, 1, 1, head, 0, 0, a, 1, 11, rd_hit);
    do_alloc(D2hRdOwn, 1, 1, 1, head, 0, 0, a, 2, 12, wr_owned);
    do_alloc(D2hRdShared, 0, 1, 1, head, 0, 0, a, 3, 13, rd_miss);
    model[rd_hit].plan         = PlanHit;
    model[wr_owned].plan       = PlanOwned;
    model[rd_miss].plan        = PlanIssue;
    model[rd_miss].plan_opcode = D2hRdShared;

    wait_issued(head);
    check_not_issued(rd_hit, 30);
    if (model[rd_hit].issued || model[wr_owned].issued || model[rd_miss].issued)
      fail("chained tracker issued before its replay");

    // status of the head before and after GO
    query_override = 1'b1;
    query_next     = trk_idx_t'(head);
    tick(2);
    if (!status.live || status.owned || !status.succ_valid || status.succ != trk_idx_t'(rd_hit))
      fail($sformatf(
           "head status before GO: live %0d owned %0d succ %0d/%0d",
           status.live,
           status.owned,
           status.succ_valid,
           status.succ
           ));
    send_go(head, MesiE);
    tick(12);
    if (!status.owned) fail("head not owned after GO");
    query_override = 1'b0;

    send_half(head, 1);
    send_half(head, 0);
    wait_free(head);
    wait_free(rd_hit);

    // the owned replay asks for its resend without a GO
    wait_free(wr_owned);
    if (model[wr_owned].issued) fail("replay-owned write sent a D2H request");
    wait_issued(rd_miss);
    send_go(rd_miss, MesiS);
    send_half(rd_miss, 0);
    send_half(rd_miss, 1);
    wait_quiet();
  endtask

  // a non-allocating read of a busy line joins the chain and replays
  task automatic test_chain_rdcurr();
    int         head;
    int         curr;
    line_addr_t a = pick_addr(12);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, a, 0, 15, head);
    do_alloc(D2hRdCurr, 0, 0, 1, head, 0, 0, a, 1, 16, curr);
    model[curr].plan        = PlanIssue;
    model[curr].plan_opcode = D2hRdCurr;
    wait_issued(head);
    send_go(head, MesiE);
    send_half(head, 0);
    send_half(head, 1);
    wait_free(head);
    wait_issued(curr);
    if (model[curr].issued && model[curr].opcode != D2hRdCurr)
      fail("chained RdCurr replayed with another opcode");
    send_half(curr, 1);
    send_half(curr, 0);
    wait_quiet();
  endtask

  // victim buffer wait, also with the release in the allocation cycle
  task automatic test_vb_wait();
    int a;
    int b;
    int c;
    do_alloc(D2hRdShared, 0, 1, 0, -1, 1, 3, pick_addr(20), 0, 20, a);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 1, 7, pick_addr(21), 1, 21, b);
    check_not_issued(a, 40);
    if (model[a].issued || model[b].issued) fail("tracker issued while its victim entry was live");
    release_req  = 1'b1;
    release_next = 4'd2;
    tick(20);
    if (model[a].issued) fail("tracker woken by the release of another entry");
    release_req  = 1'b1;
    release_next = 4'd3;
    wait_issued(a);
    if (model[b].issued) fail("tracker woken by the release of another entry");

    // release in the same cycle as the allocation
    do_alloc(D2hRdShared, 0, 1, 0, -1, 1, 9, pick_addr(22), 2, 22, c, 1);
    wait_issued(c, 100);

    release_req  = 1'b1;
    release_next = 4'd7;
    wait_issued(b);
    send_go(a, MesiS);
    send_half(a, 0);
    send_half(a, 1);
    send_go(b, MesiM);
    send_half(b, 0);
    send_half(b, 1);
    send_go(c, MesiI);
    send_half(c, 0);
    send_half(c, 1);
    wait_quiet();
  endtask

  // park makes a completion urgent and first in line
  task automatic test_park();
    int x;
    int y;
    int z;
    int answers;
    op_hold = 1'b1;
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(30), 0, 30, x);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(31), 1, 31, y);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(32), 2, 32, z);
    wait_issued(x);
    wait_issued(y);
    wait_issued(z);
    send_go(x, MesiS);
    send_half(x, 0);
    send_half(x, 1);
    tick(30);
    send_go(z, MesiS);
    send_half(z, 0);
    send_half(z, 1);
    tick(30);
    send_go(y, MesiS);
    tick(10);
    park_snoop(y, 17, SnpInv);
    tick();
    send_half(y, 0);
    send_half(y, 1);
    tick(30);
    op_log.delete();
    answers = parked_answers;
    op_hold = 1'b0;
    wait_quiet();
    if (parked_answers != answers + 1) fail("parked snoop not seen in the status at T2");
    // The urgent completion displaced the op held at the arbiter.
    if (op_log.size() != 3) fail($sformatf("%0d ops granted, expected 3", op_log.size()));
    else if (op_log[0].idx != trk_idx_t'(y) || !op_log[0].urgent)
      fail($sformatf(
           "first op was tracker %0d urgent %0d, expected parked tracker %0d urgent",
           op_log[0].idx,
           op_log[0].urgent,
           y
           ));
  endtask

  // write resend after GO and written halves, parked first
  task automatic test_resend();
    int w1;
    int w2;
    int w3;
    int w4;
    resend_log.delete();
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(40), 0, 40, w1);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(41), 1, 41, w2);
    wait_issued(w1);
    wait_issued(w2);

    // GO and one half written: no resend yet
    fill_done_max = 0;
    send_go(w1, MesiE);
    send_half(w1, 0);
    tick(30);
    if (model[w1].resend_seen) fail("resend requested before the second half was written");
    send_half(w1, 1);
    tick(40);
    if (!model[w1].resend_seen) fail("resend not requested after GO and both halves were written");

    // a port that holds off the resend delays the second writer
    resend_hold = 1'b1;
    send_go(w2, MesiM);
    send_half(w2, 1);
    send_half(w2, 0);
    tick(40);
    resend_hold = 1'b0;
    wait_free(w1);
    wait_free(w2);

    // RdOwnNoData: resend right after GO
    do_alloc(D2hRdOwnNoData, 1, 1, 0, -1, 0, 0, pick_addr(42), 2, 42, w3);
    wait_issued(w3);
    send_go(w3, MesiE);
    wait_free(w3);

    // two writers due together, the parked one is served first
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(43), 0, 43, w1);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(44), 3, 44, w4);
    wait_issued(w1);
    wait_issued(w4);
    fill_done_max  = 0;
    fill_done_hold = 1'b1;
    send_go(w1, MesiE);
    send_go(w4, MesiE);
    tick(10);
    park_snoop(w4, 3, SnpData);
    tick();
    send_half(w1, 0, 0);
    send_half(w4, 0, 1);
    send_half(w1, 1, 0);
    send_half(w4, 1, 1);
    tick(30);
    if (fill_pending.size() != 4)
      fail($sformatf("%0d fills taken, expected 4", fill_pending.size()));

    // The parked writer asks for its line once its halves have arrived, the
    // other one only once they are written.
    if (!model[w4].resend_seen)
      fail($sformatf("parked tracker %0d did not ask for its line once its halves arrived", w4));
    if (model[w1].resend_seen)
      fail($sformatf("tracker %0d asked for its line before its halves were written", w1));

    // both writers see their last half written in the same cycle
    foreach (fill_pending[k]) fill_pending[k].due = cycle + fill_pending[k].half;
    fill_pending.sort() with (item.due);
    resend_log.delete();
    fill_done_hold = 1'b0;
    wait_quiet();
    if (resend_log.size() != 1 || resend_log[0] != w1)
      fail($sformatf("resend order %p after the fill writes, expected tracker %0d alone",
                     resend_log, w1));
    fill_done_max = 6;
  endtask

  // A plain resend held at a busy port is raised in the cycle after a parked
  // tracker of the slice starts to wait behind it, and that tracker's own
  // request is offered urgent by c+5 and taken by c+8.
  task automatic test_resend_raise();
    int            x;
    int            y;
    int            n;
    longint        c;
    longint        x_taken;
    longint        y_offer;
    longint        y_taken;
    resend_trace_t at_c;
    resend_trace_t at_c1;
    bit            seen_c;
    bit            seen_c1;

    fill_done_max = 2;
    port_busy     = 1'b1;
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(130), 0, 90, x);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(131), 1, 91, y);
    wait_issued(x);
    wait_issued(y);

    // X offered plain and held, then Y due behind it
    send_go(x, MesiE);
    send_half(x, 0);
    send_half(x, 1);
    n = 0;
    while (!model[x].resend_seen && n++ < 100) tick();
    if (!model[x].resend_seen) fail("no resend offered for the first writer");
    send_go(y, MesiM);
    send_half(y, 1);
    send_half(y, 0);
    n = 0;
    while (!resend_due(y) && n++ < 100) tick();
    tick(20);
    if (model[y].resend_seen || model[x].resend_taken)
      fail("second writer offered, or the plain request taken, at a busy port");
    if (resend.urgent) fail("plain request urgent before any snoop parked");

    // the snoop parks on Y, which has long waited for its request
    resend_trace.delete();
    trace_resend = 1'b1;
    park_snoop(y, 21, SnpInv);
    while (!model[y].parked) tick();
    c = model[y].park_cycle;
    n = 0;
    while (!model[y].resend_taken && n++ < 40) tick();
    tick();
    trace_resend = 1'b0;

    seen_c   = 0;
    seen_c1  = 0;
    x_taken  = -1;
    y_offer  = -1;
    y_taken  = -1;
    foreach (resend_trace[k]) begin
      resend_trace_t e = resend_trace[k];
      bit is_x = (e.port == model[x].a.port) && (e.r.buf_idx == model[x].a.buf_idx);
      if (e.cycle == c) begin
        at_c   = e;
        seen_c = is_x;
      end
      if (e.cycle == c + 1) begin
        at_c1   = e;
        seen_c1 = is_x;
      end
      if (is_x && e.taken && x_taken < 0) x_taken = e.cycle;
      if (!is_x && y_offer < 0) begin
        y_offer = e.cycle;
        if (!e.r.urgent) fail($sformatf("parked writer's request offered plain at c+%0d",
                                        e.cycle - c));
      end
      if (!is_x && e.taken && y_taken < 0) y_taken = e.cycle;
    end
    if (!seen_c || at_c.r.urgent)
      fail($sformatf("at c the plain request was not offered as plain (offered %0d urgent %0d)",
                     seen_c, at_c.r.urgent));
    if (!seen_c1 || !at_c1.r.urgent)
      fail($sformatf("at c+1 the held request was not raised (offered %0d urgent %0d)", seen_c1,
                     at_c1.r.urgent));
    if (x_taken != c + PortUrgentTurn)
      fail($sformatf("raised request taken at c+%0d, expected c+%0d", x_taken - c,
                     PortUrgentTurn));
    if (y_offer != c + PortUrgentTurn + 1)
      fail($sformatf("parked writer's request offered at c+%0d, expected c+%0d", y_offer - c,
                     PortUrgentTurn + 1));
    if (y_taken < 0 || y_taken > c + 8)
      fail($sformatf("parked writer's request taken at c+%0d, bound c+8", y_taken - c));
    $display("resend_raise: c=%0d, raised at c+1, X taken c+%0d, Y offered c+%0d taken c+%0d", c,
             x_taken - c, y_offer - c, y_taken - c);

    port_busy = 1'b0;
    op_log.delete();
    wait_quiet();
    foreach (op_log[k])
      if (op_log[k].idx == trk_idx_t'(y) && !op_log[k].urgent)
        fail("parked writer completed without urgent");
    fill_done_max = 6;
  endtask

  // An urgent completion takes the place of an offered op that is neither
  // urgent nor granted, within one cycle of becoming pending. The displaced
  // op is offered again later and completes exactly once.
  function automatic longint first_offer(int idx, longint from, output bit urgent);
    foreach (op_trace[k])
      if (op_trace[k].cycle >= from && op_trace[k].op.idx == trk_idx_t'(idx)) begin
        urgent = op_trace[k].op.urgent;
        return op_trace[k].cycle;
      end
    urgent = 0;
    return -1;
  endfunction

  function automatic bit offered_at(int idx, longint at, output bit urgent);
    foreach (op_trace[k])
      if (op_trace[k].cycle == at) begin
        urgent = op_trace[k].op.urgent;
        return op_trace[k].op.idx == trk_idx_t'(idx);
      end
    urgent = 0;
    return 0;
  endfunction

  function automatic int ops_of(int idx, trk_op_e kind);
    int n = 0;
    foreach (op_log[k]) if (op_log[k].idx == trk_idx_t'(idx) && op_log[k].kind == kind) n++;
    return n;
  endfunction

  task automatic wait_offered(int idx, trk_op_e kind, string what);
    int n = 0;
    while (!(op_valid && op.idx == trk_idx_t'(idx) && op.kind == kind) && n++ < 200) tick();
    if (n > 200) fail({what, " never offered"});
  endtask

  // the pending urgent completion u must be offered at pending + 1 in place
  // of the held op
  task automatic expect_displace(int held, int u, longint pending, string what);
    bit     urgent;
    longint at;
    if (!offered_at(held, pending, urgent) || urgent)
      fail($sformatf("%s: tracker %0d not offered plain while the urgent completion was pending",
                     what, held));
    at = first_offer(u, pending, urgent);
    if (at < 0 || at > pending + 1 || !urgent)
      fail($sformatf("%s: urgent completion of tracker %0d offered at pending+%0d urgent %0d, %s",
                     what, u, at - pending, urgent, "expected pending+1"));
  endtask

  // ===========================================================================
  // Displaced completion against a run of urgent completions
  // ===========================================================================

  // The arbiter as the plan gives it, with the displaced completion's loss
  // budget (microarchitecture, displaced completions): 3 snoop grants, 2 tag
  // write bubbles and a fill stall at most once in five cycles. Every loss
  // is spent at an offer of a plain completion, where it costs the most.
  localparam int unsigned DisplaceLimit = 19;
  localparam int unsigned ArbSnoops     = 3;
  localparam int unsigned ArbTagWrites  = 2;
  localparam int unsigned ArbStallGap   = 5;
  localparam int unsigned ArbUrgent     = 14;

  function automatic void arb_model_start();
    arb_model       = 1'b1;
    arb_seen_urgent = 1'b0;
    arb_starve      = 0;
    arb_tags_left   = ArbTagWrites;
    arb_snoops_used = 0;
    arb_stalls_used = 0;
    arb_last_stall  = -longint'(ArbStallGap);
  endfunction

  // A plain completion offered before the first urgent one is held, which
  // stands for the loss that lets the urgent completion displace it.
  function automatic bit arb_model_ready();
    if (!op_valid) return 1'b0;
    if (op.urgent) begin
      arb_seen_urgent = 1'b1;
      return 1'b1;
    end
    if (op.kind != TrkOpComplete) return 1'b1;
    if (!arb_seen_urgent) return 1'b0;
    if (cycle - arb_last_stall >= longint'(ArbStallGap)) begin
      arb_last_stall = cycle;
      arb_stalls_used++;
      return 1'b0;
    end
    if (arb_tags_left > 0) begin
      arb_tags_left--;
      return 1'b0;
    end
    if (arb_starve < ArbSnoops) begin
      arb_starve++;
      arb_snoops_used++;
      return 1'b0;
    end
    arb_starve = 0;
    return 1'b1;
  endfunction

  // One plain read completion is offered and held, then a run of urgent
  // completions arrives behind it. Its wait runs from the first cycle in
  // which another op is offered in its place to its grant.
  task automatic test_displace_bound();
    int     plain;
    int     urgent[ArbUrgent];
    longint start    = -1;
    longint granted  = -1;
    int     lost     = 0;
    int     wait_cycles;

    trace_op = 1'b1;
    op_trace.delete();
    op_log.delete();
    rb_ready_pct = 100;

    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(160), 0, 110, plain);
    for (int k = 0; k < ArbUrgent; k++)
      do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, pick_addr(161 + k), k % NumPorts, 111 + k,
               urgent[k]);
    wait_issued(plain);
    for (int k = 0; k < ArbUrgent; k++) wait_issued(urgent[k]);
    for (int k = 0; k < ArbUrgent; k++) send_go(urgent[k], MesiE);
    for (int k = 0; k < ArbUrgent; k++) park_snoop(urgent[k], k, SnpInv);

    arb_model_start();
    finish_read(plain, MesiS);
    wait_offered(plain, TrkOpComplete, "plain completion");
    tick(4);
    for (int k = 0; k < ArbUrgent; k++) begin
      send_half(urgent[k], 0, 0);
      send_half(urgent[k], 1, 1);
    end
    wait_free(plain);
    for (int k = 0; k < ArbUrgent; k++) wait_free(urgent[k]);
    arb_model = 1'b0;
    wait_quiet();

    // first displacement, lost offers and grant of the plain completion
    for (int k = 1; k < op_trace.size(); k++) begin
      op_trace_t prev = op_trace[k-1];
      op_trace_t cur  = op_trace[k];
      bit        was_plain = (prev.op.idx == trk_idx_t'(plain)) && !prev.taken &&
                             (prev.op.kind == TrkOpComplete) && !prev.op.urgent;
      if (start < 0 && was_plain && cur.cycle == prev.cycle + 1 &&
          cur.op.idx != trk_idx_t'(plain))
        start = cur.cycle;
      if (start >= 0 && cur.op.idx == trk_idx_t'(plain) && cur.op.kind == TrkOpComplete) begin
        if (cur.taken) begin
          granted = cur.cycle;
          break;
        end
        lost++;
      end
    end
    trace_op = 1'b0;

    if (start < 0 || granted < 0) begin
      fail($sformatf("plain completion of tracker %0d was not displaced and granted", plain));
      return;
    end
    wait_cycles = int'(granted - start);
    $display("displace_bound: granted %0d cycles after its displacement, %0d offers lost %s",
             wait_cycles, lost,
             $sformatf("(%0d snoops, %0d tag writes, %0d fill stalls), limit %0d",
                       arb_snoops_used, ArbTagWrites - arb_tags_left, arb_stalls_used,
                       DisplaceLimit));
    if (arb_snoops_used != ArbSnoops || arb_tags_left != 0)
      fail("the run of urgent completions ended before the loss budget was spent");
    if (ops_of(plain, TrkOpComplete) != 1)
      fail($sformatf("plain completion granted %0d times", ops_of(plain, TrkOpComplete)));
    if (wait_cycles > DisplaceLimit)
      fail($sformatf("displaced completion granted %0d cycles after its displacement, limit %0d",
                     wait_cycles, DisplaceLimit));
  endtask

  task automatic test_op_displace();
    int         h;
    int         r;
    int         b;
    int         a;
    int         c;
    int         count_before;
    longint     pending;
    longint     at;
    bit         urgent;
    line_addr_t la = pick_addr(140);

    trace_op  = 1'b1;
    op_log.delete();
    displaced = 0;

    // a read replay held at the arbiter, displaced by an urgent completion
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, la, 0, 100, h);
    do_alloc(D2hRdShared, 0, 1, 1, h, 0, 0, la, 1, 101, r);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(141), 2, 102, b);
    model[r].plan        = PlanIssue;
    model[r].plan_opcode = D2hRdShared;
    wait_issued(h);
    wait_issued(b);
    finish_read(h, MesiE);
    while (!model[h].op_taken) tick();
    op_hold = 1'b1;
    wait_offered(r, TrkOpReplay, "read replay");
    finish_read(b, MesiS);
    tick(30);
    if (!(op_valid && op.idx == trk_idx_t'(r))) fail("plain completion displaced the read replay");
    park_snoop(b, 3, SnpData);
    while (!model[b].parked) tick();
    pending = model[b].park_cycle;
    tick(20);
    expect_displace(r, b, pending, "read replay");
    op_hold = 1'b0;
    wait_free(b);
    wait_issued(r);
    finish_read(r, MesiS);
    wait_free(r);
    if (ops_of(r, TrkOpReplay) != 1 || ops_of(r, TrkOpComplete) != 1)
      fail($sformatf("displaced read replay granted %0d times and completed %0d times",
                     ops_of(r, TrkOpReplay), ops_of(r, TrkOpComplete)));
    wait_quiet();

    // a plain completion held at the arbiter, displaced by an urgent completion
    op_log.delete();
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(142), 0, 103, a);
    do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, pick_addr(143), 1, 104, c);
    wait_issued(a);
    wait_issued(c);
    op_hold = 1'b1;
    finish_read(a, MesiS);
    wait_offered(a, TrkOpComplete, "plain completion");
    finish_read(c, MesiE);
    tick(30);
    park_snoop(c, 4, SnpInv);
    while (!model[c].parked) tick();
    pending = model[c].park_cycle;
    tick(20);
    expect_displace(a, c, pending, "plain completion");
    op_hold = 1'b0;
    wait_free(a);
    wait_free(c);
    if (ops_of(a, TrkOpComplete) != 1)
      fail($sformatf("displaced completion granted %0d times", ops_of(a, TrkOpComplete)));
    wait_quiet();

    // both snoops park in one cycle: the offered op is raised, not displaced
    op_log.delete();
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(144), 2, 105, a);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(145), 3, 106, c);
    wait_issued(a);
    wait_issued(c);
    op_hold = 1'b1;
    finish_read(a, MesiS);
    wait_offered(a, TrkOpComplete, "plain completion");
    finish_read(c, MesiS);
    tick(30);
    park_next.idx     = trk_idx_t'(a);
    park_next.slot    = snp_slot_t'(5);
    park_next.opcode  = SnpData;
    park_req          = 1'b1;
    dpark_next.idx    = trk_idx_t'(c);
    dpark_next.slot   = snp_slot_t'(6);
    dpark_next.opcode = SnpData;
    dpark_req         = 1'b1;
    while (!model[a].parked) tick();
    pending = model[a].park_cycle;
    tick(20);
    for (longint t = pending + 1; t <= pending + 20; t++)
      if (!offered_at(a, t, urgent) || !urgent) begin
        fail($sformatf("offered completion of tracker %0d not raised in place at pending+%0d", a,
                       t - pending));
        break;
      end
    op_hold = 1'b0;
    wait_free(a);
    wait_free(c);
    if (op_log.size() != 2 || op_log[0].idx != trk_idx_t'(a) || !op_log[0].urgent ||
        !op_log[1].urgent)
      fail("raised completion not granted ahead of the other urgent completion");
    wait_quiet();

    // displaced one cycle before its own snoop parks, then offered as urgent
    op_log.delete();
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(146), 0, 107, a);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(147), 1, 108, c);
    wait_issued(a);
    wait_issued(c);
    op_hold = 1'b1;
    finish_read(a, MesiS);
    wait_offered(a, TrkOpComplete, "plain completion");
    finish_read(c, MesiS);
    tick(30);
    count_before = displaced;
    park_snoop(c, 7, SnpInv);
    park_snoop(a, 8, SnpInv);
    while (!model[a].parked) tick();
    pending = model[c].park_cycle;
    if (model[a].park_cycle != pending + 1) fail("snoops did not park in consecutive cycles");
    tick(20);
    expect_displace(a, c, pending, "completion in its own park cycle");
    op_hold = 1'b0;
    wait_free(a);
    wait_free(c);
    if (op_log.size() != 2 || op_log[0].idx != trk_idx_t'(c) || op_log[1].idx != trk_idx_t'(a) ||
        !op_log[1].urgent)
      fail("completion displaced in its own park cycle not granted as urgent after the other");
    if (displaced != count_before + 1)
      fail($sformatf("%0d displacements, expected 1", displaced - count_before));
    wait_quiet();

    trace_op = 1'b0;
    $display("op_displace: %0d displacements seen", displaced);
    if (displaced != 3) fail($sformatf("%0d displacements in the test, expected 3", displaced));

  endtask

  // flush range flag against its contract, each case a flush of its own
  task automatic start_flush(bit all, line_addr_t base, line_addr_t limit);
    flush.active = 1'b1;
    flush.all    = all;
    flush.base   = base;
    flush.limit  = limit;
  endtask

  task automatic end_flush();
    flush = '0;
    tick(4);
  endtask

  task automatic expect_flag(bit value, string what);
    if (inrange != value) fail($sformatf("inrange_live_o %0d %s", inrange, what));
  endtask

  task automatic finish_read(int idx, mesi_e state);
    send_go(idx, state);
    send_half(idx, 0);
    send_half(idx, 1);
  endtask

  task automatic test_inrange();
    int         a;
    int         b;
    int         w;
    int         c;
    int         d;
    line_addr_t la = pick_addr(50);
    line_addr_t lb = la + 64;
    line_addr_t lw = la + 128;
    line_addr_t lc = la + 192;
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, la, 0, 50, a);
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 0, 0, lb, 1, 51, b);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, lw, 2, 52, w);
    wait_issued(a);
    wait_issued(b);
    wait_issued(w);

    // the range holds one installing tracker
    start_flush(0, la, la);
    tick(FlushHold + 16);
    expect_flag(1, "with a live tracker at the range base");
    end_flush();

    // no tracker, then a RdCurr tracker only
    start_flush(0, la + 1, la + 1);
    tick(FlushHold + 16);
    expect_flag(0, "with no live tracker in range");
    end_flush();
    start_flush(0, lb, lb);
    tick(FlushHold + 16);
    expect_flag(0, "with only a RdCurr tracker in range");
    end_flush();

    // a read and a write inside, retired one after the other
    start_flush(0, la - 1, lw);
    tick(FlushHold + 16);
    expect_flag(1, "with a read and a write live in range");
    finish_read(a, MesiS);
    wait_free(a);
    tick(RetireGrace + 1);
    expect_flag(1, "with a write still live in range");
    send_go(w, MesiM);
    send_half(w, 1);
    send_half(w, 0);
    wait_free(w);
    tick(RetireGrace + 1);
    expect_flag(0, "after the last tracker in range retired");
    end_flush();

    // allocations after the first 64 cycles, one ended by GO-I
    start_flush(0, lc, lc + 64);
    tick(FlushHold + 16);
    expect_flag(0, "before the allocation in range");
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, lc, 3, 53, c);
    expect_flag(1, "in the cycle after an allocation in range");
    do_alloc(D2hRdOwnNoData, 1, 1, 0, -1, 0, 0, lc + 64, 0, 54, d);
    wait_issued(c);
    wait_issued(d);
    tick(20);
    expect_flag(1, "with two trackers live in range");
    finish_read(c, MesiI);
    wait_free(c);
    tick(RetireGrace + 1);
    expect_flag(1, "with a full-line write live in range");
    send_go(d, MesiE);
    wait_free(d);
    tick(RetireGrace + 1);
    expect_flag(0, "after the full-line write retired");
    end_flush();

    // flush-all with only the RdCurr tracker, then a new read
    start_flush(1, '0, '0);
    tick(FlushHold + 16);
    expect_flag(0, "for flush-all with only a RdCurr tracker live");
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(57), 1, 55, c);
    expect_flag(1, "for flush-all after an allocation");
    end_flush();
    expect_flag(0, "without an active flush");

    // The monitor must have judged cycles of both kinds past the hold.
    if (flag_high_checks < 100 || flag_low_checks < 30)
      fail($sformatf("flag judged high in %0d cycles and low in %0d, too few to count",
                     flag_high_checks, flag_low_checks));

    wait_issued(c);
    finish_read(c, MesiS);
    send_half(b, 0);
    send_half(b, 1);
    wait_quiet();
  endtask

  // sixteen resends outstanding, loaded out of order, a parked writer asked first
  task automatic test_resend16();
    int          w          [$];
    int          lines_seen [CommitDepth];
    int          p;
    int          q;
    int          n;
    resend_ready_pct = 100;
    fill_done_max    = 2;
    commit_hold      = 1'b1;
    resend_log.delete();
    retire_log.delete();
    for (int k = 0; k < CommitDepth + 2; k++) begin
      int t;
      do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(60 + k), k % NumPorts, k, t);
      w.push_back(t);
    end
    foreach (w[k]) wait_issued(w[k]);

    // Eight writers without a snoop and eight with a parked snoop fill the
    // commit buffer, because the first kind may hold only eight lines.
    for (int k = 0; k < CommitDepth; k++) begin
      send_go(w[k], (k % 2) ? MesiM : MesiE);
      if (k >= UnparkedLines) begin
        tick(4);
        park_snoop(w[k], k, SnpInv);
      end
      send_half(w[k], k % 2);
      send_half(w[k], 1 - k % 2);
    end
    n = 0;
    while (resend_log.size() < CommitDepth && n++ < 400) tick();
    if (resend_log.size() != CommitDepth)
      fail($sformatf("%0d resends outstanding, expected %0d", resend_log.size(), CommitDepth));
    foreach (lines_seen[k]) lines_seen[k] = 0;
    foreach (resend_log[k]) lines_seen[model[resend_log[k]].commit_line]++;
    foreach (lines_seen[k])
      if (lines_seen[k] != 1) fail($sformatf("commit line %0d named %0d times", k, lines_seen[k]));

    // two more writers due, no line left for them
    q = w[CommitDepth];
    p = w[CommitDepth+1];
    finish_read(q, MesiE);
    tick(10);
    finish_read(p, MesiM);
    tick(30);
    if (resend_log.size() != CommitDepth)
      fail($sformatf("resend requested with all %0d commit lines held", CommitDepth));
    if (!(resend_due(p) && resend_due(q))) fail("the two extra writers are not due for a resend");
    park_snoop(p, 29, SnpInv);
    tick(4);

    // loads in shuffled order, one completion retires first and frees its line
    commit_due.shuffle();
    foreach (commit_due[k]) commit_due[k].due = cycle + 1 + 2 * k;
    commit_hold = 1'b0;
    n = 0;
    while (resend_log.size() < CommitDepth + 2 && n++ < 600) tick();
    if (resend_log.size() < CommitDepth + 2)
      fail($sformatf("%0d resends after the lines freed, expected 2",
                     resend_log.size() - CommitDepth));
    else if (resend_log[CommitDepth] != p || resend_log[CommitDepth+1] != q)
      fail($sformatf("resends after the lines freed went to %0d, %0d, expected parked %0d first",
                     resend_log[CommitDepth], resend_log[CommitDepth+1], p));
    wait_quiet();

    // retirement followed the shuffled loads, not the request order
    if (retire_log.size() != CommitDepth + 2)
      fail($sformatf("%0d writers retired, expected %0d", retire_log.size(), CommitDepth + 2));
    else begin
      bit same = 1;
      for (int k = 0; k < CommitDepth; k++) if (retire_log[k] != resend_log[k]) same = 0;
      if (same) fail("loads were shuffled but the writers retired in request order");
    end

    // a second round reuses lines freed in any order, with random load delays
    commit_delay_max = 12;
    resend_ready_pct = 70;
    w.delete();
    for (int k = 0; k < 40; k++) begin
      int t;
      do_alloc((k % 5 == 0) ? D2hRdOwnNoData : D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(100 + k),
               k % NumPorts, 20 + k, t);
      w.push_back(t);
    end
    foreach (w[k]) wait_issued(w[k]);
    foreach (w[k]) begin
      send_go(w[k], (model[w[k]].opcode == D2hRdOwnNoData || k % 2) ? MesiE : MesiM);
      if (model[w[k]].opcode != D2hRdOwnNoData) begin
        send_half(w[k], 0);
        send_half(w[k], 1);
      end
      if (chance(50)) tick();
    end
    wait_quiet(8000);
    commit_delay_max = 3;
    fill_done_max    = 6;
  endtask

  // ownership reads: GO-E and GO-M install, GO-I fails, GO-S is illegal
  task automatic test_own_read();
    mesi_e states[4] = '{MesiE, MesiM, MesiI, MesiS};
    int    idx   [4];
    int    answers = parked_answers;

    // one at a time, a snoop parked on the GO-E read
    foreach (states[k]) begin
      do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, pick_addr(70 + k), k % NumPorts, 30 + k, idx[k]);
      wait_issued(idx[k]);
      op_log.delete();
      send_go(idx[k], states[k]);
      tick(6);
      if (k == 0) park_snoop(idx[k], 12, SnpData);
      send_half(idx[k], 1);
      send_half(idx[k], 0);
      wait_free(idx[k]);
      check_own_read(idx[k], states[k], k == 0);
    end
    if (parked_answers != answers + 1) fail("parked snoop on the ownership read not seen at T2");

    // all four together, halves ahead of GO
    op_log.delete();
    foreach (states[k])
      do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, pick_addr(80 + k), k % NumPorts, 40 + k, idx[k]);
    foreach (states[k]) wait_issued(idx[k]);
    foreach (states[k]) begin
      send_half(idx[k], 0);
      send_half(idx[k], 1);
    end
    tick(20);
    foreach (states[k]) send_go(idx[k], states[k]);
    foreach (states[k]) wait_free(idx[k]);
    foreach (states[k]) check_own_read(idx[k], states[k], 0);
    wait_quiet();
  endtask

  task automatic check_own_read(int idx, mesi_e state, bit parked);
    bit    err_exp = (state inside {MesiI, MesiS});
    int    found = 0;
    string who = $sformatf("ownership read %0d with GO-%s", idx, state.name());
    foreach (op_log[k]) begin
      if (op_log[k].idx == trk_idx_t'(idx) && op_log[k].kind == TrkOpComplete) begin
        found++;
        if (op_log[k].opcode != D2hRdOwn || op_log[k].write)
          fail($sformatf("%s: completion opcode %0d write %0d", who, op_log[k].opcode,
                         op_log[k].write));
        if (op_log[k].go_err != err_exp)
          fail($sformatf("%s: go_err %0d, expected %0d", who, op_log[k].go_err, err_exp));
        else if (!err_exp && op_log[k].go_state != state)
          fail($sformatf("%s: go_state %0d", who, op_log[k].go_state));
        if (op_log[k].urgent != parked)
          fail($sformatf("%s: urgent %0d, expected %0d", who, op_log[k].urgent, parked));
      end
    end
    if (found != 1) fail($sformatf("%s: %0d completions, expected 1", who, found));
    if (model[idx].resend_seen) fail($sformatf("%s: asked for a resend", who));
    if (model[idx].written != 2'b11 || (!err_exp && model[idx].rb_taken != 2'b11))
      fail($sformatf("%s: halves written %b, in the read buffer %b", who, model[idx].written,
                     model[idx].rb_taken));
  endtask

  // writes ended by GO-I or an illegal GO ask for no resend
  task automatic test_write_go_i();
    int    w     [3];
    mesi_e state [3] = '{MesiI, MesiI, MesiS};
    op_log.delete();
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(110), 0, 70, w[0]);
    do_alloc(D2hRdOwnNoData, 1, 1, 0, -1, 0, 0, pick_addr(111), 1, 71, w[1]);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(112), 2, 72, w[2]);
    foreach (w[k]) wait_issued(w[k]);

    // GO first, then the halves one by one
    send_go(w[0], MesiI);
    tick(10);
    send_half(w[0], 0);
    tick(10);
    send_half(w[0], 1);
    send_go(w[1], MesiI);

    // a half, the illegal GO-S, then the last half
    send_half(w[2], 1);
    tick(4);
    send_go(w[2], MesiS);
    tick(10);
    send_half(w[2], 0);
    foreach (w[k]) wait_free(w[k]);

    foreach (w[k]) begin
      int found = 0;
      foreach (op_log[j]) begin
        if (op_log[j].idx == trk_idx_t'(w[k]) && op_log[j].kind == TrkOpComplete) begin
          found++;
          if (!op_log[j].go_err || !op_log[j].write)
            fail($sformatf("write %0d with GO-%s completed with go_err %0d write %0d", w[k],
                           state[k].name(), op_log[j].go_err, op_log[j].write));
        end
      end
      if (found != 1) fail($sformatf("write %0d with GO-%s: %0d completions", w[k],
                                     state[k].name(), found));
      if (model[w[k]].resend_seen) fail($sformatf("write %0d with GO-%s asked for a resend", w[k],
                                                  state[k].name()));
    end
    wait_quiet();
  endtask

  // the park record is visible in the status of the queried tracker
  task automatic query(int idx);
    query_override = 1'b1;
    query_next     = trk_idx_t'(idx);
    tick();
  endtask

  task automatic expect_park(int idx, bit parked, int slot, h2d_req_op_e opcode);
    query(idx);
    if (!status.live) fail($sformatf("status of live tracker %0d not live", idx));
    if (status.parked != parked)
      fail($sformatf("status of tracker %0d parked %0d, expected %0d", idx, status.parked, parked));
    else if (parked && (status.snp_slot != snp_slot_t'(slot) || status.snp_op != opcode))
      fail($sformatf("status of tracker %0d names slot %0d op %0d, expected slot %0d op %0d", idx,
                     status.snp_slot, status.snp_op, slot, opcode));
  endtask

  task automatic test_park_status();
    int t        [3];
    int filler   [$];
    int answers = parked_answers;
    op_hold = 1'b1;
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, pick_addr(90), 0, 60, t[0]);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(91), 1, 61, t[1]);
    do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, pick_addr(92), 2, 62, t[2]);
    foreach (t[k]) wait_issued(t[k]);
    send_go(t[0], MesiE);
    send_go(t[1], MesiS);
    send_go(t[2], MesiM);
    tick(10);
    foreach (t[k]) expect_park(t[k], 0, 0, SnpData);

    park_snoop(t[0], 5, SnpInv);
    expect_park(t[0], 1, 5, SnpInv);
    expect_park(t[1], 0, 0, SnpData);
    park_snoop(t[1], 31, SnpData);
    park_snoop(t[2], 0, SnpCur);
    tick(3);
    expect_park(t[2], 1, 0, SnpCur);
    expect_park(t[0], 1, 5, SnpInv);
    expect_park(t[1], 1, 31, SnpData);

    // the record stays through the halves, then the completions read it at T2
    foreach (t[k]) begin
      send_half(t[k], 0);
      send_half(t[k], 1);
    end
    tick(40);
    foreach (t[k]) expect_park(t[k], 1, (k == 0) ? 5 : (k == 1) ? 31 : 0,
                               (k == 0) ? SnpInv : (k == 1) ? SnpData : SnpCur);
    query_override = 1'b0;
    op_hold        = 1'b0;
    wait_quiet();
    if (parked_answers != answers + 3)
      fail($sformatf("%0d parked snoops read at T2, expected 3", parked_answers - answers));

    // a reused index starts without a park
    op_hold = 1'b1;
    for (int n = 0; n < TrkPerBank; n++) begin
      int f;
      do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(n), n % NumPorts, n, f);
      filler.push_back(f);
    end
    foreach (t[k]) expect_park(t[k], 0, 0, SnpData);
    query_override = 1'b0;
    op_hold        = 1'b0;
    foreach (filler[n]) wait_issued(filler[n]);
    foreach (filler[n]) finish_read(filler[n], MesiS);
    wait_quiet(8000);
  endtask

  // a snoop presented to the bank finds the owning tracker and parks at once
  task automatic expect_probe(line_addr_t addr, int idx, string what);
    probe_override = 1'b1;
    probe_next     = addr;
    tick();
    if (idx < 0 && probe_hit)
      fail($sformatf("probe %s hit tracker %0d, expected a miss", what, probe_idx));
    else if (idx >= 0 && (!probe_hit || probe_idx != trk_idx_t'(idx)))
      fail($sformatf("probe %s gave hit %0d tracker %0d, expected tracker %0d", what, probe_hit,
                     probe_idx, idx));
  endtask

  task automatic direct_park(int idx, int slot, h2d_req_op_e opcode);
    wait_owned(idx);
    dpark_next.idx    = trk_idx_t'(idx);
    dpark_next.slot   = snp_slot_t'(slot);
    dpark_next.opcode = opcode;
    dpark_req         = 1'b1;
    tick();
  endtask

  task automatic test_park_direct();
    int r;
    int w;
    int o;
    int c;
    int head;
    int tail;
    int answers = parked_answers;
    line_addr_t la = pick_addr(120);
    op_hold = 1'b1;
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, la, 0, 80, r);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, la + 4, 1, 81, w);
    do_alloc(D2hRdOwn, 0, 1, 0, -1, 0, 0, la + 8, 2, 82, o);
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 0, 0, la + 12, 3, 83, c);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, la + 16, 0, 84, head);
    do_alloc(D2hRdShared, 0, 1, 1, head, 0, 0, la + 16, 1, 85, tail);
    wait_issued(r);
    wait_issued(w);
    wait_issued(o);
    wait_issued(c);
    wait_issued(head);

    // no GO, no owner
    expect_probe(la, -1, "of a read before GO");
    expect_probe(la + 4, -1, "of a write before GO");
    expect_probe(la + 16, -1, "of a chain before its head's GO");

    send_go(r, MesiS);
    send_go(w, MesiE);
    send_go(o, MesiM);
    send_go(head, MesiM);
    send_half(c, 0);
    tick(8);
    expect_probe(la, r, "of a read after GO-S");
    expect_probe(la + 4, w, "of a write after GO-E");
    expect_probe(la + 8, o, "of an ownership read after GO-M");
    expect_probe(la + 12, -1, "of a RdCurr tracker");
    expect_probe(la + 16, head, "of a chain head after GO");
    expect_probe(la + 20, -1, "of an idle line");

    // parked trackers are found no more, and keep the record to T2
    direct_park(r, 7, SnpData);
    expect_probe(la, -1, "of a read with a parked snoop");
    direct_park(w, 8, SnpInv);
    direct_park(head, 9, SnpCur);
    expect_probe(la + 4, -1, "of a write with a parked snoop");
    expect_probe(la + 16, -1, "of a chain head with a parked snoop");
    expect_park(r, 1, 7, SnpData);
    expect_park(w, 1, 8, SnpInv);
    expect_park(head, 1, 9, SnpCur);
    query_override = 1'b0;

    // a completion held at the arbiter still owns the line
    send_half(r, 0);
    send_half(w, 1);
    send_half(o, 0);
    send_half(head, 1);
    send_half(r, 1);
    send_half(w, 0);
    send_half(o, 1);
    send_half(head, 0);
    send_half(c, 1);
    tick(40);
    expect_probe(la + 8, o, "of an ownership read whose completion waits");
    probe_override = 1'b0;
    op_hold = 1'b0;
    wait_free(r);
    wait_free(w);
    wait_free(o);
    wait_free(head);
    if (parked_answers != answers + 3)
      fail($sformatf("%0d directly parked snoops read at T2, expected 3",
                     parked_answers - answers));

    // the successor replays and owns the line after its own GO
    wait_issued(tail);
    expect_probe(la + 16, -1, "of a replayed successor before its GO");
    send_go(tail, MesiS);
    tick(8);
    expect_probe(la + 16, tail, "of a replayed successor after its GO");
    probe_override = 1'b0;
    send_half(tail, 0);
    send_half(tail, 1);
    wait_quiet();
    if (probe_hits == 0) fail("no probe hit was checked");
  endtask

  task automatic expect_rdcurr(line_addr_t addr, bit hit, string what, int idx = -1);
    rdcurr_override = 1'b1;
    rdcurr_next     = addr;
    tick(2);
    if (rdcurr_hit !== hit)
      fail($sformatf("RdCurr lookup %s gave %0d, expected %0d", what, rdcurr_hit, hit));
    else if (hit && idx >= 0 && rdcurr_idx !== trk_idx_t'(idx))
      fail($sformatf("RdCurr lookup %s named tracker %0d, expected %0d", what, rdcurr_idx, idx));
  endtask

  // RdCurr trackers without a way are found by line from allocation to retire
  task automatic test_rdcurr_lookup();
    int         c;
    int         v;
    int         r;
    int         w;
    int         hits = rdcurr_hits;
    line_addr_t la = pick_addr(140);
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 0, 0, la, 0, 90, c);
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 1, 5, la + 4, 1, 91, v);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, la + 8, 2, 92, r);
    do_alloc(D2hRdOwn, 1, 1, 0, -1, 0, 0, la + 12, 3, 93, w);
    expect_rdcurr(la, 1, "of a RdCurr");
    expect_rdcurr(la + 4, 1, "of a RdCurr waiting for its victim entry");
    expect_rdcurr(la + 8, 0, "of an allocating read");
    expect_rdcurr(la + 12, 0, "of a write");
    expect_rdcurr(la + 16, 0, "of an idle line");

    wait_issued(c);
    wait_issued(r);
    wait_issued(w);
    expect_rdcurr(la, 1, "of a sent RdCurr");
    send_half(c, 1);
    tick(8);
    expect_rdcurr(la, 1, "of a RdCurr with one half");
    send_half(c, 0);
    wait_free(c);
    expect_rdcurr(la, 0, "of a retired RdCurr");

    release_req  = 1'b1;
    release_next = 4'd5;
    wait_issued(v);
    expect_rdcurr(la + 4, 1, "of a RdCurr sent after its victim entry");
    send_half(v, 0);
    send_half(v, 1);
    send_go(r, MesiS);
    send_half(r, 0);
    send_half(r, 1);
    send_go(w, MesiM);
    send_half(w, 0);
    send_half(w, 1);
    wait_free(v);
    expect_rdcurr(la + 4, 0, "of a retired RdCurr");
    rdcurr_override = 1'b0;
    wait_quiet();
    if (rdcurr_hits == hits) fail("no RdCurr lookup hit was checked");
  endtask

  // heads held behind a RdCurr without a way send after its retire
  task automatic test_rdcurr_held();
    int         c;
    int         h;
    int         s;
    int         hits = rdcurr_hits;
    line_addr_t la = pick_addr(150);

    // allocating head and a chained write behind it
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 0, 0, la, 0, 40, c);
    do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, la, 1, 41, h, 0, 1, c);
    do_alloc(D2hRdOwn, 1, 1, 1, h, 0, 0, la, 2, 42, s);
    expect_rdcurr(la, 1, "of a RdCurr with a held head", c);
    wait_issued(c);
    check_not_issued(h, 60);
    if (model[h].issued || model[s].issued) fail("a tracker of the line sent beside its RdCurr");
    send_half(c, 1);
    send_half(c, 0);
    wait_free(c);
    expect_rdcurr(la, 0, "of a retired RdCurr");
    wait_issued(h);
    if (model[s].issued) fail("chained write sent ahead of its head");
    send_go(h, MesiS);
    send_half(h, 0);
    send_half(h, 1);
    wait_free(h);
    wait_issued(s);
    send_go(s, MesiM);
    send_half(s, 0);
    send_half(s, 1);
    wait_free(s);

    // A RdCurr head with a way, behind a RdCurr that waits for a victim
    // entry. Only the first one is woken by the release.
    do_alloc(D2hRdCurr, 0, 0, 0, -1, 1, 4, la + 4, 0, 43, c);
    do_alloc(D2hRdCurr, 0, 1, 0, -1, 0, 4, la + 4, 1, 44, h, 0, 1, c);
    expect_rdcurr(la + 4, 1, "of a RdCurr waiting for its victim entry", c);
    check_not_issued(c, 20);
    release_req  = 1'b1;
    release_next = 4'd4;
    wait_issued(c);
    check_not_issued(h, 40);
    if (model[h].issued) fail("held RdCurr head woken by a victim release");
    send_half(c, 0);
    send_half(c, 1);
    wait_free(c);
    wait_issued(h);
    if (model[h].issued && model[h].opcode != D2hRdCurr) fail("held RdCurr head sent another opcode");
    send_half(h, 1);
    send_half(h, 0);
    wait_free(h);
    rdcurr_override = 1'b0;
    wait_quiet();
    if (rdcurr_hits == hits) fail("no RdCurr lookup hit was checked");
  endtask

  // one D2H request, one GO and two halves per cycle
  task automatic test_rate();
    int     idx   [$];
    longint start;
    int     n;
    req_ready_pct    = 0;
    fill_ready_pct   = 100;
    rb_ready_pct     = 100;
    resend_ready_pct = 100;
    op_ready_pct     = 100;
    for (int k = 0; k < TrkPerBank; k++) begin
      int t;
      do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(k), k % NumPorts, k, t);
      idx.push_back(t);
    end
    start         = cycle;
    req_ready_pct = 100;
    foreach (idx[k]) wait_issued(idx[k]);
    if (cycle - start > TrkPerBank + 8)
      fail($sformatf("64 D2H requests took %0d cycles", cycle - start));

    start = cycle;
    foreach (idx[k]) begin
      send_go(idx[k], MesiS);
      send_half(idx[k], 0, 0);
      send_half(idx[k], 1, 1);
    end
    n = 0;
    while (rsp_queue.size() > 0 || data_queue[0].size() > 0 || data_queue[1].size() > 0) begin
      tick();
      if (++n > 1000) break;
    end
    if (cycle - start > TrkPerBank + 8)
      fail($sformatf("64 GOs and 128 halves took %0d cycles", cycle - start));
    wait_quiet();
    check_live_count("after rate");
  endtask

  // reset in mid-traffic, then an allocation and a GO in the first cycle
  task automatic test_reset();
    int idx[$];
    int t;
    for (int k = 0; k < 24; k++) begin
      do_alloc((k % 3 == 0) ? D2hRdOwn : D2hRdShared, k % 3 == 0, 1, 0, -1, k % 5 == 0,
               k % NumVictims, pick_addr(k), k % NumPorts, k, t);
      idx.push_back(t);
    end
    tick(10);
    foreach (idx[k])
      if (k % 2 == 0) begin
        send_go(idx[k], model[idx[k]].a.write ? MesiE : MesiS);
        send_half(idx[k], 0);
      end
    tick(6);

    // asynchronous assertion between edges
    #1;
    rst_n = 1'b0;
    reset_model();
    tick(4);
    if (live_count != 0) fail($sformatf("live_count_o %0d in reset", live_count));

    // release just after a rising edge, so the next edge is the first one
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    send_go(7, MesiS);
    alloc_next         = '0;
    alloc_next.opcode  = D2hRdShared;
    alloc_next.issue   = 1'b1;
    alloc_next.addr    = pick_addr(99);
    alloc_next.has_way = 1'b1;
    alloc_next.buf_idx = 6'd9;
    alloc_req          = 1'b1;
    tick(20);
    if (alloc_req) fail("no free tracker offered after reset");
    t = alloc_done_idx;
    if (live_count != 1)
      fail($sformatf("live_count_o %0d after reset and one allocation", live_count));
    wait_issued(t);
    send_go(t, MesiS);
    send_half(t, 1);
    send_half(t, 0);
    wait_quiet();
    check_live_count("after reset");
  endtask

  // host answers a request as soon as it is sent
  task automatic answer_issue(int idx);
    d2h_req_op_e opcode = model[idx].opcode;
    if (opcode != D2hRdCurr) send_go(idx, (opcode == D2hRdShared) ? MesiS : MesiE);
    if (opcode != D2hRdOwnNoData) begin
      send_half(idx, 0);
      send_half(idx, 1);
    end
  endtask

  // Retire an issued read of a full slice and allocate again, which must
  // land on the same index. Buffer lines 16 and up keep clear of the fill.
  task automatic reuse(int idx, bit vb_wait, int vb_idx);
    int t;
    send_go(idx, MesiS);
    send_half(idx, 0);
    send_half(idx, 1);
    wait_free(idx);
    do_alloc(D2hRdShared, 0, 1, 0, -1, vb_wait, vb_idx, pick_addr(idx), idx % NumPorts,
             16 + idx / NumPorts, t);
    if (t != idx) fail($sformatf("allocation took tracker %0d, the only free one is %0d", t, idx));
  endtask

  // Tracker last issues alone, then every tracker of ready wakes in one cycle
  // on the release of one victim entry. A tracker of ready may equal last,
  // which then issues again from a new allocation on its index.
  task automatic issue_turn(int last, int ready[$], int vb_idx);
    int expected[$];
    int n = 0;
    foreach (ready[k]) if (ready[k] != last) reuse(ready[k], 1, vb_idx);
    reuse(last, 0, 0);
    wait_issued(last);
    foreach (ready[k]) if (ready[k] == last) reuse(last, 1, vb_idx);
    tick(10);
    if (issue_log.size() == 0 || issue_log[$] != last) begin
      fail($sformatf("tracker %0d was not the last to issue", last));
      return;
    end

    issue_log.delete();
    release_req  = 1'b1;
    release_next = vic_idx_t'(vb_idx);
    while (issue_log.size() < ready.size()) begin
      tick();
      if (++n > 200) break;
    end
    expected = ready;
    expected.sort() with ((item - last - 1 + TrkPerBank) % TrkPerBank);
    if (issue_log != expected)
      fail($sformatf("after tracker %0d, ready trackers %s issued as %s, expected %s", last,
                     list(ready), list(issue_log), list(expected)));
  endtask

  function automatic string list(int items[$]);
    string text = "";
    foreach (items[k]) text = {text, (k > 0) ? " " : "", $sformatf("%0d", items[k])};
    return text;
  endfunction

  // round robin issue order by index, the pick starting after the last issue
  task automatic test_fair();
    int idx[$];
    int opened;

    // full slice of reads waiting for their GO
    req_ready_pct = 100;
    for (int n = 0; n < TrkPerBank; n++) begin
      int t;
      do_alloc(D2hRdShared, 0, 1, 0, -1, 0, 0, pick_addr(n), n % NumPorts, n / NumPorts, t);
      idx.push_back(t);
    end
    foreach (idx[n]) wait_issued(idx[n]);

    issue_turn(10, '{3, 12}, 1);
    issue_turn(10, '{3, 10, 12}, 2);
    issue_turn(62, '{0, 40, 62, 63}, 3);
    issue_turn(0, '{0, 1, 63}, 4);
    issue_turn(33, '{5, 32, 34, 60}, 5);
    for (int i = 0; i < TrkPerBank; i++)
      if (model[i].live) begin
        send_go(i, MesiS);
        send_half(i, 0);
        send_half(i, 1);
      end
    wait_quiet();

    // continuous demand with the slice full and requests taken slowly
    req_ready_pct = 35;
    auto_answer   = 1'b1;
    opened        = fair_checks;
    for (int n = 0; n < 1500; n++) begin
      int t;
      int port;
      int line;
      bit curr = chance(30);
      free_line(port, line);
      do_alloc(curr ? D2hRdCurr : D2hRdShared, 0, !curr, 0, -1, 0, 0, pick_addr(n), port, line, t);
    end
    wait_quiet();
    auto_answer = 1'b0;
    if (fair_checks == opened) fail("no issue was checked against a waiting tracker");
    $display("fair: %0d turn checks, at most %0d other trackers issued ahead of a waiting one",
             fair_checks, worst_wait);
    check_live_count("after fair");
  endtask

  // a read buffer line that no live read holds
  function automatic void free_line(output int port, output int line);
    for (int c = $urandom_range(255), n = 0; n < 256; c = (c + 1) % 256, n++) begin
      bit used = 0;
      port = c % NumPorts;
      line = c / NumPorts;
      for (int i = 0; i < TrkPerBank; i++)
        if (model[i].live && !model[i].a.write && model[i].a.port == port &&
            model[i].a.buf_idx == buf_idx_t'(line))
          used = 1;
      if (!used) return;
    end
  endfunction

  // random mix with backpressure everywhere
  task automatic test_random();
    req_ready_pct    = 40;
    fill_ready_pct   = 50;
    rb_ready_pct     = 50;
    resend_ready_pct = 50;
    op_ready_pct     = 40;
    fill_done_max    = 8;
    test_interleave();
    test_chain();
    test_resend();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "orders";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose            = $test$plusargs("VERBOSE");

    errors             = 0;
    cycle              = 0;
    last_progress      = 0;
    released_at        = 0;
    req_ready_pct      = 80;
    fill_ready_pct     = 80;
    rb_ready_pct       = 80;
    resend_ready_pct   = 80;
    op_ready_pct       = 80;
    fill_done_max      = 6;
    commit_delay_max   = 3;
    commit_hold        = 0;
    port_busy          = 0;
    port_urgent_cycles = 0;
    trace_resend       = 0;
    trace_op           = 0;
    displaced          = 0;
    resend_cause       = 0;
    waiter_prev        = 0;
    parked_answers     = 0;
    flush_q            = 0;
    flush_age          = 0;
    idle_age           = FlushHold;
    last_may_cycle     = -1000;
    flag_high_checks   = 0;
    flag_low_checks    = 0;
    for (int k = 0; k < CommitDepth; k++) commit_owner[k] = -1;
    op_hold            = 0;
    resend_hold        = 0;
    fill_done_hold     = 0;
    alloc_req          = 0;
    release_with_alloc = 0;
    release_req        = 0;
    park_req           = 0;
    dpark_req          = 0;
    probe_override     = 0;
    probe_hits         = 0;
    query_override     = 0;
    rdcurr_override    = 0;
    rdcurr_hits        = 0;
    auto_answer        = 0;
    fair_checks        = 0;
    worst_wait         = 0;
    req_offer_start    = 0;
    flush              = '0;
    for (int i = 0; i < TrkPerBank; i++) begin
      model[i].live = 0;
      model[i].succ = -1;
      model[i].plan = PlanIssue;
      ready_since[i] = -1;
    end

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "orders":       test_orders();
      "interleave":   test_interleave();
      "full":         test_full();
      "errors":       test_errors();
      "chain":        test_chain();
      "chain_rdcurr": test_chain_rdcurr();
      "vb_wait":      test_vb_wait();
      "park":         test_park();
      "resend":       test_resend();
      "resend16":     test_resend16();
      "resend_raise": test_resend_raise();
      "op_displace":  test_op_displace();
      "displace_bound": test_displace_bound();
      "own_read":     test_own_read();
      "park_status":  test_park_status();
      "write_go_i":   test_write_go_i();
      "park_direct":  test_park_direct();
      "rdcurr_lookup": test_rdcurr_lookup();
      "rdcurr_held":  test_rdcurr_held();
      "inrange":      test_inrange();
      "rate":         test_rate();
      "reset":        test_reset();
      "random":       test_random();
      "fair":         test_fair();
      default:        fail({"unknown test ", test_name});
    endcase

    tick(10);
    if (err_expected.size() != 0)
      fail($sformatf("%0d expected errors not reported", err_expected.size()));
    for (int i = 0; i < TrkPerBank; i++)
    if (issue_count[i] > 1) fail($sformatf("tracker %0d issued %0d times", i, issue_count[i]));
    if (errors == 0) $display("PASS trk %s seed %0d cycles %0d", test_name, seed, cycle);
    else $display("FAIL trk %s seed %0d errors %0d", test_name, seed, errors);
    $finish;
  end

  // watchdog
  always @(negedge clk) begin
    if (cycle > CycleLimit || (rst_n && cycle - last_progress > IdleLimit && cycle > IdleLimit)) begin
      $display("FAIL trk %s seed %0d watchdog at cycle %0d", test_name, seed, cycle);
      $finish;
    end
  end

endmodule

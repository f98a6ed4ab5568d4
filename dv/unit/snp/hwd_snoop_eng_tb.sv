// =============================================================================
// hwd_snoop_eng_tb.sv : snoop engine unit testbench
// =============================================================================

module hwd_snoop_eng_tb;
  import hwd_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned IdleLimit = 3000;
  localparam int unsigned T2Distance = 2;
  localparam int unsigned D2Distance = 2;
  localparam int unsigned RspDelayMax = 4;
  localparam int unsigned DataDelayMax = 3;
  localparam int unsigned DupLimit = 8;

  typedef enum int {
    OutNone,
    OutCache,
    OutVictim,
    OutPark,
    OutParkNow
  } outcome_e;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       req_valid;
  logic                       req_ready;
  h2d_req_t                   req;
  logic                       slot_free;
  logic        [NumBanks-1:0] op_valid;
  logic        [NumBanks-1:0] op_ready;
  snp_op_t     [NumBanks-1:0] op;
  logic        [NumBanks-1:0] op_park;
  logic        [NumBanks-1:0] backlog;
  logic        [NumBanks-1:0] result_valid;
  snp_result_t [NumBanks-1:0] result;
  logic        [NumBanks-1:0] retire_valid;
  trk_idx_t    [NumBanks-1:0] retire_idx;
  logic        [NumBanks-1:0] line_valid;
  data_out_t   [NumBanks-1:0] line;
  vic_idx_t                   vb_rd_idx;
  vb_line_t                   vb_rd_line;
  logic                       rsp_valid;
  logic                       rsp_ready;
  d2h_rsp_t                   rsp;
  logic                       data_valid;
  logic                       data_ready;
  d2h_data_t                  data;
  logic        [  SnpSlotW:0] live_count;
  err_evt_t                   err;

  hwd_snoop_eng u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .h2d_req_valid_i (req_valid),
      .h2d_req_ready_o (req_ready),
      .h2d_req_i       (req),
      .slot_free_o     (slot_free),
      .op_valid_o      (op_valid),
      .op_ready_i      (op_ready),
      .op_o            (op),
      .op_park_i       (op_park),
      .backlog_o       (backlog),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .retire_valid_i  (retire_valid),
      .retire_idx_i    (retire_idx),
      .line_valid_i    (line_valid),
      .line_i          (line),
      .vb_rd_idx_o     (vb_rd_idx),
      .vb_rd_line_i    (vb_rd_line),
      .d2h_rsp_valid_o (rsp_valid),
      .d2h_rsp_ready_i (rsp_ready),
      .d2h_rsp_o       (rsp),
      .d2h_data_valid_o(data_valid),
      .d2h_data_ready_i(data_ready),
      .d2h_data_o      (data),
      .live_count_o    (live_count),
      .err_o           (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Snoop model
  // ===========================================================================

  typedef struct {
    h2d_req_t    msg;
    int          bank;
    longint      accepted;
    bit          presented;
    bit          in_pipe;
    bit          parked;
    longint      result_at;
    longint      rsp_at;
    int          trk;
    bit          has_result;
    d2h_rsp_op_e rsp_op;
    bit          with_data;
    bit          from_victim;
    int          vic_idx;
    line_t       line_data;
    bit          line_known;
    bit          rsp_sent;
    bit          data_sent;
    bit          done;
    int          slot;
    longint      presented_at;
    longint      done_at;
    bit          overlap_seen;
  } snoop_t;

  snoop_t      snoops           [           $];
  int          by_uqid          [int];

  // plan for each snoop, keyed by UQID. A parked snoop is answered with its
  // second plan by the completion of its tracker.
  outcome_e    plan_first       [int];
  outcome_e    plan_again       [int];
  int          plan_trk         [int];
  int          plan_vic         [int];

  line_t       vb_data          [  NumVictims];
  bit          vb_valid         [  NumVictims];

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  int          errors;
  longint      cycle;
  longint      last_progress;
  bit          verbose;

  int          op_ready_pct     [    NumBanks];
  int          rsp_ready_pct;
  int          data_ready_pct;
  int          retire_noise_pct;

  h2d_req_t    send_queue       [           $];
  int          live;
  int          freed;
  int          completed;
  int          err_dup_expected [           $];
  int          data_ok;
  int          worst_latency;
  int          worst_gap;

  typedef struct {
    longint  due;
    int      bank;
    int      snoop;
    snp_op_t op;
  } t2_item_t;

  t2_item_t t2_queue[$];

  typedef struct {
    longint due;
    int     bank;
    int     sdb;
    line_t  data;
  } d2_item_t;

  d2_item_t d2_queue[$];

  typedef struct {
    longint due;
    int     snoop;
  } answer_item_t;

  answer_item_t                answer_queue    [       $];

  int                          bank_order      [NumBanks] [$];
  int                          result_snoop    [NumBanks];
  bit                          hold_answer;
  int                          answer_delay_max;
  bit                          check_delay;
  int                          answer_log      [       $];
  int                          rsp_log         [       $];

  logic         [NumBanks-1:0] op_valid_q;
  snp_op_t      [NumBanks-1:0] op_q;
  logic         [NumBanks-1:0] op_ready_q;
  logic                        rsp_valid_q;
  d2h_rsp_t                    rsp_q;
  logic                        rsp_ready_q;
  logic                        data_valid_q;
  d2h_data_t                   data_q;
  logic                        data_ready_q;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic line_t rand_line();
    line_t l;
    for (int k = 0; k < LineW / 32; k++) l[32*k+:32] = $urandom();
    return l;
  endfunction

  function automatic d2h_rsp_op_e pick_rsp(h2d_req_op_e opcode, bit with_data, bit from_victim);
    if (from_victim) begin
      if (opcode == SnpCur) return with_data ? RspVFwdV : RspVHitV;
      return with_data ? RspIFwdM : RspIHitSE;
    end
    if (with_data) begin
      case (opcode)
        SnpData: return RspSFwdM;
        SnpInv:  return RspIFwdM;
        default: return RspVFwdV;
      endcase
    end
    case ($urandom_range(
        2
    ))
      0:       return RspIHitI;
      1:       return (opcode == SnpCur) ? RspVHitV : (opcode == SnpInv) ? RspIHitSE : RspSHitSE;
      default: return RspIHitI;
    endcase
  endfunction

  function automatic int count_results();
    int n = 0;
    foreach (snoops[k]) if (snoops[k].has_result) n++;
    return n;
  endfunction

  function automatic int count_parked();
    int n = 0;
    foreach (snoops[k]) if (snoops[k].parked && !snoops[k].has_result) n++;
    return n;
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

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
    result_valid = '0;
    result       = '0;
    retire_valid = '0;
    retire_idx   = '0;
    line_valid   = '0;
    line         = '0;
    op_park      = '0;
    if (!rst_n) begin
      req_valid  = 1'b0;
      req        = '0;
      op_ready   = '0;
      rsp_ready  = 1'b0;
      data_ready = 1'b0;
      return;
    end

    // T2 results
    for (int k = 0; k < t2_queue.size(); k++) begin
      if (t2_queue[k].due <= cycle) begin
        t2_item_t t = t2_queue[k];
        drive_result(t);
        t2_queue.delete(k);
        k--;
      end
    end

    // completions that answer parked snoops, in bank cycles without a snoop
    // result, with the tracker's retire pulse
    if (!hold_answer) begin
      for (int k = 0; k < answer_queue.size(); k++) begin
        int s = answer_queue[k].snoop;
        int b = snoops[s].bank;
        if (answer_queue[k].due <= cycle && !result_valid[b]) begin
          drive_answer(s);
          retire_valid[b] = 1'b1;
          retire_idx[b]   = trk_idx_t'(snoops[s].trk);
          answer_queue.delete(k);
          k--;
        end
      end
    end

    // D2 lines for the snoop data buffer
    for (int k = 0; k < d2_queue.size(); k++) begin
      if (d2_queue[k].due <= cycle && !line_valid[d2_queue[k].bank]) begin
        int b = d2_queue[k].bank;
        line_valid[b]   = 1'b1;
        line[b].dst     = DstSnoop;
        line[b].sdb_idx = sdb_idx_t'(d2_queue[k].sdb);
        line[b].port    = port_t'($urandom_range(NumPorts - 1));
        line[b].data    = d2_queue[k].data;
        d2_queue.delete(k);
        k--;
      end
    end

    // Lines for other consumers must be ignored. They often name the buffer
    // line of a live slot.
    for (int b = 0; b < NumBanks; b++) begin
      if (!line_valid[b] && chance(20)) begin
        line_valid[b]   = 1'b1;
        line[b].dst     = chance(50) ? DstPort : DstVictim;
        line[b].sdb_idx = sdb_idx_t'($urandom_range(SnpDataLines - 1));
        line[b].data    = rand_line();
        foreach (snoops[k])
          if (!snoops[k].done && snoops[k].slot >= 0 && chance(30))
            line[b].sdb_idx = sdb_idx_t'(snoops[k].slot);
      end
    end

    // retire pulses that answer nothing
    for (int b = 0; b < NumBanks; b++) begin
      if (!retire_valid[b] && chance(retire_noise_pct)) begin
        int t = 32 + $urandom_range(31);
        retire_valid[b] = 1'b1;
        retire_idx[b]   = trk_idx_t'(t);
      end
    end

    vb_rd_line.valid = vb_valid[vb_rd_idx];
    vb_rd_line.data  = vb_data[vb_rd_idx];

    req_valid        = (send_queue.size() > 0);
    req              = req_valid ? send_queue[0] : '0;
    for (int b = 0; b < NumBanks; b++) op_ready[b] = chance(op_ready_pct[b]);
    rsp_ready  = chance(rsp_ready_pct);
    data_ready = chance(data_ready_pct);
  endtask

  task automatic drive_result(t2_item_t t);
    int       s = t.snoop;
    int       b = t.bank;
    int       u = snoops[s].msg.uqid;
    outcome_e o = plan_first[u];
    result_snoop[b]       = s;
    result_valid[b]       = 1'b1;
    result[b].slot        = t.op.slot;
    result[b].park        = (o == OutPark);
    result[b].trk         = trk_idx_t'(plan_trk[u]);
    result[b].data        = (o == OutCache || o == OutVictim);
    result[b].from_victim = (o == OutVictim);
    result[b].vic_idx     = vic_idx_t'(plan_vic[u]);
    result[b].rsp         = pick_rsp(snoops[s].msg.opcode, result[b].data, result[b].from_victim);
    if (o == OutPark) result[b].rsp = RspIHitI;
  endtask

  // The completion answers from the state it installed, never from a victim.
  task automatic drive_answer(int s);
    int       b = snoops[s].bank;
    int       u = snoops[s].msg.uqid;
    outcome_e o = plan_again[u];
    result_snoop[b]       = s;
    result_valid[b]       = 1'b1;
    result[b].slot        = snp_slot_t'(snoops[s].slot);
    result[b].park        = 1'b0;
    result[b].trk         = trk_idx_t'(snoops[s].trk);
    result[b].data        = (o == OutCache);
    result[b].from_victim = 1'b0;
    result[b].vic_idx     = vic_idx_t'($urandom_range(NumVictims - 1));
    result[b].rsp         = pick_rsp(snoops[s].msg.opcode, result[b].data, 1'b0);
  endtask

  // ===========================================================================
  // Sampling
  // ===========================================================================

  bit                         fire_req;
  h2d_req_t                   fire_req_v;
  bit          [NumBanks-1:0] fire_op;
  snp_op_t                    fire_op_v    [NumBanks];
  bit          [NumBanks-1:0] fire_park;
  bit          [NumBanks-1:0] fire_result;
  snp_result_t                fire_result_v[NumBanks];
  int                         fire_result_s[NumBanks];
  bit                         fire_rsp;
  d2h_rsp_t                   fire_rsp_v;
  bit                         fire_data;
  d2h_data_t                  fire_data_v;
  bit                         fire_free;
  bit                         fire_err;
  err_evt_t                   fire_err_v;

  task automatic sample_outputs();
    fire_req    = 0;
    fire_op     = '0;
    fire_park   = '0;
    fire_result = '0;
    fire_rsp    = 0;
    fire_data   = 0;
    fire_free   = 0;
    fire_err    = 0;
    if (!rst_n) begin
      op_valid_q   = '0;
      rsp_valid_q  = 1'b0;
      data_valid_q = 1'b0;
      if (|op_valid || rsp_valid || data_valid || slot_free)
        fail("valid output high while in reset");
      return;
    end

    // victim buffer read port, combinational from the entry
    vb_rd_line.valid = vb_valid[vb_rd_idx];
    vb_rd_line.data  = vb_data[vb_rd_idx];

    for (int b = 0; b < NumBanks; b++) begin
      if (op_valid_q[b] && !op_ready_q[b] && (!op_valid[b] || op[b] != op_q[b]))
        fail($sformatf("bank %0d op dropped or changed before ready", b));
    end
    if (rsp_valid_q && !rsp_ready_q && (!rsp_valid || rsp != rsp_q))
      fail("d2h_rsp dropped or changed before ready");
    if (data_valid_q && !data_ready_q && (!data_valid || data != data_q))
      fail("d2h_data dropped or changed before ready");

    // one snoop per line at the banks, from presentation until its slot frees
    for (int b = 0; b < NumBanks; b++)
      if (op_valid[b])
        foreach (snoops[k])
          if (snoops[k].presented && !snoops[k].done && snoops[k].msg.addr == op[b].addr &&
              !snoops[k].overlap_seen) begin
            fail($sformatf("bank %0d presents a snoop to %h while uqid %0d to that line is live",
                           b, op[b].addr, snoops[k].msg.uqid));
            snoops[k].overlap_seen = 1;
          end

    for (int b = 0; b < NumBanks; b++)
      if (op_valid[b] && op[b].sdb_idx != sdb_idx_t'(op[b].slot))
        fail($sformatf("bank %0d presents slot %0d with snoop data line %0d", b, op[b].slot,
                       op[b].sdb_idx));

    // The bank takes a snoop with the park flag when the slice finds its
    // owning tracker. The flag goes with the handshake, so it is set here.
    for (int b = 0; b < NumBanks; b++) begin
      int w = waiting_snoop(b, op[b]);
      op_park[b] = op_valid[b] && op_ready[b] && w >= 0 &&
          plan_first[snoops[w].msg.uqid] == OutParkNow;
    end

    fire_req   = req_valid && req_ready;
    fire_req_v = req;
    for (int b = 0; b < NumBanks; b++) begin
      fire_park[b]        = op_park[b];
      fire_op[b]          = op_valid[b] && op_ready[b];
      fire_op_v[b]        = op[b];
      fire_result[b]      = result_valid[b];
      fire_result_v[b]    = result[b];
      fire_result_s[b]    = result_snoop[b];
    end
    fire_rsp    = rsp_valid && rsp_ready;
    fire_rsp_v  = rsp;
    fire_data   = data_valid && data_ready;
    fire_data_v = data;
    fire_free   = slot_free;
    fire_err    = err.valid;
    fire_err_v  = err;

    if (fire_req && live >= NumSnpSlots && !slot_free)
      fail($sformatf("snoop accepted with all 32 slots live (live_count_o %0d)", live_count));

    op_valid_q   = op_valid;
    op_q         = op;
    op_ready_q   = op_ready;
    rsp_valid_q  = rsp_valid;
    rsp_q        = rsp;
    rsp_ready_q  = rsp_ready;
    data_valid_q = data_valid;
    data_q       = data;
    data_ready_q = data_ready;
  endtask

  // ===========================================================================
  // Model updates
  // ===========================================================================

  task automatic apply_transfers();
    bit progress = 0;

    if (fire_req) begin
      snoop_t s;
      int     dup = 0;
      void'(send_queue.pop_front());
      s.msg         = fire_req_v;
      s.presented   = 0;
      s.in_pipe     = 0;
      s.parked      = 0;
      s.result_at   = 0;
      s.rsp_at      = 0;
      s.has_result  = 0;
      s.rsp_op      = RspIHitI;
      s.with_data   = 0;
      s.from_victim = 0;
      s.vic_idx     = 0;
      s.line_data   = '0;
      s.line_known  = 0;
      s.rsp_sent    = 0;
      s.data_sent   = 0;
      s.done        = 0;
      s.slot        = -1;
      s.presented_at = 0;
      s.done_at     = 0;
      s.overlap_seen = 0;
      s.bank        = fire_req_v.addr[BankW-1:0];
      s.accepted    = cycle;
      s.trk         = -1;
      foreach (snoops[k]) if (!snoops[k].done && snoops[k].msg.addr == fire_req_v.addr) dup = 1;
      if (dup) err_dup_expected.push_back(fire_req_v.uqid);
      snoops.push_back(s);
      by_uqid[fire_req_v.uqid] = snoops.size() - 1;
      bank_order[s.bank].push_back(snoops.size() - 1);
      live++;
      if (verbose)
        $display(
            "[%0d] accepted uqid %0d bank %0d, %0d live", cycle, fire_req_v.uqid, s.bank, live
        );
      progress = 1;
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (fire_op[b]) begin
        snp_op_t  o = fire_op_v[b];
        int       s = waiting_snoop(b, o);
        t2_item_t t;
        if (s < 0) begin
          bit again = 0;
          foreach (snoops[k])
            if (!snoops[k].done && snoops[k].parked && snoops[k].msg.addr == o.addr) again = 1;
          if (again) fail($sformatf("bank %0d presented parked snoop to %h again", b, o.addr));
          else fail($sformatf("bank %0d presented a snoop that is not waiting (addr %h)", b,
                              o.addr));
          continue;
        end
        if (o.addr[BankW-1:0] != b)
          fail($sformatf("bank %0d presented a snoop of bank %0d", b, o.addr[BankW-1:0]));
        if (snoops[s].presented)
          fail($sformatf("snoop uqid %0d presented twice", snoops[s].msg.uqid));

        // arrival order within the bank
        if (bank_order[b].size() == 0 || bank_order[b][0] != s)
          fail($sformatf("bank %0d presented snoop uqid %0d out of arrival order", b,
                         snoops[s].msg.uqid));
        else void'(bank_order[b].pop_front());

        foreach (snoops[k])
        if (k != s && !snoops[k].done && snoops[k].presented && snoops[k].slot == o.slot)
          fail($sformatf("slot %0d presented for two live snoops", o.slot));
        snoops[s].slot = o.slot;
        if (verbose)
          $display(
              "[%0d] bank %0d presents uqid %0d slot %0d sdb %0d",
              cycle,
              b,
              snoops[s].msg.uqid,
              o.slot,
              o.sdb_idx
          );
        snoops[s].presented    = 1;
        snoops[s].presented_at = cycle;
        if (fire_park[b]) park_snoop(s);
        else begin
          snoops[s].in_pipe = 1;
          t.due             = cycle + T2Distance - 1;
          t.bank            = b;
          t.snoop           = s;
          t.op              = o;
          t2_queue.push_back(t);
        end
        progress = 1;
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (fire_result[b]) begin
        snp_result_t r = fire_result_v[b];
        int          s = fire_result_s[b];
        snoops[s].in_pipe = 0;
        if (r.park) begin
          park_snoop(s);
        end else begin
          snoops[s].has_result  = 1;
          snoops[s].result_at   = cycle;
          snoops[s].rsp_op      = r.rsp;
          snoops[s].with_data   = r.data;
          snoops[s].from_victim = r.from_victim;
          snoops[s].vic_idx     = r.vic_idx;
          if (snoops[s].parked) answer_log.push_back(s);
          if (r.data && !r.from_victim) begin
            d2_item_t d;
            d.due  = cycle + D2Distance - 1;
            d.bank = b;
            d.sdb  = snoops[s].slot;
            d.data = rand_line();
            d2_queue.push_back(d);
            snoops[s].line_data  = d.data;
            snoops[s].line_known = 1;
          end else if (r.data) begin
            snoops[s].line_data  = vb_data[r.vic_idx];
            snoops[s].line_known = 1;
          end
        end
        progress = 1;
      end
    end

    if (fire_rsp) begin
      int s = by_uqid.exists(fire_rsp_v.uqid) ? by_uqid[fire_rsp_v.uqid] : -1;
      if (s < 0 || snoops[s].done)
        fail($sformatf("response for unknown uqid %0d", fire_rsp_v.uqid));
      else if (!snoops[s].has_result)
        fail($sformatf("response for uqid %0d before its result", fire_rsp_v.uqid));
      else if (snoops[s].rsp_sent) fail($sformatf("second response for uqid %0d", fire_rsp_v.uqid));
      else begin
        int lat = int'(cycle - snoops[s].accepted);
        if (fire_rsp_v.opcode != snoops[s].rsp_op)
          fail($sformatf(
               "uqid %0d response %0d, expected %0d",
               fire_rsp_v.uqid,
               fire_rsp_v.opcode,
               snoops[s].rsp_op
               ));
        for (int k = 0; k < s; k++)
        if (snoops[k].msg.addr == snoops[s].msg.addr && !snoops[k].rsp_sent)
          fail($sformatf("uqid %0d answered ahead of an older snoop to its line", fire_rsp_v.uqid));
        snoops[s].rsp_sent = 1;
        snoops[s].rsp_at   = cycle;
        if (snoops[s].parked) rsp_log.push_back(s);
        if (check_delay && cycle - snoops[s].result_at > RspDelayMax)
          fail($sformatf("uqid %0d response %0d cycles after its result", fire_rsp_v.uqid,
                         cycle - snoops[s].result_at));
        if (verbose)
          $display("[%0d] response uqid %0d opcode %0d", cycle, fire_rsp_v.uqid, fire_rsp_v.opcode);
        if (!snoops[s].parked && lat > worst_latency) worst_latency = lat;
        if (!snoops[s].with_data) finish_snoop(s);
      end
      progress = 1;
    end

    if (fire_data) begin
      int s = by_uqid.exists(fire_data_v.uqid) ? by_uqid[fire_data_v.uqid] : -1;
      if (s < 0 || snoops[s].done) fail($sformatf("data for unknown uqid %0d", fire_data_v.uqid));
      else if (!snoops[s].with_data || snoops[s].data_sent)
        fail($sformatf("unexpected data for uqid %0d", fire_data_v.uqid));
      else begin
        if (!snoops[s].rsp_sent)
          fail($sformatf("data for uqid %0d before its response", fire_data_v.uqid));
        if (fire_data_v.be != '1)
          fail($sformatf("data for uqid %0d without all byte enables", fire_data_v.uqid));
        if (fire_data_v.data != snoops[s].line_data)
          fail($sformatf("data for uqid %0d differs from its line", fire_data_v.uqid));
        else data_ok++;
        if (check_delay && snoops[s].rsp_sent && cycle - snoops[s].rsp_at > DataDelayMax)
          fail($sformatf("uqid %0d data %0d cycles after its response", fire_data_v.uqid,
                         cycle - snoops[s].rsp_at));
        snoops[s].data_sent = 1;
        if (snoops[s].rsp_sent) finish_snoop(s);
      end
      progress = 1;
    end

    if (fire_free) begin
      if (verbose) $display("[%0d] slot_free", cycle);
      freed++;
      live--;
      if (freed > completed) fail("slot_free_o pulsed with no finished snoop");
    end

    if (fire_err) begin
      int found = 0;
      if (fire_err_v.cls != ErrSnpDup)
        fail($sformatf("unexpected error class %0d", fire_err_v.cls));
      foreach (err_dup_expected[k])
      if (err_dup_expected[k] == fire_err_v.uqid && !found) begin
        err_dup_expected.delete(k);
        found = 1;
      end
      if (!found) fail($sformatf("ErrSnpDup for uqid %0d not expected", fire_err_v.uqid));
    end

    if (progress) last_progress = cycle;
  endtask

  // the oldest snoop of the bank that matches a presented op
  function automatic int waiting_snoop(int b, snp_op_t o);
    foreach (snoops[k])
      if (!snoops[k].done && !snoops[k].in_pipe && !snoops[k].has_result && !snoops[k].parked &&
          snoops[k].bank == b && snoops[k].msg.addr == o.addr && snoops[k].msg.opcode == o.opcode)
        return k;
    return -1;
  endfunction

  // a parked snoop waits for the completion of its tracker
  function automatic void park_snoop(int s);
    answer_item_t a;
    snoops[s].parked = 1;
    snoops[s].trk    = plan_trk[snoops[s].msg.uqid];
    a.due            = cycle + 1 + $urandom_range(answer_delay_max);
    a.snoop          = s;
    answer_queue.push_back(a);
    if (verbose)
      $display("[%0d] bank %0d parks uqid %0d", cycle, snoops[s].bank, snoops[s].msg.uqid);
  endfunction

  function automatic void finish_snoop(int s);
    snoops[s].done    = 1;
    snoops[s].done_at = cycle;
    completed++;
  endfunction

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  function automatic void reset_model();
    snoops.delete();
    by_uqid.delete();
    send_queue.delete();
    t2_queue.delete();
    d2_queue.delete();
    answer_queue.delete();
    answer_log.delete();
    rsp_log.delete();
    err_dup_expected.delete();
    for (int b = 0; b < NumBanks; b++) begin
      bank_order[b].delete();
    end
    live      = 0;
    freed     = 0;
    completed = 0;
  endfunction

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      #2;
    end
  endtask

  int next_uqid;

  function automatic line_addr_t addr_in(int b, int n);
    line_addr_t a;
    a = {$urandom(), $urandom()};
    a[BankW-1:0] = b[BankW-1:0];
    a[BankW+:12] = n[11:0];
    return a;
  endfunction

  // queue one snoop with its plan
  task automatic snoop(h2d_req_op_e opcode, line_addr_t addr, outcome_e first,
                       outcome_e again = OutNone, int trk = -1, int vic = 0);
    h2d_req_t m;
    m.opcode = opcode;
    m.uqid = uqid_t'(next_uqid);
    m.addr = addr;
    plan_first[next_uqid] = first;
    plan_again[next_uqid] = again;
    plan_trk[next_uqid] = trk;
    plan_vic[next_uqid] = vic;
    next_uqid++;
    send_queue.push_back(m);
  endtask

  function automatic outcome_e rand_outcome();
    case ($urandom_range(
        3
    ))
      0:       return OutNone;
      1:       return OutCache;
      2:       return OutVictim;
      default: return OutNone;
    endcase
  endfunction

  task automatic wait_all(int limit = 5000);
    int n = 0;
    while (send_queue.size() > 0 || completed < snoops.size() || freed < completed) begin
      tick();
      if (++n > limit) begin
        fail($sformatf(
             "snoops not finished: %0d sent, %0d answered, %0d slots freed",
             snoops.size(),
             completed,
             freed
             ));
        return;
      end
    end
    tick(5);
    if (live_count != live) fail($sformatf("live_count_o %0d, expected %0d", live_count, live));
  endtask

  task automatic set_all_ready(int pct);
    for (int b = 0; b < NumBanks; b++) op_ready_pct[b] = pct;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every opcode with each kind of answer
  task automatic test_basic();
    h2d_req_op_e ops[3] = '{SnpData, SnpInv, SnpCur};
    int n = 0;
    foreach (ops[k]) begin
      for (int o = 0; o < 3; o++) begin
        int b = n % NumBanks;
        vb_valid[n%NumVictims] = 1'b1;
        snoop(ops[k], addr_in(b, n), outcome_e'(o), OutNone, -1, n % NumVictims);
        n++;
        wait_all();
      end
    end
  endtask

  // arrival order kept per bank under random backpressure
  task automatic test_order();
    set_all_ready(30);
    rsp_ready_pct  = 60;
    data_ready_pct = 60;
    for (int n = 0; n < 200; n++) begin
      int b = $urandom_range(NumBanks - 1);
      snoop(h2d_req_op_e'($urandom_range(2)), addr_in(b, n), rand_outcome(), OutNone, -1,
            n % NumVictims);
      if (chance(30)) tick();
    end
    wait_all(20000);
  endtask

  // 32 slots, then the H2D Request input stops
  task automatic test_slots();
    set_all_ready(0);
    for (int n = 0; n < 40; n++) snoop(SnpData, addr_in(n % NumBanks, n), OutNone);
    tick(100);
    if (live != NumSnpSlots)
      fail($sformatf("%0d snoops accepted with no slot freed, expected 32", live));
    if (live_count != NumSnpSlots) fail($sformatf("live_count_o %0d with 32 live", live_count));
    set_all_ready(100);
    wait_all();
    if (freed != 40) fail($sformatf("%0d slot_free pulses, expected 40", freed));
  endtask

  // every slot owns a buffer line, so presentation never waits for one
  task automatic test_sdb();
    data_ready_pct = 0;
    for (int n = 0; n < NumSnpSlots; n++) snoop(SnpInv, addr_in(n % NumBanks, n), OutCache);
    tick(150);
    if (live != NumSnpSlots)
      fail($sformatf("%0d snoops accepted with data held back, expected 32", live));
    if (count_results() != NumSnpSlots)
      fail($sformatf("%0d of 32 snoops decided with D2H Data held back", count_results()));
    data_ready_pct = 100;
    wait_all();

    // answers without data never touch the buffer
    data_ready_pct = 0;
    for (int n = 0; n < 12; n++) snoop(SnpCur, addr_in(n % NumBanks, 100 + n), OutNone);
    wait_all();
    data_ready_pct = 100;
  endtask

  // data lines land by slot, from four banks at once and out of slot order
  task automatic test_sdb_slot();
    int start = data_ok;

    // four banks decide together, their lines land in one cycle
    set_all_ready(0);
    data_ready_pct = 30;
    for (int n = 0; n < 16; n++)
      snoop(h2d_req_op_e'(n % 3), addr_in(n % NumBanks, 1000 + n), OutCache);
    tick(40);
    set_all_ready(100);
    wait_all();

    // parked snoops answered with data in falling slot order
    hold_answer = 1'b1;
    for (int n = 0; n < 16; n++)
      snoop(h2d_req_op_e'(n % 3), addr_in(n % NumBanks, 1100 + n), (n % 2) ? OutPark : OutParkNow,
            OutCache, n);
    tick(100);
    if (count_parked() != 16) fail($sformatf("%0d of 16 snoops parked", count_parked()));
    answer_queue.sort() with (-snoops[item.snoop].slot);
    foreach (answer_queue[k]) answer_queue[k].due = cycle + 1;
    hold_answer = 1'b0;
    wait_all();

    // slots reused many times with mixed answers and backpressure
    set_all_ready(60);
    data_ready_pct = 50;
    rsp_ready_pct  = 70;
    for (int n = 0; n < 160; n++) begin
      int b = $urandom_range(NumBanks - 1);
      if (chance(25))
        snoop(h2d_req_op_e'($urandom_range(2)), addr_in(b, 1200 + n),
              chance(50) ? OutPark : OutParkNow, OutCache, n % 64);
      else snoop(h2d_req_op_e'($urandom_range(2)), addr_in(b, 1200 + n), OutCache);
      if (chance(30)) tick();
    end
    wait_all(20000);

    if (data_ok - start != 192)
      fail($sformatf("%0d snoop data lines checked, expected 192", data_ok - start));
  endtask

  // eight parked snoops; new snoops behind them are still answered
  task automatic test_park8();
    int early;
    hold_answer = 1'b1;
    for (int n = 0; n < 8; n++)
      snoop(SnpData, addr_in(n % 2, 200 + n), (n < 4) ? OutPark : OutParkNow, OutCache, n);
    tick(60);
    for (int n = 0; n < 16; n++) snoop(SnpInv, addr_in(n % NumBanks, 300 + n), OutCache);
    tick(300);
    early = completed;
    if (early != 16) fail($sformatf("%0d of 16 snoops behind parked ones answered", early));
    if (count_parked() != 8) fail($sformatf("%0d of 8 snoops parked", count_parked()));
    foreach (snoops[k])
      if (snoops[k].parked && snoops[k].rsp_sent)
        fail("parked snoop answered before its completion");
    hold_answer = 1'b0;
    wait_all();
  endtask

  // 32 parked snoops, at T2 or at presentation, each answered by a later
  // result for its slot
  task automatic test_park_answer();
    hold_answer = 1'b1;
    for (int n = 0; n < NumSnpSlots; n++)
      snoop(h2d_req_op_e'(n % 3), addr_in(n % NumBanks, 1500 + n),
            (n % 4 < 2) ? OutPark : OutParkNow, (n % 2) ? OutCache : OutNone, n);
    tick(200);
    if (live != NumSnpSlots) fail($sformatf("%0d snoops live, expected 32", live));
    if (count_parked() != NumSnpSlots)
      fail($sformatf("%0d of 32 snoops parked", count_parked()));
    if (completed != 0) fail($sformatf("%0d parked snoops answered with no completion", completed));

    // one completion per cycle, in shuffled order
    answer_queue.shuffle();
    foreach (answer_queue[k]) answer_queue[k].due = cycle + 1 + k;
    answer_log.delete();
    rsp_log.delete();
    check_delay = 1'b1;
    hold_answer = 1'b0;
    wait_all();
    check_delay = 1'b0;
    if (answer_log.size() != NumSnpSlots || rsp_log.size() != NumSnpSlots)
      fail($sformatf("%0d completions and %0d responses, expected 32", answer_log.size(),
                     rsp_log.size()));
    else
      foreach (answer_log[k])
        if (rsp_log[k] != answer_log[k]) begin
          fail($sformatf("response %0d is uqid %0d, expected uqid %0d in completion order", k,
                         snoops[rsp_log[k]].msg.uqid, snoops[answer_log[k]].msg.uqid));
          break;
        end

    // the freed slots take new snoops
    for (int n = 0; n < 8; n++) snoop(SnpData, addr_in(n % NumBanks, 1600 + n), OutCache);
    wait_all();
  endtask

  // victim data read through the victim buffer port, waiting for valid
  task automatic test_victim();
    for (int v = 0; v < NumVictims; v++) begin
      vb_data[v]  = rand_line();
      vb_valid[v] = 1'b0;
    end
    snoop(SnpInv, addr_in(1, 400), OutVictim, OutNone, -1, 5);
    snoop(SnpCur, addr_in(2, 401), OutVictim, OutNone, -1, 9);
    tick(60);
    if (data_valid) fail("victim data sent before the entry held its line");
    vb_valid[5] = 1'b1;
    vb_valid[9] = 1'b1;
    wait_all();
  endtask

  // a second snoop to a live line is logged and still answered in order
  task automatic test_dup();
    line_addr_t a = addr_in(3, 500);
    set_all_ready(0);
    snoop(SnpData, a, OutCache);
    snoop(SnpInv, a, OutNone);
    tick(20);
    set_all_ready(100);
    wait_all();
    if (err_dup_expected.size() != 0) fail("ErrSnpDup not reported");
  endtask

  // Two snoops to one line arrive back to back while the bank is not ready.
  // The second waits while the first is held by the given outcome, and goes
  // ahead soon after the first has sent its last message.
  task automatic dup_pair(int b, int n, h2d_req_op_e opcode, outcome_e first, outcome_e again,
                          string hold);
    line_addr_t a = addr_in(b, n);
    int         u = next_uqid;
    int         older;
    int         younger;
    int         wait_n = 0;

    op_ready_pct[b] = 0;
    snoop(opcode, a, first, again, n % 64, n % NumVictims);
    snoop(SnpInv, a, OutCache);
    tick(12);
    if (!by_uqid.exists(u) || !by_uqid.exists(u + 1)) begin
      fail($sformatf("%s: snoops to %h not accepted", hold, a));
      return;
    end
    older   = by_uqid[u];
    younger = by_uqid[u + 1];

    case (hold)
      "data":   data_ready_pct = 0;
      "rsp":    rsp_ready_pct = 0;
      "victim": vb_valid[n%NumVictims] = 1'b0;
      default:  hold_answer = 1'b1;
    endcase
    op_ready_pct[b] = 100;
    tick(40);
    if (!snoops[older].presented) fail($sformatf("%s: first snoop to %h not presented", hold, a));
    if (snoops[older].done) fail($sformatf("%s: first snoop to %h finished while held", hold, a));
    if (snoops[younger].presented)
      fail($sformatf("%s: second snoop to %h presented while the first was live", hold, a));

    data_ready_pct = 100;
    rsp_ready_pct  = 100;
    vb_valid[n%NumVictims] = 1'b1;
    foreach (answer_queue[k]) answer_queue[k].due = cycle + 1;
    hold_answer = 1'b0;
    while (!snoops[younger].presented && wait_n < 200) begin
      tick();
      wait_n++;
    end
    if (!snoops[younger].presented)
      fail($sformatf("%s: second snoop to %h never presented", hold, a));
    else if (!snoops[older].done)
      fail($sformatf("%s: second snoop to %h presented before the first finished", hold, a));
    else if (snoops[younger].presented_at - snoops[older].done_at > DupLimit)
      fail($sformatf("%s: second snoop to %h presented %0d cycles after the first finished", hold,
                     a, snoops[younger].presented_at - snoops[older].done_at));
    else if (snoops[younger].presented_at - snoops[older].done_at > worst_gap)
      worst_gap = int'(snoops[younger].presented_at - snoops[older].done_at);
    wait_all();
  endtask

  // a snoop to a line waits for the live snoop to that line, never longer
  task automatic test_dup_hold();
    line_addr_t a;
    int         u;
    int         later;

    dup_pair(0, 2000, SnpData, OutCache, OutNone, "data");
    dup_pair(1, 2001, SnpInv, OutNone, OutNone, "rsp");
    dup_pair(2, 2002, SnpCur, OutVictim, OutNone, "victim");
    dup_pair(3, 2003, SnpData, OutPark, OutCache, "park");
    dup_pair(0, 2004, SnpInv, OutParkNow, OutNone, "park at presentation");

    // three in a row, each behind the one before
    a = addr_in(1, 2005);
    u = next_uqid;
    op_ready_pct[1] = 0;
    snoop(SnpData, a, OutCache);
    snoop(SnpInv, a, OutNone);
    snoop(SnpCur, a, OutCache);
    tick(12);
    op_ready_pct[1] = 100;
    wait_all();
    for (int k = 1; k < 3; k++) begin
      int older = by_uqid[u + k - 1];
      int younger = by_uqid[u + k];
      if (snoops[younger].presented_at <= snoops[older].done_at ||
          snoops[younger].presented_at - snoops[older].done_at > DupLimit)
        fail($sformatf("snoop %0d of three to %h presented %0d cycles after the one before finished",
                       k + 1, a, snoops[younger].presented_at - snoops[older].done_at));
      else if (snoops[younger].presented_at - snoops[older].done_at > worst_gap)
        worst_gap = int'(snoops[younger].presented_at - snoops[older].done_at);
    end

    // a snoop to a line whose last snoop has gone waits for nothing
    a = addr_in(2, 2006);
    snoop(SnpData, a, OutCache);
    wait_all();
    u = next_uqid;
    snoop(SnpData, a, OutNone);
    wait_all();
    later = by_uqid[u];
    if (snoops[later].presented_at - snoops[later].accepted > DupLimit)
      fail($sformatf("snoop to %h presented %0d cycles after acceptance, its line idle", a,
                     snoops[later].presented_at - snoops[later].accepted));
    $display("dup_hold: a second snoop to a line presented at most %0d cycles after the first finished",
             worst_gap);
  endtask

  // backlog above 8 queued snoops in one bank
  task automatic test_backlog();
    op_ready_pct[2] = 0;
    for (int n = 0; n < 8; n++) snoop(SnpCur, addr_in(2, 600 + n), OutNone);
    tick(60);
    if (backlog[2]) fail("backlog_o high with 8 snoops queued");
    for (int n = 0; n < 4; n++) snoop(SnpCur, addr_in(2, 610 + n), OutNone);
    tick(60);
    if (!backlog[2]) fail("backlog_o low with 12 snoops queued");
    if (backlog[0] || backlog[1] || backlog[3]) fail("backlog_o high for an empty bank");
    op_ready_pct[2] = 100;
    wait_all();
    if (backlog[2]) fail("backlog_o high after the queue drained");
  endtask

  // one response per cycle with every consumer ready
  task automatic test_rate();
    longint start;
    for (int n = 0; n < NumSnpSlots; n++) snoop(SnpCur, addr_in(n % NumBanks, 800 + n), OutNone);
    start = cycle;
    wait_all();
    if (cycle - start > NumSnpSlots + 24)
      fail($sformatf("32 snoops took %0d cycles", cycle - start));
  endtask

  // reset in mid-traffic, then a snoop in the first cycle
  task automatic test_reset();
    hold_answer = 1'b1;
    set_all_ready(50);
    data_ready_pct = 30;
    for (int n = 0; n < 24; n++) begin
      if (n % 4 == 0) snoop(SnpData, addr_in(n % NumBanks, 900 + n), OutPark, OutCache, n);
      else
        snoop(h2d_req_op_e'(n % 3), addr_in(n % NumBanks, 900 + n), rand_outcome(), OutNone, -1,
              n % NumVictims);
    end
    tick(30);

    #1;
    rst_n = 1'b0;
    reset_model();
    tick(4);
    if (live_count != 0) fail($sformatf("live_count_o %0d in reset", live_count));
    if (|backlog) fail("backlog_o high in reset");

    @(posedge clk);
    #1;
    rst_n = 1'b1;
    hold_answer = 1'b0;
    set_all_ready(100);
    data_ready_pct = 100;
    snoop(SnpInv, addr_in(2, 990), OutCache);
    snoop(SnpData, addr_in(1, 991), OutNone);
    wait_all();
    if (freed != 2) fail($sformatf("%0d slots freed after reset, expected 2", freed));
  endtask

  // random mix of answers, parks and backpressure
  task automatic test_random();
    set_all_ready(50);
    rsp_ready_pct    = 70;
    data_ready_pct   = 70;
    retire_noise_pct = 10;
    for (int v = 0; v < NumVictims; v++) vb_valid[v] = 1'b1;
    for (int n = 0; n < 300; n++) begin
      int b = $urandom_range(NumBanks - 1);
      if (chance(15))
        snoop(h2d_req_op_e'($urandom_range(2)), addr_in(b, 700 + n),
              chance(50) ? OutPark : OutParkNow, chance(50) ? OutCache : OutNone, n % 32);
      else
        snoop(h2d_req_op_e'($urandom_range(2)), addr_in(b, 700 + n), rand_outcome(), OutNone, -1,
              n % NumVictims);
      if (chance(40)) tick($urandom_range(3));
    end
    wait_all(40000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose          = $test$plusargs("VERBOSE");

    errors           = 0;
    cycle            = 0;
    last_progress    = 0;
    live             = 0;
    freed            = 0;
    completed        = 0;
    worst_latency    = 0;
    worst_gap        = 0;
    data_ok          = 0;
    next_uqid        = 1;
    hold_answer      = 0;
    answer_delay_max = 40;
    check_delay      = 0;
    rsp_ready_pct    = 100;
    data_ready_pct   = 100;
    retire_noise_pct = 0;
    set_all_ready(100);
    for (int v = 0; v < NumVictims; v++) begin
      vb_data[v]  = rand_line();
      vb_valid[v] = 1'b1;
    end
    vb_rd_line = '0;

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "basic":       test_basic();
      "order":       test_order();
      "slots":       test_slots();
      "sdb":         test_sdb();
      "sdb_slot":    test_sdb_slot();
      "park8":       test_park8();
      "park_answer": test_park_answer();
      "victim":      test_victim();
      "dup":         test_dup();
      "dup_hold":    test_dup_hold();
      "backlog":     test_backlog();
      "random":      test_random();
      "rate":        test_rate();
      "reset":       test_reset();
      default:       fail({"unknown test ", test_name});
    endcase

    tick(10);
    if (err_dup_expected.size() != 0)
      fail($sformatf("%0d ErrSnpDup events missing", err_dup_expected.size()));
    if (errors == 0)
      $display(
          "PASS snp %s seed %0d snoops %0d worst response %0d cycles",
          test_name,
          seed,
          snoops.size(),
          worst_latency
      );
    else $display("FAIL snp %s seed %0d errors %0d", test_name, seed, errors);
    $finish;
  end

  always @(negedge clk) begin
    if (cycle > CycleLimit || (rst_n && cycle - last_progress > IdleLimit && cycle > IdleLimit)) begin
      $display("FAIL snp %s seed %0d watchdog at cycle %0d", test_name, seed, cycle);
      $finish;
    end
  end

endmodule

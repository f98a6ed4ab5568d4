// =============================================================================
// hwd_tb_tests_resend.svh : top-level test programs, snoops parked on writes
// =============================================================================

  localparam int     ResendRounds     = 10;
  localparam int     ResendHold       = 600;
  localparam int     ResendOpen       = 300;
  localparam int     ResendRspLimit   = 40;
  localparam int     ResendHotSets    = 8;
  localparam int     ResendOwnedSets  = 32;
  localparam int     ResendMissSet0   = 64;
  localparam int     ResendMissSets   = (NumSets > ResendMissSet0) ? NumSets - ResendMissSet0
                                                                    : NumSets;
  localparam int     ResendReadPct    = 20;
  localparam int     ResendPartialPct = 70;
  localparam int     ResendSnoopPct   = 85;
  localparam int     ResendAimPct     = 70;
  localparam int     ResendReplayPct  = 50;
  localparam int     ResendPlanLimit  = 200;
  localparam int     ResendHistory    = 4;
  localparam longint ResendNever      = 64'h7fff_ffff_ffff_ffff;

  // ===========================================================================
  // Records
  // ===========================================================================

  // one device request of a tracker, with the host messages it received
  typedef struct {
    int          cqid;
    longint      line;
    d2h_req_op_e op;
    longint      go_at;
    longint      half0_at;
    longint      half1_at;
  } resend_req_t;

  typedef struct {
    longint      due;
    h2d_req_op_e op;
    int          req;
  } resend_plan_t;

  // one snoop, aimed at the write request whose GO or last half planned it
  typedef struct {
    longint      line;
    h2d_req_op_e op;
    int          req;
    longint      accept;
    longint      budget;
    longint      rsp_at;
    d2h_rsp_op_e got;
    longint      prior_snoop;
    bit          parked;
  } resend_snoop_t;

  resend_req_t   resend_req[int];
  int            resend_req_of[int];
  int            resend_req_count;
  longint        resend_line_snoop[longint];
  longint        resend_evict_at[longint][$];
  longint        resend_install_at[longint];
  resend_plan_t  resend_plan[longint];
  resend_snoop_t resend_snoops[$];
  int            resend_open[longint];
  int            resend_writer[longint][$];
  longint        resend_write_at[longint][$];

  bit            resend_active;
  bit            resend_install_on;
  bit            resend_plan_on;
  bit            resend_feed_on;
  bit            resend_sample_on;
  longint        resend_t0;
  longint        resend_w_total[NumPorts];
  longint        resend_w_beats[NumPorts][$];
  longint        resend_full_at[$];
  longint        resend_hold_from[$];
  longint        resend_hold_to[$];
  longint        resend_groups[$];
  longint        resend_read_groups[$];
  int            resend_group_next;
  int            resend_dropped;
  int            resend_dropped_s;
  int            resend_trk_max;

  // ===========================================================================
  // Channel monitor and snoop planner
  // ===========================================================================

  function automatic bit resend_is_write(d2h_req_op_e op);
    return op == D2hRdOwn || op == D2hRdOwnNoData;
  endfunction

  function automatic bit resend_is_hot(longint line);
    return int'(line >> BankW) % NumSets < ResendHotSets && (line >> (BankW + SetW)) == 1;
  endfunction

  function automatic h2d_req_op_e resend_pick_op();
    int roll = $urandom % 10;
    return (roll < 4) ? SnpInv : (roll < 7) ? SnpData : SnpCur;
  endfunction

  function automatic void resend_add_plan(longint line, longint due, int req);
    resend_plan_t p;
    if (!resend_plan_on || resend_plan.exists(line) || resend_open.exists(line)) return;
    p.due = (due <= cycle) ? cycle + 1 : due;
    p.op  = resend_pick_op();
    p.req = req;
    resend_plan[line] = p;
  endfunction

  // Most snoops on RdOwn are aimed from twelve cycles before to three after
  // the later half the host has drawn, so that many land just ahead of it.
  // The others follow the GO by one to four cycles.
  function automatic void resend_plan_go(int req);
    int     cqid = resend_req[req].cqid;
    longint due  = cycle + 1 + $urandom % 4;
    longint last;
    if ($urandom % 100 >= ResendSnoopPct) return;
    if (resend_req[req].op == D2hRdOwn && $urandom % 100 < ResendAimPct &&
        u_host.jobs.exists(cqid)) begin
      last = u_host.jobs[cqid].half_at[0];
      if (u_host.jobs[cqid].half_at[1] > last) last = u_host.jobs[cqid].half_at[1];
      if (last != ResendNever) due = last - 12 + $urandom % 16;
    end
    resend_add_plan(resend_req[req].line, due, req);
  endfunction

  // a hot line's chained writes replay once its head has its last half
  function automatic void resend_plan_replay(int req);
    if ($urandom % 100 >= ResendReplayPct) return;
    resend_add_plan(resend_req[req].line, cycle + 2 + $urandom % 29, req);
  endfunction

  function automatic void resend_watch();
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_w_valid[p] && axi_w_ready[p]) resend_w_total[p]++;
      resend_w_beats[p].push_back(resend_w_total[p]);
    end

    // device requests
    if (d2h_req_valid) begin
      automatic int     cqid = int'(d2h_req.cqid);
      automatic longint line = longint'(d2h_req.addr);
      if (d2h_req.opcode inside {D2hCleanEvict, D2hDirtyEvict}) begin
        resend_evict_at[line].push_back(cycle);
      end else begin
        automatic resend_req_t r;
        r.cqid     = cqid;
        r.line     = line;
        r.op       = d2h_req.opcode;
        r.go_at    = ResendNever;
        r.half0_at = ResendNever;
        r.half1_at = ResendNever;
        resend_req[resend_req_count] = r;
        resend_req_of[cqid] = resend_req_count++;
      end
    end

    // GO
    if (h2d_rsp_valid && h2d_rsp.opcode == H2dGo && resend_req_of.exists(int'(h2d_rsp.cqid))) begin
      automatic int req = resend_req_of[int'(h2d_rsp.cqid)];
      resend_req[req].go_at = cycle;
      if (resend_is_write(resend_req[req].op)) resend_plan_go(req);
    end

    // halves
    for (int l = 0; l < NumDataLanes; l++) begin
      if (h2d_data_valid[l] && resend_req_of.exists(int'(h2d_data[l].cqid))) begin
        automatic int req = resend_req_of[int'(h2d_data[l].cqid)];
        if (h2d_data[l].half) resend_req[req].half1_at = cycle;
        else resend_req[req].half0_at = cycle;
        if (resend_req[req].op == D2hRdOwn && resend_req[req].half0_at != ResendNever &&
            resend_req[req].half1_at != ResendNever && resend_is_hot(resend_req[req].line))
          resend_plan_replay(req);
      end
    end
  endfunction

  // A plan waits while the line's head is granted without its GO, because
  // the snoop must not reach the block ahead of that GO.
  function automatic void resend_launch();
    longint due_q[$];
    foreach (resend_plan[line]) if (resend_plan[line].due <= cycle) due_q.push_back(line);
    foreach (due_q[i]) begin
      automatic longint        line = due_q[i];
      automatic resend_plan_t  p    = resend_plan[line];
      automatic resend_snoop_t s;
      if (!u_host.cpu_idle(line) || u_host.granting(line)) begin
        if (cycle > p.due + ResendPlanLimit) begin
          resend_plan.delete(line);
          resend_dropped++;
        end
        continue;
      end
      u_host.script_snoop(line, p.op);
      s.line        = line;
      s.op          = p.op;
      s.req         = p.req;
      s.prior_snoop = resend_line_snoop.exists(line) ? resend_line_snoop[line] : -1;
      resend_open[line] = resend_snoops.size();
      resend_snoops.push_back(s);
      resend_plan.delete(line);
    end
  endfunction

  function automatic void resend_close(int k);
    resend_snoop_t s = resend_snoops[k];
    resend_req_t   r = resend_req[s.req];
    longint        own_budget;
    longint        last_msg;
    s.accept = u_host.snp_accept_at[s.line];
    s.budget = u_host.snp_budget_at[s.line];
    s.rsp_at = u_host.snp_rsp_at[s.line];
    s.got    = d2h_rsp_op_e'(u_host.rsp_last[s.line]);

    // budget start from the tracker's own messages
    own_budget = s.accept;
    last_msg   = r.go_at;
    if (r.op == D2hRdOwn) begin
      if (r.half0_at > last_msg) last_msg = r.half0_at;
      if (r.half1_at > last_msg) last_msg = r.half1_at;
    end
    if (last_msg != ResendNever && last_msg > own_budget) own_budget = last_msg;
    s.parked = r.go_at <= s.accept && last_msg > s.accept;
    check(s.budget == own_budget,
          $sformatf("snoop to line 0x%0h: budget starts at %0d, the tracker's messages give %0d",
                    s.line, s.budget, own_budget));
    if (s.parked)
      check(last_msg != ResendNever && s.rsp_at > last_msg,
            $sformatf("snoop %s to line 0x%0h accepted at %0d after GO at %0d %s %0d", s.op.name(),
                      s.line, s.accept, r.go_at, "was answered before its last half, at",
                      s.rsp_at));
    resend_line_snoop[s.line] = s.accept;
    resend_snoops[k] = s;
  endfunction

  function automatic void resend_harvest();
    longint done_q[$];
    foreach (resend_open[line]) if (u_host.cpu_idle(line)) done_q.push_back(line);
    foreach (done_q[i]) begin
      resend_close(resend_open[done_q[i]]);
      resend_open.delete(done_q[i]);
    end
  endfunction

  // Requests are noted until the end of the test, because the drain after
  // the load still installs lines that can push an S line out.
  always @(posedge clk) begin
    if (resend_install_on && d2h_req_valid &&
        !(d2h_req.opcode inside {D2hCleanEvict, D2hDirtyEvict}))
      resend_install_at[longint'(d2h_req.addr)] = cycle;
  end

  always @(posedge clk) begin
    if (resend_active && u_host.trace) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_aw_valid[p] && axi_aw_ready[p])
          $display("[%0d] port %0d AW id %0d addr 0x%0h len %0d size %0d", cycle, p,
                   axi_aw[p].id, axi_aw[p].addr, axi_aw[p].len, axi_aw[p].size);
        if (axi_b_valid[p] && axi_b_ready[p])
          $display("[%0d] port %0d B id %0d resp %0d", cycle, p, axi_b[p].id, axi_b[p].resp);
      end
    end
    if (resend_active) begin
      resend_watch();
      resend_harvest();
      resend_launch();
    end
  end

  // ===========================================================================
  // Port traffic
  // ===========================================================================

  // Miss groups are four lines of one set and tag, one in each bank, and
  // each group is used once.
  function automatic longint resend_fresh_group();
    longint base = set_line(0, ResendMissSet0 + resend_group_next % ResendMissSets,
                            1 + resend_group_next / ResendMissSets);
    resend_group_next++;
    return base;
  endfunction

  function automatic void resend_note(int port, longint line, int lines);
    for (int i = 0; i < lines; i++) begin
      resend_writer[line + i].push_back(port);
      resend_write_at[line + i].push_back(cycle);
      if (resend_writer[line + i].size() > ResendHistory) begin
        void'(resend_writer[line + i].pop_front());
        void'(resend_write_at[line + i].pop_front());
      end
    end
  endfunction

  // Writes go to fresh miss groups, to the hot lines that every port
  // chains on, or to the other owned lines. Narrow writes carry every lane
  // of their beat, so each one is a partial line with at least one strobe.
  function automatic void resend_feed_port(int port);
    int     shape   = $urandom % 100;
    int     kind    = $urandom % 100;
    int     id      = $urandom % 16;
    bit     partial = $urandom % 100 < ResendPartialPct;
    longint base;
    longint line;

    if (cycle < u_host.d2h_hold_until[0] && $urandom % 100 < ResendReadPct) begin
      base = resend_fresh_group();
      resend_read_groups.push_back(base);
      read(port, mk(id, base * LineBytes, 7, 5));
      return;
    end

    if (kind < 35) begin
      base = resend_fresh_group();
      resend_groups.push_back(base);
    end else if (kind < 65) begin
      base = set_line(0, $urandom % ResendHotSets, 0);
    end else begin
      base = set_line(0, ResendHotSets + $urandom % (ResendOwnedSets - ResendHotSets), 0);
    end

    if (shape < 35) begin
      write(port, mk(id, base * LineBytes, 7, 5), partial);
      resend_note(port, base, 4);
    end else if (shape < 60) begin
      line = base + 2 * ($urandom % 2);
      write(port, mk(id, line * LineBytes, 3, 5), partial);
      resend_note(port, line, 2);
    end else if (shape < 85) begin
      line = base + $urandom % 4;
      write(port, mk(id, line * LineBytes, 1, 5), partial);
      resend_note(port, line, 1);
    end else begin
      line = base + $urandom % 4;
      write(port, mk(id, line * LineBytes + 8 * ($urandom % 8), 0, 3), 1'b0);
      resend_note(port, line, 1);
    end
  endfunction

  task automatic resend_feed();
    while (resend_feed_on) begin
      for (int p = 0; p < NumPorts; p++) if (bound_queued(p) < 2) resend_feed_port(p);
      clocks(1);
    end
  endtask

  task automatic resend_sample();
    logic [31:0] value;
    while (resend_sample_on) begin
      apb_read(RegOccTrk, value);
      if (int'(value[8:0]) > resend_trk_max) resend_trk_max = int'(value[8:0]);
      if (int'(value[8:0]) == NumTrk) resend_full_at.push_back(cycle);
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  function automatic longint resend_w_in(int port, longint from, longint to);
    longint first = from - resend_t0;
    longint last  = to - resend_t0;
    if (first < 0) first = 0;
    if (last >= resend_w_beats[port].size()) last = resend_w_beats[port].size() - 1;
    if (last <= first) return 0;
    return resend_w_beats[port][last] - resend_w_beats[port][first];
  endfunction

  function automatic bit resend_in_hold(longint t);
    foreach (resend_hold_from[i])
      if (t >= resend_hold_from[i] && t < resend_hold_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit resend_full_during(longint from, longint to);
    foreach (resend_full_at[i])
      if (resend_full_at[i] >= from && resend_full_at[i] <= to) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit resend_evicted_after(longint line, longint t);
    if (!resend_evict_at.exists(line)) return 1'b0;
    foreach (resend_evict_at[line][i]) if (resend_evict_at[line][i] >= t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string resend_ports(longint line);
    string text = "";
    if (!resend_writer.exists(line)) return "none";
    foreach (resend_writer[line][i])
      text = {text, $sformatf("%s%0d at %0d", (text == "") ? "" : ", ", resend_writer[line][i],
                              resend_write_at[line][i])};
    return text;
  endfunction

  // A snoop after the GO of a write to its line, with no other snoop since,
  // finds the line owned and is answered from M. An eviction of the line
  // after that GO also allows the victim entry's answers.
  function automatic void resend_expect(resend_snoop_t s);
    resend_req_t r    = resend_req[s.req];
    d2h_rsp_op_e want = snoop_expect(s.op, MesiM);
    if (s.prior_snoop >= r.go_at) return;
    if (resend_evicted_after(s.line, r.go_at) &&
        (s.got == victim_expect(s.op) || s.got == RspIHitI)) return;
    check(s.got == want,
          $sformatf("snoop %s to line 0x%0h accepted at %0d after the GO of %s at %0d got %s, %s",
                    s.op.name(), s.line, s.accept, r.op.name(), r.go_at, s.got.name(),
                    $sformatf("expected %s", want.name())));
  endfunction

  function automatic void resend_bound(resend_snoop_t s);
    resend_req_t r       = resend_req[s.req];
    longint      latency = s.rsp_at - s.budget;
    string       from    = (s.budget == s.accept) ? "acceptance" :
                           (s.budget == r.go_at) ? "GO" : "last half";
    check(latency <= ResendRspLimit,
          $sformatf("%s %s to line 0x%0h, bank %0d, accepted at %0d: %s %0d cycles after %s %s",
                    s.parked ? "parked" : "snoop", s.op.name(), s.line, s.line % NumBanks,
                    s.accept, $sformatf("%s at %0d,", s.got.name(), s.rsp_at), latency, from,
                    $sformatf("at %0d, bound %0d; %s CQID %0d GO %0d halves %0d %0d; writes %s",
                              s.budget, ResendRspLimit, r.op.name(), r.cqid, r.go_at,
                              r.half0_at, r.half1_at, resend_ports(s.line))));
  endfunction

  // ===========================================================================
  // Final state
  // ===========================================================================

  // An S line leaves without a message, and only to make room for a line
  // installed in its set. Such a line may answer RspIHitI, so the sweep
  // accepts that answer once another line of its bank and set was requested
  // after its own last request.
  function automatic bit resend_may_drop(longint line);
    longint set_mask = (longint'(1) << (BankW + SetW)) - 1;
    longint own_at   = resend_install_at.exists(line) ? resend_install_at[line] : -1;
    foreach (resend_install_at[other])
      if (other != line && (other & set_mask) == (line & set_mask) &&
          resend_install_at[other] > own_at)
        return 1'b1;
    return 1'b0;
  endfunction

  // Every line the test touched is snooped with SnpInv, 32 at a time, and its
  // host copy must then be the latest value.
  task automatic resend_sweep(longint lines[$]);
    for (int first = 0; first < lines.size(); first += NumSnpSlots) begin
      automatic int          count = (lines.size() - first < NumSnpSlots) ? lines.size() - first
                                                                           : NumSnpSlots;
      automatic bit          known[NumSnpSlots];
      automatic bit          shared[NumSnpSlots];
      automatic d2h_rsp_op_e want[NumSnpSlots];
      for (int i = 0; i < count; i++) begin
        mesi_e state;
        known[i]  = race_model_state(lines[first + i], state);
        shared[i] = known[i] && state == MesiS && resend_may_drop(lines[first + i]);
        want[i]   = snoop_expect(SnpInv, state);
        u_host.script_snoop(lines[first + i], SnpInv);
      end
      for (int i = 0; i < count; i++) begin
        string what = $sformatf("final SnpInv to line 0x%0h", lines[first + i]);
        race_wait_snoop(lines[first + i], what);
        if (shared[i] && u_host.rsp_last[lines[first + i]] == int'(RspIHitI)) resend_dropped_s++;
        else if (known[i]) race_expect_rsp(lines[first + i], want[i], what);
        race_host_copy(lines[first + i], what);
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_race_snoop_write_load();
    longint lines[$];
    longint worst        = -1;
    longint parked_worst = -1;
    longint accept_worst = -1;
    longint worst_bank[NumBanks];
    int     parked_bank[NumBanks];
    int     count_bank[NumBanks];
    int     worst_k      = -1;
    int     parked_k     = -1;
    int     parked       = 0;
    int     parked_hold  = 0;
    int     parked_full  = 0;
    int     parked_busy  = 0;
    int     parked_max   = 0;
    int     banks_max    = 0;
    int     forwarded    = 0;
    int     n            = 0;
    longint start;

    wait_init();
    all_ports_quiet();
    u_host.bound_clear();
    resend_install_on = 1'b1;

    // hot and owned lines in M
    for (int s = 0; s < ResendOwnedSets; s++)
      write(s % NumPorts, mk(s % 16, set_line(0, s, 0) * LineBytes, 7, 5), 1'b0);
    wait_idle();
    check(race_errors() == 0, "setup writes completed with SLVERR");

    // load, with D2H Request credits held for part of each round
    u_host.grant_lat_min = 4;
    u_host.grant_lat_max = 120;
    u_host.go_lat_max    = 12;
    u_host.data_lat_max  = 40;
    resend_t0        = cycle + 1;
    resend_active    = 1'b1;
    resend_plan_on   = 1'b1;
    resend_feed_on   = 1'b1;
    resend_sample_on = 1'b1;
    fork
      resend_feed();
      resend_sample();
    join_none
    for (int round = 0; round < ResendRounds; round++) begin
      start = cycle;
      u_host.d2h_hold_until[0] = start + ResendHold;
      resend_hold_from.push_back(start);
      resend_hold_to.push_back(start + ResendHold);
      while (cycle < start + ResendHold + ResendOpen) clocks(1);
    end

    // drain
    resend_feed_on = 1'b0;
    while (bound_queued(0) + bound_queued(1) + bound_queued(2) + bound_queued(3) > 0) clocks(1);
    resend_plan_on = 1'b0;
    while (resend_plan.size() > 0 || resend_open.size() > 0) begin
      clocks(1);
      if (++n > 5000) finish_test("planned snoops were not answered");
    end
    resend_active    = 1'b0;
    resend_sample_on = 1'b0;
    wait_idle(200000);
    check(race_errors() == 0, "an access under load completed with SLVERR");

    // per snoop
    foreach (worst_bank[b]) begin
      worst_bank[b]  = -1;
      parked_bank[b] = 0;
      count_bank[b]  = 0;
    end
    foreach (resend_snoops[k]) begin
      automatic resend_snoop_t s = resend_snoops[k];
      automatic int            bank = int'(s.line % NumBanks);
      automatic longint        latency = s.rsp_at - s.budget;
      resend_bound(s);
      resend_expect(s);
      if (latency > worst) begin
        worst   = latency;
        worst_k = k;
      end
      count_bank[bank]++;
      if (latency > worst_bank[bank]) worst_bank[bank] = latency;
      if (s.rsp_at - s.accept > accept_worst) accept_worst = s.rsp_at - s.accept;
      if (s.got inside {RspSFwdM, RspIFwdM, RspVFwdV}) forwarded++;
      if (!s.parked) continue;
      parked++;
      parked_bank[bank]++;
      if (latency > parked_worst) begin
        parked_worst = latency;
        parked_k     = k;
      end
      if (resend_in_hold(s.accept)) parked_hold++;
      if (resend_full_during(s.accept, s.rsp_at)) parked_full++;
      begin
        automatic int all_ports = 1;
        for (int p = 0; p < NumPorts; p++)
          if (resend_w_in(p, s.accept, s.rsp_at) == 0) all_ports = 0;
        parked_busy += all_ports;
      end
    end

    // parked at once, and over how many banks
    foreach (resend_snoops[k]) begin
      automatic int together = 0;
      automatic bit bank_seen[NumBanks];
      automatic int banks = 0;
      if (!resend_snoops[k].parked) continue;
      foreach (bank_seen[b]) bank_seen[b] = 1'b0;
      foreach (resend_snoops[j]) begin
        if (!resend_snoops[j].parked) continue;
        if (resend_snoops[j].accept <= resend_snoops[k].accept &&
            resend_snoops[j].rsp_at > resend_snoops[k].accept) begin
          together++;
          bank_seen[resend_snoops[j].line % NumBanks] = 1'b1;
        end
      end
      foreach (bank_seen[b]) banks += bank_seen[b];
      if (together > parked_max) parked_max = together;
      if (banks > banks_max) banks_max = banks;
    end

    $display("snoop_write_load: %0d trackers live at most, %0d samples with all %0d live",
             resend_trk_max, resend_full_at.size(), NumTrk);
    $display("snoop_write_load: %0d reads, %0d writes, %0d W beats (ports %0d %0d %0d %0d)",
             g_axi[0].u_axi.reads_done + g_axi[1].u_axi.reads_done +
             g_axi[2].u_axi.reads_done + g_axi[3].u_axi.reads_done,
             g_axi[0].u_axi.writes_done + g_axi[1].u_axi.writes_done +
             g_axi[2].u_axi.writes_done + g_axi[3].u_axi.writes_done,
             resend_w_total[0] + resend_w_total[1] + resend_w_total[2] + resend_w_total[3],
             resend_w_total[0], resend_w_total[1], resend_w_total[2], resend_w_total[3]);
    $display("snoop_write_load: %0d miss groups written, %0d read, %0d lines evicted",
             resend_groups.size(), resend_read_groups.size(), resend_evict_at.size());
    $display("snoop_write_load: %0d snoops after a write GO (%0d forwarded), %0d plans dropped",
             resend_snoops.size(), forwarded, resend_dropped);
    $display("snoop_write_load: %0d parked on a write tracker's half, %0d of them in a hold, %s",
             parked, parked_hold, $sformatf("%0d with all %0d trackers live, %0d %s", parked_full,
                                            NumTrk, parked_busy,
                                            "with W beats on every port while waiting"));
    $display("snoop_write_load: at most %0d parked at once, over %0d banks", parked_max,
             banks_max);
    for (int b = 0; b < NumBanks; b++)
      $display("snoop_write_load: bank %0d, %0d snoops, %0d parked, worst %0d cycles", b,
               count_bank[b], parked_bank[b], worst_bank[b]);
    if (worst_k >= 0)
      $display("snoop_write_load: worst response %0d cycles from its budget start %s", worst,
               $sformatf("(line 0x%0h, accepted at %0d), bound %0d", resend_snoops[worst_k].line,
                         resend_snoops[worst_k].accept, ResendRspLimit));
    if (parked_k >= 0)
      $display("snoop_write_load: worst parked response %0d cycles after its last half %s",
               parked_worst, $sformatf("(line 0x%0h, accepted at %0d)",
                                       resend_snoops[parked_k].line,
                                       resend_snoops[parked_k].accept));
    $display("snoop_write_load: worst response %0d cycles from acceptance", accept_worst);

    check(resend_trk_max == NumTrk,
          $sformatf("only %0d of %0d trackers became live", resend_trk_max, NumTrk));
    check(parked >= 100, $sformatf("only %0d snoops parked on a write tracker", parked));
    check(parked_full > 0, "no snoop parked while all trackers were live");
    check(parked_hold > 0, "no snoop parked while D2H Request credits were held");
    check(parked_busy > 0, "no parked snoop saw W beats on every port");
    check(banks_max == NumBanks,
          $sformatf("parked snoops spanned at most %0d banks at once", banks_max));
    race_bound_report("snoop_write_load");

    // final data of every line touched
    for (int s = 0; s < ResendOwnedSets; s++)
      for (int b = 0; b < NumBanks; b++) lines.push_back(set_line(b, s, 0));
    foreach (resend_groups[i])
      for (int b = 0; b < NumBanks; b++) lines.push_back(resend_groups[i] + b);
    foreach (resend_read_groups[i])
      for (int b = 0; b < NumBanks; b++) lines.push_back(resend_read_groups[i] + b);
    resend_sweep(lines);
    $display("snoop_write_load: final SnpInv and host copy checked on %0d lines, %0d S lines %s",
             lines.size(), resend_dropped_s, "left by a later install in their set");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("race_snoop_write_load", test_race_snoop_write_load())

  localparam string ResendTestNames = " race_snoop_write_load ";

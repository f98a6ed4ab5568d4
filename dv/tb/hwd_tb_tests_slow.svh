// =============================================================================
// hwd_tb_tests_slow.svh : top-level test programs, snoop waits past the bound
// =============================================================================

  localparam int SlowBank      = DrainBank;
  localparam int SlowOtherBank = 0;
  localparam int SlowSet0      = 64;
  localparam int SlowOwnPort   = DrainPort;
  localparam int SlowFillPort  = 1;
  localparam int SlowOwnId     = DrainIds - 1;

  // ===========================================================================
  // Fill queue monitor
  // ===========================================================================

  // Cycles in which a read half of way 0, position 0 was written in the busy
  // bank, and in which any read half was written in the other bank.
  bit     slow_watch;
  longint slow_busy_writes[$];
  longint slow_other_writes[$];
  longint slow_shallow[$];
  int     slow_next_set[NumBanks];

  always @(posedge clk) begin
    if (slow_watch) begin
      for (int l = 0; l < NumDataLanes; l++) begin
        if (u_dut.g_bank[SlowBank].u_data.u_fill.write[l] &&
            !u_dut.g_bank[SlowBank].u_data.u_fill.head[l].write &&
            int'(u_dut.g_bank[SlowBank].u_data.u_fill.head[l].way) == 0 &&
            int'(u_dut.g_bank[SlowBank].u_data.u_fill.head[l].half) == 0)
          slow_busy_writes.push_back(cycle);
        if (u_dut.g_bank[SlowOtherBank].u_data.u_fill.write[l] &&
            !u_dut.g_bank[SlowOtherBank].u_data.u_fill.head[l].write)
          slow_other_writes.push_back(cycle);
      end
      if (!u_dut.snp_backlog[SlowBank]) slow_shallow.push_back(cycle);
    end
  end

  function automatic int slow_fresh_set(int bank);
    int set = SlowSet0 + slow_next_set[bank];
    slow_next_set[bank]++;
    if (set >= NumSets) tb_error($sformatf("bank %0d has no fresh set left", bank));
    return set;
  endfunction

  function automatic int slow_writes_between(longint from, longint to);
    int n = 0;
    foreach (slow_busy_writes[i])
      if (slow_busy_writes[i] > from && slow_busy_writes[i] <= to) n++;
    return n;
  endfunction

  function automatic int slow_shallow_between(longint from, longint to);
    int n = 0;
    foreach (slow_shallow[i]) if (slow_shallow[i] >= from && slow_shallow[i] <= to) n++;
    return n;
  endfunction

  function automatic longint slow_stall_before(longint at);
    longint last = -1;
    foreach (drain_stall_at[i]) if (drain_stall_at[i] <= at) last = drain_stall_at[i];
    return last;
  endfunction

  function automatic void slow_watch_on();
    slow_busy_writes.delete();
    slow_other_writes.delete();
    slow_shallow.delete();
    drain_stall_at.delete();
    drain_watch = 1'b1;
    slow_watch  = 1'b1;
  endfunction

  function automatic void slow_watch_off();
    drain_watch = 1'b0;
    slow_watch  = 1'b0;
  endfunction

  // ===========================================================================
  // Snoop stream on M lines of one way
  // ===========================================================================

  localparam int SlowPoolLines = 40;

  // Open stream snoops are capped so that slots stay free for the measured
  // snoop, while the bank queue still holds more than 8 snoops.
  localparam int SlowStreamDepth  = NumSnpSlots - 6;
  localparam int SlowStreamLead   = 20;
  localparam int SlowStreamWarmup = 40;

  longint slow_pool[SlowPoolLines];
  bit     slow_pool_open[SlowPoolLines];
  bit     slow_stream_on;
  int     slow_stream_sent;
  int     slow_stream_wrong;
  longint slow_stream_worst;
  longint slow_stream_rsp[$];

  // whole-line writes of fresh sets leave the pool lines in M in way 0
  task automatic slow_pool_fill();
    for (int i = 0; i < SlowPoolLines; i++) begin
      slow_pool[i]      = set_line(SlowBank, slow_fresh_set(SlowBank), 0);
      slow_pool_open[i] = 1'b0;
      write(i % NumPorts, mk(i % 16, slow_pool[i] * LineBytes), 1'b0);
    end
    wait_idle();
    for (int i = 0; i < SlowPoolLines; i++)
      check(ref_line_state(slow_pool[i]) == OwnStateM,
            $sformatf("pool line 0x%0h is in model state %0d after its write, expected M",
                      slow_pool[i], ref_line_state(slow_pool[i])));
  endtask

  function automatic int slow_pool_close();
    int open = 0;
    for (int i = 0; i < SlowPoolLines; i++) begin
      longint line = slow_pool[i];
      if (!slow_pool_open[i]) continue;
      if (!u_host.cpu_idle(line)) begin
        open++;
        continue;
      end
      slow_pool_open[i] = 1'b0;
      slow_stream_rsp.push_back(u_host.snp_rsp_at[line]);
      if (u_host.snp_rsp_at[line] - u_host.snp_accept_at[line] > slow_stream_worst)
        slow_stream_worst = u_host.snp_rsp_at[line] - u_host.snp_accept_at[line];
      if (!u_host.rsp_last.exists(line) || u_host.rsp_last[line] != int'(RspVFwdV))
        slow_stream_wrong++;
    end
    return open;
  endfunction

  // SnpCur forwards an M line and leaves it in M, so the pool lines can be
  // snooped again and again.
  task automatic slow_stream();
    int next = 0;
    while (slow_stream_on) begin
      if (slow_pool_close() < SlowStreamDepth) begin
        for (int n = 0; n < SlowPoolLines; n++) begin
          int i = (next + n) % SlowPoolLines;
          if (!slow_pool_open[i] && u_host.cpu_idle(slow_pool[i])) begin
            u_host.script_snoop(slow_pool[i], SnpCur);
            slow_pool_open[i] = 1'b1;
            slow_stream_sent++;
            next = i + 1;
            break;
          end
        end
      end
      clocks(1);
    end
  endtask

  task automatic slow_stream_stop(string what);
    int n = 0;
    slow_stream_on = 1'b0;
    clocks(1);
    while (slow_pool_close() > 0) begin
      clocks(1);
      if (++n > 3000) finish_test($sformatf("%s: stream snoops not answered", what));
    end
  endtask

  function automatic int slow_stream_between(longint from, longint to);
    int n = 0;
    foreach (slow_stream_rsp[i]) if (slow_stream_rsp[i] > from && slow_stream_rsp[i] <= to) n++;
    return n;
  endfunction

  // ===========================================================================
  // Read halves drained by fill stalls under snoops
  // ===========================================================================

  localparam int SnoopMacroRounds = 3;
  localparam int SnoopMacroAhead[SnoopMacroRounds] = '{8, 6, 8};

  // A stream at one snoop per cycle is served at the same rate and leaves
  // the bank queue short, so read completions still take one grant in four
  // and free the macro. Urgent write completions ahead of the stream build
  // a backlog of more than 8 snoops first, which stops those grants.
  localparam int SnoopMacroUrgent  = 16;
  localparam int SnoopMacroShallow = 2;

  // A half written in a cycle that no pair of fill stalls freed shows that the
  // stream left the macro idle. The pair taken at A in cycles c and c+1 frees
  // the macros in c+2 and c+3, and a half written there is seen one or two
  // cycles after the last stall cycle.
  localparam int SnoopMacroPairReach = 2;
  localparam int SnoopMacroFreeMax   = 1;

  // Read misses of fresh sets take way 0 and hold their half 0. The measured
  // ownership read of the same way holds its half 0 too and has a parked
  // snoop. Its half follows theirs while SnpCur to M lines of way 0 reach
  // the bank one per cycle.
  task automatic snoop_macro_round(int round, int ahead, output bit reached);
    longint      queue_line[DrainMaxReads];
    int          queue_cqid[DrainMaxReads];
    longint      urgent_line[SnoopMacroUrgent];
    int          urgent_cqid[SnoopMacroUrgent];
    h2d_req_op_e urgent_op[SnoopMacroUrgent];
    longint      line  = set_line(SlowBank, slow_fresh_set(SlowBank), 0);
    int          cqid;
    h2d_req_op_e op    = h2d_req_op_e'((round + seed) % 3);
    mesi_e       state = (round % 2) ? MesiM : MesiE;
    longint      begun;
    longint      budget;
    longint      answered;
    longint      written  = -1;
    longint      latency;
    int          seen;
    int          free_writes = 0;
    longint      reach = 0;
    int          stalls;
    int          streamed;
    int          shallow;
    bit          sent;
    int          n = 0;
    string       what  = $sformatf("round %0d, %0d read halves ahead", round, ahead);

    for (int k = 0; k < ahead; k++) begin
      queue_line[k] = set_line(SlowBank, slow_fresh_set(SlowBank), 0);
      u_host.hold(queue_line[k], 1'b1);
      read(SlowFillPort, mk(k, queue_line[k] * LineBytes));
    end
    u_host.hold(line, 1'b1);
    read(SlowOwnPort, mk(SlowOwnId, line * LineBytes));
    for (int i = 0; i < SnoopMacroUrgent; i++) begin
      urgent_line[i] = set_line(SlowBank, slow_fresh_set(SlowBank), 0);
      urgent_op[i]   = h2d_req_op_e'((i + round + seed) % 3);
      u_host.hold(urgent_line[i], 1'b1);
      write(0, mk(i, urgent_line[i] * LineBytes + 8 * (1 + i % 6), 0, 3), 1'b0);
    end

    for (int i = 0; i < SnoopMacroUrgent; i++) begin
      wait_head(urgent_line[i], urgent_cqid[i]);
      check(u_host.jobs[urgent_cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what,
                      urgent_line[i]));
      u_host.script_grant(urgent_cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(urgent_cqid[i]);
      u_host.script_half(urgent_cqid[i], 0);
    end
    for (int k = 0; k < ahead; k++) begin
      wait_head(queue_line[k], queue_cqid[k]);
      check(u_host.jobs[queue_cqid[k]].op == D2hRdShared,
            $sformatf("%s: read of line 0x%0h did not send RdShared", what, queue_line[k]));
      u_host.script_grant(queue_cqid[k], MesiS);
      u_host.script_go(queue_cqid[k]);
      u_host.script_half(queue_cqid[k], 1);
    end
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn,
          $sformatf("%s: ownership read of line 0x%0h did not send RdOwn", what, line));
    u_host.script_grant(cqid, state);
    u_host.script_go(cqid);
    clocks(10);
    u_host.script_half(cqid, 1);
    clocks(20);
    u_host.script_snoop(line, op);
    for (int i = 0; i < SnoopMacroUrgent; i++) u_host.script_snoop(urgent_line[i], urgent_op[i]);
    clocks(60);
    check(!race_answered(line) && !u_host.cpu_idle(line),
          $sformatf("%s: snoop to line 0x%0h answered before its last half", what, line));
    for (int i = 0; i < SnoopMacroUrgent; i++)
      check(!race_answered(urgent_line[i]) && !u_host.cpu_idle(urgent_line[i]),
            $sformatf("%s: snoop to line 0x%0h answered before its last half", what,
                      urgent_line[i]));

    // stream and backlog first, so the bank queue is deep before the halves
    slow_stream_on = 1'b1;
    fork
      slow_stream();
    join_none
    clocks(SlowStreamLead);
    for (int i = 0; i < SnoopMacroUrgent; i += 2) begin
      u_host.script_half(urgent_cqid[i], 1);
      if (i + 1 < SnoopMacroUrgent) u_host.script_half(urgent_cqid[i+1], 1);
      clocks(1);
    end
    clocks(SlowStreamWarmup);

    slow_watch_on();
    begun = cycle;
    for (int k = 0; k < ahead; k += 2) begin
      u_host.script_half(queue_cqid[k], 0);
      if (k + 1 < ahead) u_host.script_half(queue_cqid[k+1], 0);
      clocks(1);
    end
    do begin
      sent = 1'b1;
      for (int k = 0; k < ahead; k++)
        if (u_host.jobs.exists(queue_cqid[k]) && !u_host.jobs[queue_cqid[k]].half_sent[0])
          sent = 1'b0;
      if (!sent) clocks(1);
      if (++n > 200) finish_test($sformatf("%s: queued halves were not sent", what));
    end while (!sent);
    u_host.script_half(cqid, 0);
    race_wait_snoop(line, what);
    clocks(4);
    slow_watch_off();
    slow_stream_stop(what);

    budget   = u_host.snp_budget_at[line];
    answered = u_host.snp_rsp_at[line];
    latency  = drain_measure(line, op, state, 1'b1, what);
    for (int i = 0; i < SnoopMacroUrgent; i++)
      void'(wait_check_snoop(urgent_line[i], urgent_op[i], MesiM, 1'b1, what));

    // halves of the macro written from the measured half's arrival to its
    // answer, the last of them the measured half itself
    seen = slow_writes_between(budget, answered) - 1;
    foreach (slow_busy_writes[i]) begin
      longint stall = slow_stall_before(slow_busy_writes[i]);
      if (slow_busy_writes[i] > answered) continue;
      if (stall < 0 || slow_busy_writes[i] - stall > SnoopMacroPairReach) free_writes++;
      else if (slow_busy_writes[i] - stall > reach) reach = slow_busy_writes[i] - stall;
      if (slow_busy_writes[i] > written) written = slow_busy_writes[i];
    end
    stalls   = drain_stalls(begun, answered);
    streamed = slow_stream_between(begun, answered);
    shallow  = slow_shallow_between(begun, written);
    $display("%s: %s, %0d halves of the macro written after the measured half came, %s",
             test_name, what, seen,
             $sformatf("%0d of them outside a stall pair, the others at most %0d cycles %s",
                       free_writes, reach,
                       $sformatf("after a stall, %0d fill stall cycles", stalls)));
    $display("%s: %s, %0d stream responses in %0d cycles, %0d cycles with 8 snoops %s",
             test_name, what, streamed, answered - begun, shallow, "queued or fewer");
    $display("%s: %s, last half written %0d cycles after it came, %s", test_name, what,
             written - budget, $sformatf("snoop answered after %0d cycles", latency));
    reached = (seen >= ahead - 2) && (free_writes <= SnoopMacroFreeMax) && (stalls > 0) &&
              (shallow <= SnoopMacroShallow);

    for (int k = 0; k < ahead; k++) u_host.hold(queue_line[k], 1'b0);
    for (int i = 0; i < SnoopMacroUrgent; i++) u_host.hold(urgent_line[i], 1'b0);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a request completed with SLVERR", what));
    race_host_copy(line, what);
    for (int i = 0; i < SnoopMacroUrgent; i++) race_host_copy(urgent_line[i], what);
    read(0, mk(0, line * LineBytes));
    wait_idle();
  endtask

  task automatic test_wait_snoop_macro();
    bit reached;
    int count = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    slow_stream_sent  = 0;
    slow_stream_wrong = 0;
    slow_stream_worst = 0;
    slow_stream_rsp.delete();
    slow_pool_fill();
    reg_write(RegPortCtrl, 32'(1 << SlowOwnPort));
    for (int r = 0; r < SnoopMacroRounds; r++) begin
      snoop_macro_round(r, SnoopMacroAhead[r], reached);
      if (reached) count++;
    end
    reg_write(RegPortCtrl, 32'h0);
    drain_report("wait_snoop_macro");
    $display("wait_snoop_macro: %0d stream snoops, worst %0d cycles after acceptance, %s",
             slow_stream_sent, slow_stream_worst,
             $sformatf("%0d of %0d rounds reached the case", count, SnoopMacroRounds));
    check(slow_stream_wrong == 0,
          $sformatf("wait_snoop_macro: %0d stream snoops not answered RspVFwdV",
                    slow_stream_wrong));
    check(count > 0, $sformatf("%s: no round drained its halves through stall pairs alone",
                               "wait_snoop_macro"));
  endtask

  // ===========================================================================
  // Half of another bank behind a run of one macro in both lanes
  // ===========================================================================

  localparam int LaneRunRounds = 3;
  localparam int LaneRunHalves[LaneRunRounds] = '{60, 62, 62};
  localparam bit LaneRunMerges[LaneRunRounds] = '{1'b0, 1'b0, 1'b1};
  localparam int LaneRunMaxHalves = 62;
  localparam int LaneRunIds       = DrainIds - NumDataLanes;

  // The run still holds about 31 halves when the measured ones come, the
  // measured halves wait in the lanes for them, and port hits reach the
  // macro while it drains.
  localparam int LaneRunPending = 31;
  localparam int LaneRunWaitMin = 24;
  localparam int LaneRunHitsMin = 8;

  function automatic int slow_queued(int port, bit write);
    case (port)
      0:       return write ? g_axi[0].u_axi.aw_q.size() : g_axi[0].u_axi.ar_q.size();
      1:       return write ? g_axi[1].u_axi.aw_q.size() : g_axi[1].u_axi.ar_q.size();
      2:       return write ? g_axi[2].u_axi.aw_q.size() : g_axi[2].u_axi.ar_q.size();
      default: return write ? g_axi[3].u_axi.aw_q.size() : g_axi[3].u_axi.ar_q.size();
    endcase
  endfunction

  // Partial write hits merge and hold the macro for two cycles, so the few
  // port grants of the hold's clear cycles take it for longer. Port 3 sends
  // no reads, because its run reads would hold their IDs' R order.
  task automatic slow_feed_merges();
    int step = 0;
    while (stall_hits_on) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (slow_queued(p, 1'b1) < 2)
          write(p, mk(DrainFeedId0 + step % DrainFeedId0,
                      stall_hit_line(p, (2 * step + 1) % StallHitSets) * LineBytes), 1'b1);
        if (p < StallHitPorts && slow_queued(p, 1'b0) < 2)
          read(p, mk(step % 16, stall_hit_line(p, (2 * step) % StallHitSets) * LineBytes));
      end
      step++;
      clocks(1);
    end
  endtask

  task automatic slow_feed_on(bit merges);
    if (!merges) begin
      drain_feed_on(1'b1);
      return;
    end
    stall_hits_on = 1'b1;
    fork
      slow_feed_merges();
    join_none
    clocks(DrainWarmup);
  endtask

  // Read misses of fresh sets of the busy bank take way 0 and hold their
  // half 0, which comes two per cycle under the hit feed. Two ownership
  // reads of the other bank then get their last halves, one per lane.
  task automatic lane_run_round(int round, int halves, bit merges, output bit reached);
    longint      run_line[LaneRunMaxHalves];
    int          run_cqid[LaneRunMaxHalves];
    longint      line[NumDataLanes];
    int          cqid[NumDataLanes];
    h2d_req_op_e op[NumDataLanes];
    mesi_e       state[NumDataLanes];
    longint      begun;
    longint      budget = 0;
    longint      finish = 0;
    longint      lane_wait = -1;
    longint      worst = 0;
    longint      hits;
    int          pending;
    bit          sent;
    int          n = 0;
    string       what = $sformatf("round %0d, %0d halves in the run", round, halves);

    if (merges) what = {what, ", merging hits"};
    for (int k = 0; k < halves; k++) begin
      run_line[k] = set_line(SlowBank, slow_fresh_set(SlowBank), 0);
      u_host.hold(run_line[k], 1'b1);
      read(SlowOwnPort, mk(k % LaneRunIds, run_line[k] * LineBytes));
    end
    for (int j = 0; j < NumDataLanes; j++) begin
      line[j]  = set_line(SlowOtherBank, slow_fresh_set(SlowOtherBank), 0);
      op[j]    = h2d_req_op_e'((j + round + seed) % 3);
      state[j] = ((j + round) % 2) ? MesiM : MesiE;
      u_host.hold(line[j], 1'b1);
      read(SlowOwnPort, mk(LaneRunIds + j, line[j] * LineBytes));
    end

    for (int k = 0; k < halves; k++) begin
      wait_head(run_line[k], run_cqid[k]);
      check(u_host.jobs[run_cqid[k]].op == D2hRdOwn,
            $sformatf("%s: read of line 0x%0h did not send RdOwn", what, run_line[k]));
      u_host.script_grant(run_cqid[k], MesiE);
      u_host.script_go(run_cqid[k]);
      u_host.script_half(run_cqid[k], 1);
    end
    for (int j = 0; j < NumDataLanes; j++) begin
      wait_head(line[j], cqid[j]);
      check(u_host.jobs[cqid[j]].op == D2hRdOwn,
            $sformatf("%s: ownership read of line 0x%0h did not send RdOwn", what, line[j]));
      u_host.script_grant(cqid[j], state[j]);
      u_host.script_go(cqid[j]);
    end
    clocks(10);
    for (int j = 0; j < NumDataLanes; j++) u_host.script_half(cqid[j], 1);
    clocks(halves);
    for (int j = 0; j < NumDataLanes; j++) u_host.script_snoop(line[j], op[j]);
    clocks(40);
    for (int j = 0; j < NumDataLanes; j++)
      check(!race_answered(line[j]) && !u_host.cpu_idle(line[j]),
            $sformatf("%s: snoop to line 0x%0h answered before its last half", what, line[j]));

    slow_feed_on(merges);
    slow_watch_on();
    hits  = stall_hit_beats;
    begun = cycle;
    for (int k = 0; k < halves; k += 2) begin
      u_host.script_half(run_cqid[k], 0);
      if (k + 1 < halves) u_host.script_half(run_cqid[k+1], 0);
      clocks(1);
    end

    // The host sends scripted halves in line order, so the measured halves
    // are scripted only once the whole run has left.
    do begin
      sent = 1'b1;
      for (int k = 0; k < halves; k++)
        if (u_host.jobs.exists(run_cqid[k]) && !u_host.jobs[run_cqid[k]].half_sent[0])
          sent = 1'b0;
      if (!sent) clocks(1);
      if (++n > 400) finish_test($sformatf("%s: run halves were not sent", what));
    end while (!sent);
    for (int j = 0; j < NumDataLanes; j++) u_host.script_half(cqid[j], 0);
    for (int j = 0; j < NumDataLanes; j++) race_wait_snoop(line[j], what);
    clocks(4);
    slow_watch_off();
    hits = stall_hit_beats - hits;

    for (int j = 0; j < NumDataLanes; j++) begin
      longint latency = drain_measure(line[j], op[j], state[j], 1'b1, what);
      if (latency > worst) worst = latency;
      if (u_host.snp_budget_at[line[j]] > budget) budget = u_host.snp_budget_at[line[j]];
      if (u_host.snp_rsp_at[line[j]] > finish) finish = u_host.snp_rsp_at[line[j]];
    end

    // run halves still queued when the measured halves came, and the wait of
    // the later measured half for its own fill queue
    pending = slow_writes_between(budget, finish);
    foreach (slow_other_writes[i])
      if (slow_other_writes[i] >= budget && slow_other_writes[i] - budget > lane_wait)
        lane_wait = slow_other_writes[i] - budget;
    check(slow_other_writes.size() == NumDataLanes,
          $sformatf("%s: %0d read halves written in bank %0d, expected %0d", what,
                    slow_other_writes.size(), SlowOtherBank, NumDataLanes));
    $display("%s: %s, %0d run halves written after the measured halves came, %s",
             test_name, what, pending,
             $sformatf("measured half in its fill queue after %0d cycles", lane_wait));
    $display("%s: %s, %0d hit beats and %0d fill stall cycles in %0d cycles, worst %0d cycles",
             test_name, what, hits, drain_stalls(begun, finish), finish - begun, worst);
    reached = (pending >= LaneRunPending) && (lane_wait >= LaneRunWaitMin) &&
              (hits >= LaneRunHitsMin);

    drain_feed_off();
    for (int k = 0; k < halves; k++) u_host.hold(run_line[k], 1'b0);
    for (int j = 0; j < NumDataLanes; j++) u_host.hold(line[j], 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a request completed with SLVERR", what));
    for (int j = 0; j < NumDataLanes; j++) begin
      race_host_copy(line[j], what);
      read(j, mk(j, line[j] * LineBytes));
    end
    wait_idle();
  endtask

  task automatic test_wait_lane_run();
    bit reached;
    int count = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    reg_write(RegPortCtrl, 32'(1 << SlowOwnPort));
    for (int r = 0; r < LaneRunRounds; r++) begin
      lane_run_round(r, LaneRunHalves[r], LaneRunMerges[r], reached);
      if (reached) count++;
    end
    reg_write(RegPortCtrl, 32'h0);
    drain_report("wait_lane_run");
    $display("wait_lane_run: %0d of %0d rounds held %0d run halves ahead %s", count,
             LaneRunRounds, LaneRunPending,
             $sformatf("and a lane wait of %0d cycles or more under hits", LaneRunWaitMin));
    check(count > 0, $sformatf("wait_lane_run: no round held %0d run halves %s", LaneRunPending,
                               "ahead of the measured halves"));
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("wait_snoop_macro", test_wait_snoop_macro())
  `HWD_TEST("wait_lane_run", test_wait_lane_run())

  localparam string SlowTestNames = " wait_snoop_macro wait_lane_run ";

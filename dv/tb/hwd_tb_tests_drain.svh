// =============================================================================
// hwd_tb_tests_drain.svh : top-level test programs, snoop waits under drains
// =============================================================================

  localparam int DrainBank     = StallBank;
  localparam int DrainPort     = StallMissPort;
  localparam int DrainSet0     = 64;
  localparam int DrainWarmup   = 100;
  localparam int DrainMaxTrk   = NumSnpSlots;
  localparam int DrainMaxReads = 16;
  localparam int DrainMaxQueue = 8;
  localparam int DrainIds      = 1 << AxiIdW;

  // how the last GO or half of a tracker arrives in the run
  localparam int DrainHalf0 = 0;
  localparam int DrainHalf1 = 1;
  localparam int DrainGo    = 2;
  localparam int DrainPlain = 3;

  // A read whose R beat comes this long after a measured half was sent still
  // had its half queued when that half arrived.
  localparam int DrainQueuedGap = 16;

  // ===========================================================================
  // Run description
  // ===========================================================================

  int     drain_trackers;
  int     drain_bank[DrainMaxTrk];
  int     drain_kind[DrainMaxTrk];
  int     drain_at[DrainMaxTrk];
  int     drain_lag[DrainMaxTrk];
  int     drain_reads;
  int     drain_read_at[DrainMaxReads];
  int     drain_queued;
  int     drain_queue_at[DrainMaxQueue];
  int     drain_next_set[NumBanks];

  // state of the current run
  longint      drain_line[DrainMaxTrk];
  int          drain_cqid[DrainMaxTrk];
  h2d_req_op_e drain_op[DrainMaxTrk];
  longint      drain_read_line[DrainMaxReads];
  int          drain_read_cqid[DrainMaxReads];
  longint      drain_queue_line[DrainMaxQueue];
  h2d_req_op_e drain_queue_op[DrainMaxQueue];
  mesi_e       drain_queue_state[DrainMaxQueue];
  int          drain_round;

  // results of the test
  longint drain_late_worst;
  longint drain_worst;
  longint drain_worst_accept;
  string  drain_worst_what;
  int     drain_count;

  function automatic int drain_fresh_set(int bank);
    int set = DrainSet0 + drain_next_set[bank];
    drain_next_set[bank]++;
    if (set >= NumSets) tb_error($sformatf("bank %0d has no fresh set left", bank));
    return set;
  endfunction

  function automatic void drain_clear();
    drain_trackers = 0;
    drain_reads    = 0;
    drain_queued   = 0;
  endfunction

  function automatic void drain_add(int bank, int kind, int at, int lag);
    drain_bank[drain_trackers] = bank;
    drain_kind[drain_trackers] = kind;
    drain_at[drain_trackers]   = at;
    drain_lag[drain_trackers]  = lag;
    drain_trackers++;
  endfunction

  function automatic void drain_add_read(int at);
    drain_read_at[drain_reads] = at;
    drain_reads++;
  endfunction

  function automatic void drain_add_queued(int at);
    drain_queue_at[drain_queued] = at;
    drain_queued++;
  endfunction

  function automatic bit drain_snooped(int i);
    return drain_kind[i] != DrainPlain;
  endfunction

  function automatic bit drain_parked_early(int i);
    return drain_kind[i] == DrainHalf0 || drain_kind[i] == DrainHalf1;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  bit     drain_watch;
  longint drain_stall_at[$];
  int     drain_late_parks;
  int     drain_parks;
  longint drain_r_at[DrainIds];
  bit     drain_r_seen[DrainIds];

  always @(posedge clk) begin
    if (drain_watch && u_dut.fill_stall[DrainBank]) drain_stall_at.push_back(cycle);
    for (int id = 0; id < DrainIds; id++) begin
      if (axi_r_valid[DrainPort] && axi_r_ready[DrainPort] &&
          int'(axi_r[DrainPort].id) == id && !drain_r_seen[id]) begin
        drain_r_seen[id] = 1'b1;
        drain_r_at[id]   = cycle;
      end
    end
  end

  // A park counts as late when the slice already shows every GO and half of
  // its tracker, so the tracker's age starts only after the park.
  `define DRAIN_PARK_WATCH(B) \
    always @(posedge clk) begin \
      if (drain_watch) begin \
        if (u_dut.g_bank[B].u_trk.park_valid_i) begin \
          drain_parks++; \
          if (u_dut.g_bank[B].u_trk.ctl_q[u_dut.g_bank[B].u_trk.park_i.idx].got_go && \
              u_dut.g_bank[B].u_trk.ctl_q[u_dut.g_bank[B].u_trk.park_i.idx].seen == 2'b11) \
            drain_late_parks++; \
        end \
        if (u_dut.g_bank[B].u_trk.dpark_valid_i) begin \
          drain_parks++; \
          if (u_dut.g_bank[B].u_trk.ctl_q[u_dut.g_bank[B].u_trk.dpark_i.idx].got_go && \
              u_dut.g_bank[B].u_trk.ctl_q[u_dut.g_bank[B].u_trk.dpark_i.idx].seen == 2'b11) \
            drain_late_parks++; \
        end \
      end \
    end

  `DRAIN_PARK_WATCH(0)
  `DRAIN_PARK_WATCH(1)
  `DRAIN_PARK_WATCH(2)
  `DRAIN_PARK_WATCH(3)

  `undef DRAIN_PARK_WATCH

  function automatic int drain_stalls(longint from, longint to);
    int n = 0;
    foreach (drain_stall_at[i]) if (drain_stall_at[i] >= from && drain_stall_at[i] <= to) n++;
    return n;
  endfunction

  function automatic void drain_r_clear();
    for (int id = 0; id < DrainIds; id++) drain_r_seen[id] = 1'b0;
  endfunction

  // ===========================================================================
  // Measurement
  // ===========================================================================

  function automatic void drain_reset_results();
    drain_worst        = 0;
    drain_late_worst   = 0;
    drain_worst_accept = 0;
    drain_worst_what   = "none";
    drain_count        = 0;
    wait_worst         = 0;
    wait_worst_accept  = 0;
    wait_worst_fwd     = 0;
  endfunction

  // Checks the answer against the snoop table for the state the line ends
  // in, and returns the wait from the event the budget counts from.
  function automatic longint drain_measure(longint line, h2d_req_op_e op, mesi_e state,
                                           bit parked, string what);
    longint latency = wait_check_snoop(line, op, state, parked, what);
    longint accept  = u_host.snp_rsp_at[line] - u_host.snp_accept_at[line];
    drain_count++;
    if (latency > drain_worst) begin
      drain_worst      = latency;
      drain_worst_what = $sformatf("%s, %s to line 0x%0h", what, op.name(), line);
    end
    if (accept > drain_worst_accept) drain_worst_accept = accept;
    return latency;
  endfunction

  function automatic void drain_report(string name);
    $display("%s: %0d snoops measured, worst %0d cycles after the budget start (%s), limit %0d",
             name, drain_count, drain_worst, drain_worst_what, WaitRspLimit);
    $display("%s: worst %0d cycles after acceptance, worst data %0d cycles after its response",
             name, drain_worst_accept, wait_worst_fwd);
    check(drain_count > 0, $sformatf("%s: no snoop was measured", name));
  endfunction

  function automatic mesi_e drain_model_state(longint line);
    case (ref_line_state(line))
      OwnStateS: return MesiS;
      OwnStateE: return MesiE;
      OwnStateM: return MesiM;
      default:   return MesiI;
    endcase
  endfunction

  // ===========================================================================
  // Hit feed
  // ===========================================================================

  // Port 3 also writes whole lines of its own sets, with IDs the reads and
  // writes under test never use, so the macro sees an op in nearly every cycle.
  localparam int DrainFeedId0 = 8;

  int drain_step;

  task automatic drain_hit_lines();
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < StallHitSets; i++) write(p, mk(i, stall_hit_line(p, i) * LineBytes), 1'b0);
    wait_idle();
  endtask

  task automatic drain_feed_port3();
    while (stall_hits_on) begin
      if (g_axi[DrainPort].u_axi.aw_q.size() < 2) begin
        write(DrainPort, mk(DrainFeedId0 + drain_step % DrainFeedId0,
                            stall_hit_line(DrainPort, (2 * drain_step + 1) % StallHitSets) *
                            LineBytes), 1'b0);
        drain_step++;
      end
      clocks(1);
    end
  endtask

  task automatic drain_feed_on(bit all_ports = 1'b0);
    stall_hits_on = 1'b1;
    fork
      stall_feed();
    join_none
    if (all_ports)
      fork
        drain_feed_port3();
      join_none
    clocks(DrainWarmup);
  endtask

  task automatic drain_feed_off();
    stall_hits_on = 1'b0;
    clocks(2);
  endtask

  // ===========================================================================
  // Parked run
  // ===========================================================================

  // Partial write misses of fresh sets take way 0 and send RdOwn. Trackers
  // whose last message is a half get their GO, their other half and a parked
  // snoop before the run. The others get both halves and wait for a GO. Read
  // misses of the fill bank and the lines of the queued snoops are set up as
  // well, and the queued lines in M are written now.
  task automatic drain_setup(string what);
    for (int j = 0; j < drain_queued; j++) begin
      drain_queue_line[j] = set_line(DrainBank, drain_fresh_set(DrainBank), 0);
      drain_queue_op[j]   = h2d_req_op_e'((j + drain_round + seed) % 3);
      if (j % 2 == 1) write(DrainPort, mk(j, drain_queue_line[j] * LineBytes), 1'b0);
    end
    wait_idle();
    for (int j = 0; j < drain_queued; j++)
      drain_queue_state[j] = drain_model_state(drain_queue_line[j]);

    for (int i = 0; i < drain_trackers; i++) begin
      drain_line[i] = set_line(drain_bank[i], drain_fresh_set(drain_bank[i]), 0);
      drain_op[i]   = h2d_req_op_e'((i + drain_round + seed) % 3);
      u_host.hold(drain_line[i], 1'b1);
      write(DrainPort, mk(i % 16, drain_line[i] * LineBytes + 8 * (1 + i % 6), 0, 3), 1'b0);
    end
    for (int k = 0; k < drain_reads; k++) begin
      drain_read_line[k] = set_line(DrainBank, drain_fresh_set(DrainBank), 0);
      u_host.hold(drain_read_line[k], 1'b1);
      read(DrainPort, mk(k, drain_read_line[k] * LineBytes));
    end

    for (int i = 0; i < drain_trackers; i++) begin
      wait_head(drain_line[i], drain_cqid[i]);
      check(u_host.jobs[drain_cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, drain_line[i]));
      u_host.script_grant(drain_cqid[i], (i % 2) ? MesiM : MesiE);
      if (drain_parked_early(i)) u_host.script_go(drain_cqid[i]);
    end
    for (int k = 0; k < drain_reads; k++) begin
      wait_head(drain_read_line[k], drain_read_cqid[k]);
      check(u_host.jobs[drain_read_cqid[k]].op == D2hRdShared,
            $sformatf("%s: read of line 0x%0h did not send RdShared", what, drain_read_line[k]));
      u_host.script_grant(drain_read_cqid[k], MesiS);
      u_host.script_go(drain_read_cqid[k]);
    end

    clocks(10);
    for (int i = 0; i < drain_trackers; i++) begin
      case (drain_kind[i])
        DrainHalf0: u_host.script_half(drain_cqid[i], 1);
        DrainHalf1: u_host.script_half(drain_cqid[i], 0);
        default: begin
          u_host.script_half(drain_cqid[i], 0);
          u_host.script_half(drain_cqid[i], 1);
        end
      endcase
    end
    clocks(30);
    for (int i = 0; i < drain_trackers; i++)
      if (drain_parked_early(i)) u_host.script_snoop(drain_line[i], drain_op[i]);
    clocks(70);
    for (int i = 0; i < drain_trackers; i++)
      if (drain_parked_early(i))
        check(!race_answered(drain_line[i]) && !u_host.cpu_idle(drain_line[i]),
              $sformatf("%s: snoop to line 0x%0h answered before its last half", what,
                        drain_line[i]));
  endtask

  // Sends the scripted run, waits for every snoop and measures each one.
  // Returns the first cycle of the run, the last response and the cycles in
  // which three budgets started.
  task automatic drain_go(string what, output longint start, output longint finish,
                          output int three, output longint worst);
    int first = 0;
    int last  = 0;
    int per_cycle[longint];

    for (int i = 0; i < drain_trackers; i++) begin
      if (drain_at[i] < first) first = drain_at[i];
      if (drain_at[i] + drain_lag[i] > last) last = drain_at[i] + drain_lag[i];
    end
    for (int k = 0; k < drain_reads; k++) begin
      if (drain_read_at[k] < first) first = drain_read_at[k];
      if (drain_read_at[k] > last) last = drain_read_at[k];
    end
    for (int j = 0; j < drain_queued; j++) begin
      if (drain_queue_at[j] < first) first = drain_queue_at[j];
      if (drain_queue_at[j] > last) last = drain_queue_at[j];
    end

    drain_stall_at.delete();
    drain_late_parks = 0;
    drain_parks      = 0;
    drain_watch      = 1'b1;
    start            = cycle - first;
    for (int t = first; t <= last; t++) begin
      for (int i = 0; i < drain_trackers; i++) begin
        case (drain_kind[i])
          DrainHalf0: if (t == drain_at[i]) u_host.script_half(drain_cqid[i], 0);
          DrainHalf1: if (t == drain_at[i]) u_host.script_half(drain_cqid[i], 1);
          DrainPlain: if (t == drain_at[i]) u_host.script_go(drain_cqid[i]);
          default: begin
            if (t == drain_at[i]) u_host.script_go(drain_cqid[i]);
            if (t == drain_at[i] + drain_lag[i]) u_host.script_snoop(drain_line[i], drain_op[i]);
          end
        endcase
      end
      for (int k = 0; k < drain_reads; k++)
        if (t == drain_read_at[k]) u_host.script_half(drain_read_cqid[k], 0);
      for (int j = 0; j < drain_queued; j++)
        if (t == drain_queue_at[j]) u_host.script_snoop(drain_queue_line[j], drain_queue_op[j]);
      clocks(1);
    end

    for (int i = 0; i < drain_trackers; i++)
      if (drain_snooped(i)) race_wait_snoop(drain_line[i], what);
    for (int j = 0; j < drain_queued; j++) race_wait_snoop(drain_queue_line[j], what);
    drain_watch = 1'b0;

    finish = 0;
    worst  = 0;
    for (int i = 0; i < drain_trackers; i++) begin
      longint latency;
      if (!drain_snooped(i)) continue;
      latency = drain_measure(drain_line[i], drain_op[i], MesiM, drain_parked_early(i), what);
      if (latency > worst) worst = latency;
      if (drain_kind[i] == DrainGo && latency > drain_late_worst) drain_late_worst = latency;
      if (u_host.snp_rsp_at[drain_line[i]] > finish) finish = u_host.snp_rsp_at[drain_line[i]];
      per_cycle[u_host.snp_budget_at[drain_line[i]]] =
        (per_cycle.exists(u_host.snp_budget_at[drain_line[i]])
         ? per_cycle[u_host.snp_budget_at[drain_line[i]]] : 0) + 1;
    end
    for (int j = 0; j < drain_queued; j++) begin
      longint latency = drain_measure(drain_queue_line[j], drain_queue_op[j],
                                      drain_queue_state[j], 1'b0, what);
      if (latency > worst) worst = latency;
      if (u_host.snp_rsp_at[drain_queue_line[j]] > finish)
        finish = u_host.snp_rsp_at[drain_queue_line[j]];
    end
    three = 0;
    foreach (per_cycle[t]) if (per_cycle[t] >= 3) three++;
  endtask

  // Sends the halves still held, lets every request finish and checks the
  // data left in the cache and at the host.
  task automatic drain_finish(string what);
    for (int k = 0; k < drain_reads; k++) u_host.script_half(drain_read_cqid[k], 1);
    for (int i = 0; i < drain_trackers; i++) u_host.hold(drain_line[i], 1'b0);
    for (int k = 0; k < drain_reads; k++) u_host.hold(drain_read_line[k], 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a request completed with SLVERR", what));
    for (int i = 0; i < drain_trackers; i++) begin
      if (drain_snooped(i)) race_host_copy(drain_line[i], what);
      read(i % NumPorts, mk(i % 16, drain_line[i] * LineBytes));
    end
    wait_idle();
  endtask

  // ===========================================================================
  // Three budgets per cycle with fill stalls
  // ===========================================================================

  localparam int ThreeRounds = 3;
  localparam int ThreeCycles = 10;
  localparam int ThreePairs  = 4;
  localparam int ThreeLag[ThreeRounds] = '{0, 0, 1};

  // Read halves of way 0 keep the fill queue asking for stall pairs through
  // the run. One per lane waits at the head as the run starts, and the rest
  // follow the run one per cycle, so no host half queues behind them.
  localparam int ThreeEarlyReads = 2;
  localparam int ThreeLateReads  = 8;
  localparam int ThreeEarlyAt    = -4;

  // Each cycle of the run finishes one tracker per lane by its last half and
  // a third by its GO, whose snoop is accepted `lag` cycles later.
  function automatic void three_plan(int lag, int late_at);
    drain_clear();
    for (int t = 0; 3 * t < NumSnpSlots; t++) begin
      drain_add(DrainBank, DrainHalf0, t, 0);
      if (3 * t + 1 < NumSnpSlots) drain_add(DrainBank, DrainHalf1, t, 0);
      if (3 * t + 2 < NumSnpSlots) drain_add(DrainBank, DrainGo, t - lag, lag);
    end
    for (int k = 0; k < ThreeEarlyReads; k++) drain_add_read(ThreeEarlyAt);
    for (int k = 0; k < ThreeLateReads; k++) drain_add_read(late_at + k);
  endfunction

  task automatic three_round(int round, int lag, output int pairs, output int three);
    string  what = $sformatf("round %0d, snoops %0d cycles after their GO", round, lag);
    longint start;
    longint finish;
    longint worst;
    int     stalls;

    drain_round = round;
    three_plan(lag, ThreeCycles + 1);
    drain_setup(what);
    drain_feed_on();
    drain_go(what, start, finish, three, worst);
    stalls = drain_stalls(start, finish);
    pairs  = stalls / 2;
    $display("%s: %s, %0d cycles with three budget starts, %0d fill stall cycles in the run, %s",
             test_name, what, three, stalls,
             $sformatf("%0d late parks, worst %0d cycles", drain_late_parks, worst));
    drain_feed_off();
    drain_finish(what);
  endtask

  task automatic test_wait_three_budgets();
    int pairs;
    int three;
    int reached = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    for (int r = 0; r < ThreeRounds; r++) begin
      three_round(r, ThreeLag[r], pairs, three);
      check(three >= ThreeCycles,
            $sformatf("round %0d: three budgets started in %0d cycles, the case needs %0d", r,
                      three, ThreeCycles));
      if (three >= ThreeCycles && pairs >= ThreePairs) reached++;
    end
    drain_report("wait_three_budgets");
    $display("wait_three_budgets: %0d of %0d rounds held %0d cycles of three budget starts %s",
             reached, ThreeRounds, ThreeCycles,
             $sformatf("and %0d fill stall pairs", ThreePairs));
    check(reached > 0, $sformatf("wait_three_budgets: no round held %0d fill stall pairs %s",
                                 ThreePairs, "in its run"));
  endtask

  // ===========================================================================
  // Snoops accepted after their trackers' data
  // ===========================================================================

  localparam int LateRounds = 4;
  localparam int LateLag[LateRounds] = '{1, 2, 3, 4};
  localparam int LateParksMin = 4;

  task automatic test_wait_late_park();
    int pairs;
    int three;
    int late  = 0;
    int late_worst = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    for (int r = 0; r < LateRounds; r++) begin
      three_round(r, LateLag[r], pairs, three);
      if (drain_late_parks > late_worst) late_worst = drain_late_parks;
      if (drain_late_parks >= LateParksMin && three >= ThreeCycles - 2) late++;
    end
    drain_report("wait_late_park");
    $display("wait_late_park: worst snoop accepted after its tracker's data %0d cycles %s",
             drain_late_worst, "after acceptance");
    $display("wait_late_park: %0d of %0d rounds parked %0d or more snoops %s", late,
             LateRounds, LateParksMin, "on trackers whose data was in");
    check(late > 0, $sformatf("wait_late_park: at most %0d snoops parked late in a round, %s",
                              late_worst, $sformatf("the case needs %0d", LateParksMin)));
  endtask

  // ===========================================================================
  // Queued snoops behind parked completions
  // ===========================================================================

  localparam int QueueRounds  = 3;
  localparam int QueueParked  = NumSnpSlots - DrainMaxQueue;
  localparam int QueuePlain   = 4;
  localparam int QueueAt[QueueRounds] = '{1, 2, 3};
  localparam int QueuePlainAt = 8;

  // Parked trackers finish two per cycle on the lanes while plain completions
  // take their GO around the start, and eight snoops to lines without a
  // tracker reach the bank's queue as the parked completions begin.
  function automatic void queue_plan(int queue_at);
    drain_clear();
    for (int t = 0; 2 * t < QueueParked; t++) begin
      drain_add(DrainBank, DrainHalf0, t, 0);
      drain_add(DrainBank, DrainHalf1, t, 0);
    end
    for (int k = 0; k < QueuePlain; k++) drain_add(DrainBank, DrainPlain, QueuePlainAt + k, 0);
    for (int j = 0; j < DrainMaxQueue; j++) drain_add_queued(queue_at + j);
    for (int k = 0; k < ThreeEarlyReads; k++) drain_add_read(ThreeEarlyAt);
    for (int k = 0; k < ThreeLateReads; k++) drain_add_read(QueueParked / 2 + k);
  endfunction

  task automatic test_wait_queue_parked();
    int     reached = 0;
    longint queue_worst = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    for (int r = 0; r < QueueRounds; r++) begin
      string  what = $sformatf("round %0d, queued snoops from cycle %0d", r, QueueAt[r]);
      longint start;
      longint finish;
      longint worst;
      longint queued = 0;
      int     three;
      int     passed = 0;
      bit     together;
      drain_round = r;
      queue_plan(QueueAt[r]);
      drain_setup(what);
      drain_feed_on();
      drain_go(what, start, finish, three, worst);

      // all eight in the queue at once, and parked completions answered
      // while the last of them waited
      begin
        longint first_rsp   = -1;
        longint last_accept = -1;
        longint last_rsp    = -1;
        longint last_from   = 0;
        for (int j = 0; j < drain_queued; j++) begin
          longint line        = drain_queue_line[j];
          longint wait_cycles = u_host.snp_rsp_at[line] - u_host.snp_accept_at[line];
          if (wait_cycles > queued) queued = wait_cycles;
          if (first_rsp < 0 || u_host.snp_rsp_at[line] < first_rsp)
            first_rsp = u_host.snp_rsp_at[line];
          if (u_host.snp_accept_at[line] > last_accept) last_accept = u_host.snp_accept_at[line];
          if (u_host.snp_rsp_at[line] > last_rsp) begin
            last_rsp  = u_host.snp_rsp_at[line];
            last_from = u_host.snp_accept_at[line];
          end
        end
        together = first_rsp > last_accept;
        for (int i = 0; i < drain_trackers; i++)
          if (drain_snooped(i) && u_host.snp_rsp_at[drain_line[i]] > last_from &&
              u_host.snp_rsp_at[drain_line[i]] < last_rsp)
            passed++;
      end
      $display("%s: %s, %s, %0d parked completions answered while the last waited, %s",
               "wait_queue_parked", what,
               together ? "all 8 queued at once" : "the queue never held all 8", passed,
               $sformatf("worst queued %0d cycles, %0d fill stall cycles in the run", queued,
                         drain_stalls(start, finish)));
      if (together && passed >= DrainMaxQueue) reached++;
      if (queued > queue_worst) queue_worst = queued;
      drain_feed_off();
      drain_finish(what);
    end
    drain_report("wait_queue_parked");
    $display("wait_queue_parked: worst queued snoop %0d cycles after acceptance, %s",
             queue_worst, $sformatf("%0d of %0d rounds reached the case", reached, QueueRounds));
    check(reached > 0,
          "wait_queue_parked: no round held 8 queued snoops behind 8 parked completions");
  endtask

  // ===========================================================================
  // Read halves drained on one busy macro
  // ===========================================================================

  localparam int MacroSet0 = DrainSet0;

  // Read halves of one position and way 0 queue two per cycle behind the hit
  // feed, and the measured half follows them. It belongs to an ownership read
  // of the same bank, or to writes of another bank that only share the lanes.
  task automatic macro_round(int round, int ahead, bit other_bank, int measured,
                             output int pending, output int stalls);
    longint      queue_line[DrainMaxReads];
    int          queue_cqid[DrainMaxReads];
    longint      line[NumDataLanes];
    int          cqid[NumDataLanes];
    h2d_req_op_e op[NumDataLanes];
    mesi_e       state[NumDataLanes];
    int          bank  = other_bank ? 0 : DrainBank;
    longint      sent;
    longint      worst = 0;
    longint      finish = 0;
    longint      begun;
    string       what  = $sformatf("round %0d, %0d read halves ahead", round, ahead);

    for (int k = 0; k < ahead; k++) begin
      queue_line[k] = set_line(DrainBank, drain_fresh_set(DrainBank), 0);
      u_host.hold(queue_line[k], 1'b1);
      read(DrainPort, mk(k, queue_line[k] * LineBytes));
    end
    for (int j = 0; j < measured; j++) begin
      line[j]  = set_line(bank, drain_fresh_set(bank), 0);
      op[j]    = h2d_req_op_e'((j + round + seed) % 3);
      state[j] = ((j + round) % 2) ? MesiM : MesiE;
      u_host.hold(line[j], 1'b1);
      if (other_bank)
        write(DrainPort, mk(j, line[j] * LineBytes + 8 * (1 + j), 0, 3), 1'b0);
      else
        read(DrainPort, mk(DrainIds - 1 - j, line[j] * LineBytes));
    end

    // queued reads hold their second half, measured trackers their first
    for (int k = 0; k < ahead; k++) begin
      wait_head(queue_line[k], queue_cqid[k]);
      u_host.script_grant(queue_cqid[k], (u_host.jobs[queue_cqid[k]].op == D2hRdOwn) ? MesiE
                                                                                      : MesiS);
      u_host.script_go(queue_cqid[k]);
      u_host.script_half(queue_cqid[k], 1);
    end
    for (int j = 0; j < measured; j++) begin
      wait_head(line[j], cqid[j]);
      check(u_host.jobs[cqid[j]].op == D2hRdOwn,
            $sformatf("%s: line 0x%0h did not send RdOwn", what, line[j]));
      u_host.script_grant(cqid[j], state[j]);
      u_host.script_go(cqid[j]);
    end
    clocks(10);
    for (int j = 0; j < measured; j++) u_host.script_half(cqid[j], 1);
    clocks(20);
    for (int j = 0; j < measured; j++) u_host.script_snoop(line[j], op[j]);
    clocks(40);
    for (int j = 0; j < measured; j++)
      check(!race_answered(line[j]) && !u_host.cpu_idle(line[j]),
            $sformatf("%s: snoop to line 0x%0h answered before its last half", what, line[j]));

    drain_feed_on(1'b1);
    drain_stall_at.delete();
    drain_r_clear();
    drain_watch = 1'b1;
    begun       = cycle;
    for (int k = 0; k < ahead; k += 2) begin
      u_host.script_half(queue_cqid[k], 0);
      if (k + 1 < ahead) u_host.script_half(queue_cqid[k+1], 0);
      clocks(1);
    end
    sent = cycle + 1;
    for (int j = 0; j < measured; j++) u_host.script_half(cqid[j], 0);
    clocks(1);
    for (int j = 0; j < measured; j++) race_wait_snoop(line[j], what);
    for (int j = 0; j < measured; j++) begin
      longint latency = drain_measure(line[j], op[j], other_bank ? MesiM : state[j], 1'b1, what);
      if (latency > worst) worst = latency;
      if (u_host.snp_rsp_at[line[j]] > finish) finish = u_host.snp_rsp_at[line[j]];
    end
    drain_watch = 1'b0;
    stalls = drain_stalls(begun, finish);

    // queued reads still waiting for their macro when the measured half came
    while (!g_axi[DrainPort].u_axi.idle() && cycle < finish + 400) clocks(1);
    pending = 0;
    for (int k = 0; k < ahead; k++)
      if (drain_r_seen[k] && drain_r_at[k] >= sent + DrainQueuedGap) pending++;
    $display("%s: %s, %0d queued read halves still waiting, %0d fill stall cycles, %s",
             test_name, what, pending, stalls, $sformatf("worst %0d cycles", worst));

    drain_feed_off();
    for (int k = 0; k < ahead; k++) u_host.hold(queue_line[k], 1'b0);
    for (int j = 0; j < measured; j++) u_host.hold(line[j], 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a request completed with SLVERR", what));
    for (int j = 0; j < measured; j++) begin
      race_host_copy(line[j], what);
      read(j, mk(j, line[j] * LineBytes));
    end
    wait_idle();
  endtask

  localparam int ReadDrainRounds = 4;
  localparam int ReadDrainAhead[ReadDrainRounds] = '{4, 6, 8, 12};
  localparam int ReadDrainPending = 3;

  task automatic test_wait_read_drain();
    int pending;
    int stalls;
    int reached = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    reg_write(RegPortCtrl, 32'(1 << DrainPort));
    for (int r = 0; r < ReadDrainRounds; r++) begin
      macro_round(r, ReadDrainAhead[r], 1'b0, 1, pending, stalls);
      if (pending >= ReadDrainPending && stalls > 0) reached++;
    end
    reg_write(RegPortCtrl, 32'h0);
    drain_report("wait_read_drain");
    $display("wait_read_drain: %0d of %0d rounds had %0d or more read halves queued ahead %s",
             reached, ReadDrainRounds, ReadDrainPending, "on the busy macro");
    check(reached > 0, $sformatf("wait_read_drain: no round queued %0d read halves %s",
                                 ReadDrainPending, "ahead of the measured half"));
  endtask

  localparam int LaneDrainRounds = 3;
  localparam int LaneDrainAhead[LaneDrainRounds] = '{12, 16, 16};

  // More read halves than the bank's two fill queues hold, so the lane heads
  // hold halves of the busy bank ahead of the measured ones.
  localparam int LaneDrainPending = 2 * 4 + 1;

  task automatic test_wait_lane_drain();
    int pending;
    int stalls;
    int reached = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    drain_hit_lines();
    for (int r = 0; r < LaneDrainRounds; r++) begin
      macro_round(r, LaneDrainAhead[r], 1'b1, NumDataLanes, pending, stalls);
      if (pending >= LaneDrainPending && stalls > 0) reached++;
    end
    drain_report("wait_lane_drain");
    $display("wait_lane_drain: %0d of %0d rounds had %0d or more read halves of bank %0d %s",
             reached, LaneDrainRounds, LaneDrainPending, DrainBank, "queued ahead");
    check(reached > 0, $sformatf("wait_lane_drain: no round queued %0d read halves %s",
                                 LaneDrainPending, "ahead of the measured halves"));
  endtask

  // ===========================================================================
  // Results of four banks at once
  // ===========================================================================

  localparam int BurstRounds = 2;
  localparam int BurstLag[BurstRounds] = '{0, 1};

  // the back-to-back responses that show the results met at the response
  // arbiter
  localparam int BurstRunMin = NumSnpSlots * 3 / 4;

  int drain_rsp_run;
  int drain_rsp_run_worst;

  always @(posedge clk) begin
    if (drain_watch) begin
      if (d2h_rsp_valid) drain_rsp_run++;
      else drain_rsp_run = 0;
      if (drain_rsp_run > drain_rsp_run_worst) drain_rsp_run_worst = drain_rsp_run;
    end
  end

  // The three trackers that finish in one cycle sit in three banks, and the
  // banks take turns, so every bank runs its parked completions at once.
  function automatic void burst_plan(int lag);
    int n = 0;
    drain_clear();
    for (int t = 0; n < NumSnpSlots; t++) begin
      drain_add((n++) % NumBanks, DrainHalf0, t, 0);
      if (n < NumSnpSlots) drain_add((n++) % NumBanks, DrainHalf1, t, 0);
      if (n < NumSnpSlots) drain_add((n++) % NumBanks, DrainGo, t - lag, lag);
    end
  endfunction

  task automatic test_wait_results_burst();
    int reached = 0;
    wait_init();
    all_ports_quiet();
    drain_reset_results();
    for (int r = 0; r < BurstRounds; r++) begin
      string  what = $sformatf("round %0d, snoops %0d cycles after their GO", r, BurstLag[r]);
      longint start;
      longint finish;
      longint worst;
      int     three;
      drain_round         = r;
      drain_rsp_run       = 0;
      drain_rsp_run_worst = 0;
      burst_plan(BurstLag[r]);
      drain_setup(what);
      drain_go(what, start, finish, three, worst);
      $display("%s: %s, %0d cycles with three budget starts, %0d responses back to back, %s",
               "wait_results_burst", what, three, drain_rsp_run_worst,
               $sformatf("worst %0d cycles", worst));
      if (drain_rsp_run_worst >= BurstRunMin) reached++;
      drain_finish(what);
    end
    drain_report("wait_results_burst");
    check(reached > 0, $sformatf("wait_results_burst: no round sent %0d responses %s",
                                 BurstRunMin, "back to back"));
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("wait_late_park", test_wait_late_park())
  `HWD_TEST("wait_read_drain", test_wait_read_drain())
  `HWD_TEST("wait_lane_drain", test_wait_lane_drain())
  `HWD_TEST("wait_queue_parked", test_wait_queue_parked())
  `HWD_TEST("wait_three_budgets", test_wait_three_budgets())
  `HWD_TEST("wait_results_burst", test_wait_results_burst())

  localparam string DrainTestNames = {
    " wait_late_park wait_read_drain wait_lane_drain wait_queue_parked wait_three_budgets",
    " wait_results_burst "
  };

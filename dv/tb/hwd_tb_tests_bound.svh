// =============================================================================
// hwd_tb_tests_bound.svh : top-level test programs, queued snoop bound
// =============================================================================

  localparam int BoundBank      = 1;
  localparam int BoundSnoops    = NumSnpSlots;
  localparam int BoundRounds    = 6;
  localparam int BoundPhases    = 4;
  localparam int BoundHold      = 2000;
  localparam int BoundParkHold  = 600;
  localparam int BoundParkLead  = 6;
  localparam int BoundRspLimit  = 40;
  localparam int BoundFwdLimit  = 8;
  localparam int BoundVicPerSet = 2;
  localparam int BoundVicSets   = BoundPhases * BoundVicPerSet;
  localparam int BoundWindow    = 16;
  localparam int BoundPortOpen  = 36;

  // sets of the bank under test
  localparam int BoundTargetSet0 = 0;
  localparam int BoundTargetSets = 48;
  localparam int BoundPoolSet0   = 48;
  localparam int BoundPoolSets   = 16;
  localparam int BoundPoolLines  = 64;
  localparam int BoundVicSet0    = 64;
  localparam int BoundMissSet0   = 72;
  localparam int BoundMissSets   = NumSets - BoundMissSet0;

  // target line kinds
  localparam int BoundKindI      = 0;
  localparam int BoundKindS      = 1;
  localparam int BoundKindE      = 2;
  localparam int BoundKindM      = 3;
  localparam int BoundKindVictim = 4;
  localparam int BoundKindParked = 5;
  localparam int BoundKinds      = 6;

  // phases of a round
  localparam int BoundWave    = 0;
  localparam int BoundHeld    = 1;
  localparam int BoundRelease = 2;
  localparam int BoundBehind  = 3;

  localparam string BoundKindName[BoundKinds] = '{"I", "S", "E", "M", "victim", "parked"};
  localparam string BoundPhaseName[BoundPhases] = '{"allocation wave", "saturated hold",
                                                    "release", "behind parked completions"};

  // ===========================================================================
  // Bank request and outstanding snoop monitor
  // ===========================================================================

  bit     bound_active;
  longint bound_aw_count[NumPorts];
  longint bound_req_at[$];
  int     bound_out_max;

  function automatic bit bound_in_bank(logic [AddrW-1:0] addr);
    return int'(addr[LineOffW+:BankW]) == BoundBank;
  endfunction

  always @(posedge clk) begin
    if (bound_active) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_aw_valid[p] && axi_aw_ready[p] && bound_in_bank(axi_aw[p].addr)) begin
          bound_aw_count[p]++;
          bound_req_at.push_back(cycle);
        end
        if (axi_ar_valid[p] && axi_ar_ready[p] && bound_in_bank(axi_ar[p].addr))
          bound_req_at.push_back(cycle);
      end
      while (bound_req_at.size() > 0 && bound_req_at[0] + 4 * BoundWindow < cycle)
        void'(bound_req_at.pop_front());
      if (u_host.snp_sent_count - u_host.rsp_count > bound_out_max)
        bound_out_max = u_host.snp_sent_count - u_host.rsp_count;
    end
  end

  function automatic int bound_recent_requests();
    int n = 0;
    foreach (bound_req_at[i]) if (bound_req_at[i] + BoundWindow >= cycle) n++;
    return n;
  endfunction

  // ===========================================================================
  // Port traffic
  // ===========================================================================

  bit bound_feed_on;
  int bound_miss_next;
  int bound_step[NumPorts];

  function automatic int bound_queued(int port);
    case (port)
      0:       return g_axi[0].u_axi.ar_q.size() + g_axi[0].u_axi.aw_q.size();
      1:       return g_axi[1].u_axi.ar_q.size() + g_axi[1].u_axi.aw_q.size();
      2:       return g_axi[2].u_axi.ar_q.size() + g_axi[2].u_axi.aw_q.size();
      default: return g_axi[3].u_axi.ar_q.size() + g_axi[3].u_axi.aw_q.size();
    endcase
  endfunction

  // A port takes requests for a bank whose trackers are all held until its
  // own buffer lines run out, so the feed keeps each port's open requests
  // below BoundPortOpen to spread the miss lines over every round.
  function automatic int bound_open(int port);
    case (port)
      0:       return g_axi[0].u_axi.rd_count + g_axi[0].u_axi.wr_count;
      1:       return g_axi[1].u_axi.rd_count + g_axi[1].u_axi.wr_count;
      2:       return g_axi[2].u_axi.rd_count + g_axi[2].u_axi.wr_count;
      default: return g_axi[3].u_axi.rd_count + g_axi[3].u_axi.wr_count;
    endcase
  endfunction

  function automatic bit bound_ports_idle();
    return g_axi[0].u_axi.idle() && g_axi[1].u_axi.idle() && g_axi[2].u_axi.idle() &&
           g_axi[3].u_axi.idle();
  endfunction

  function automatic longint bound_pool_line(int index);
    return set_line(BoundBank, BoundPoolSet0 + index % BoundPoolSets, index / BoundPoolSets);
  endfunction

  // Miss lines fill the free ways of their sets one tag at a time, so no
  // install of the traffic evicts a line.
  task automatic bound_miss_line(output longint line);
    if (bound_miss_next >= BoundMissSets * NumWays)
      finish_test($sformatf("all %0d miss lines of the bank were used",
                            BoundMissSets * NumWays));
    line = set_line(BoundBank, BoundMissSet0 + bound_miss_next % BoundMissSets,
                    bound_miss_next / BoundMissSets);
    bound_miss_next++;
  endtask

  // Ports 0 and 1 alternate read misses and partial write misses, port 2
  // writes partial lines into owned lines, and port 3 alternates such writes
  // with read misses. Only ports 0 and 1 send AW for a miss.
  task automatic bound_feed_port(int port);
    int     step = bound_step[port]++;
    int     id   = step % 16;
    longint line;
    case (port)
      0, 1: begin
        bound_miss_line(line);
        if (step % 2 == port) write(port, mk(id, line * LineBytes + 8 * (step % 8), 0, 3), 1'b1);
        else read(port, mk(id, line * LineBytes));
      end
      2: write(2, mk(id, bound_pool_line(step % (BoundPoolLines / 2)) * LineBytes +
                     8 * (step % 8), 0, 3), 1'b1);
      default: begin
        if (step % 2 == 0) begin
          write(3, mk(id, bound_pool_line(BoundPoolLines / 2 + (step / 2) %
                                          (BoundPoolLines / 2)) * LineBytes +
                      8 * (step % 8), 0, 3), 1'b1);
        end else begin
          bound_miss_line(line);
          read(3, mk(id, line * LineBytes));
        end
      end
    endcase
  endtask

  task automatic bound_feed();
    while (bound_feed_on) begin
      for (int p = 0; p < NumPorts; p++)
        if (bound_queued(p) < 2 && bound_open(p) < BoundPortOpen) bound_feed_port(p);
      clocks(1);
    end
  endtask

  task automatic bound_load(longint hold);
    u_host.d2h_hold_until[0] = cycle + hold;
    bound_feed_on = 1'b1;
    fork
      bound_feed();
    join_none
  endtask

  // waits for `count` more AW handshakes to the bank on ports `port` and `port` + 1
  task automatic bound_anchor(int port, int count, string what);
    longint seen = bound_aw_count[port] + bound_aw_count[port+1];
    int     n    = 0;
    while (bound_aw_count[port] + bound_aw_count[port+1] < seen + count) begin
      clocks(1);
      if (++n > 3000) finish_test($sformatf("%s: no write reached ports %0d and %0d", what,
                                            port, port + 1));
    end
  endtask

  // Stops the traffic and waits until only the held evictions are open.
  task automatic bound_settle(string what);
    int n = 0;
    bound_feed_on = 1'b0;
    while (!(bound_ports_idle() && u_host.cpu.size() == 0 &&
             u_host.jobs.size() == BoundVicSets)) begin
      clocks(1);
      if (++n > 200000) finish_test({what, ": traffic did not drain"});
    end
    clocks(20);
  endtask

  // ===========================================================================
  // Target lines
  // ===========================================================================

  // resident lines of each victim set, oldest first
  longint bound_vic_res[BoundVicSets][$];
  int     bound_vic_next[BoundVicSets];

  function automatic int bound_kind(int phase, int index);
    if (index < BoundVicPerSet) return BoundKindVictim;
    if (phase == BoundBehind) return BoundKindParked;
    return index % 4;
  endfunction

  function automatic h2d_req_op_e bound_op(int round, int phase, int index);
    return h2d_req_op_e'((index + round + phase) % 3);
  endfunction

  function automatic bit bound_victim_waiting(longint line);
    foreach (u_host.jobs[c])
      if (u_host.jobs[c].line == line && u_host.jobs[c].op == D2hDirtyEvict &&
          !u_host.jobs[c].pull_sent)
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic bound_setup();
    wait_init();
    all_ports_quiet();
    u_host.go_m_pct = 0;
    for (int i = 0; i < BoundPoolLines; i++)
      write(i % NumPorts, mk(i % 16, bound_pool_line(i) * LineBytes), 1'b0);
    for (int s = 0; s < BoundVicSets; s++) begin
      for (int k = 0; k < NumWays; k++) begin
        longint line = set_line(BoundBank, BoundVicSet0 + s, k);
        write((s + k) % NumPorts, mk(k, line * LineBytes), 1'b0);
        bound_vic_res[s].push_back(line);
      end
      bound_vic_next[s] = NumWays;
    end
    wait_idle();
    check(race_errors() == 0, "setup writes completed with SLVERR");
  endtask

  // S lines by read misses on port 0, E lines by ownership reads on port 3
  // granted E, M lines by whole-line writes on ports 1 and 2
  task automatic bound_prepare(int round, output longint line[BoundPhases][BoundSnoops],
                               output int kind[BoundPhases][BoundSnoops]);
    reg_write(RegPortCtrl, 32'h8);
    for (int ph = 0; ph < BoundPhases; ph++) begin
      for (int i = 0; i < BoundSnoops; i++) begin
        int index = (round * BoundPhases + ph) * BoundSnoops + i;
        kind[ph][i] = bound_kind(ph, i);
        line[ph][i] = set_line(BoundBank, BoundTargetSet0 + index % BoundTargetSets,
                               index / BoundTargetSets);
        case (kind[ph][i])
          BoundKindS: read(0, mk(i % 16, line[ph][i] * LineBytes));
          BoundKindE: read(3, mk(i % 16, line[ph][i] * LineBytes));
          BoundKindM: write(1 + i % 2, mk(i % 16, line[ph][i] * LineBytes), 1'b0);
          default: ;
        endcase
      end
    end
    wait_idle();
    reg_write(RegPortCtrl, 32'h0);
  endtask

  // One new whole-line write per victim set evicts one of its sixteen M
  // lines, whose WritePull is held by the host until the round ends.
  task automatic bound_make_victims(output longint victim[BoundVicSets]);
    longint fresh[BoundVicSets];
    bit     found;
    int     n = 0;
    for (int s = 0; s < BoundVicSets; s++) begin
      foreach (bound_vic_res[s][i]) u_host.hold(bound_vic_res[s][i], 1'b1);
      fresh[s]  = set_line(BoundBank, BoundVicSet0 + s, bound_vic_next[s]++);
      victim[s] = -1;
      write(s % NumPorts, mk(s, fresh[s] * LineBytes), 1'b0);
    end

    // eviction of each set
    do begin
      clocks(1);
      if (++n > 5000) finish_test("no eviction from a victim set");
      found = 1'b1;
      for (int s = 0; s < BoundVicSets; s++) begin
        foreach (bound_vic_res[s][i])
          if (bound_victim_waiting(bound_vic_res[s][i])) victim[s] = bound_vic_res[s][i];
        if (victim[s] < 0) found = 1'b0;
      end
    end while (!found);

    for (int s = 0; s < BoundVicSets; s++) begin
      foreach (bound_vic_res[s][i])
        if (bound_vic_res[s][i] != victim[s]) u_host.hold(bound_vic_res[s][i], 1'b0);
      foreach (bound_vic_res[s][i])
        if (bound_vic_res[s][i] == victim[s]) begin
          bound_vic_res[s].delete(i);
          break;
        end
      bound_vic_res[s].push_back(fresh[s]);
    end
    bound_settle("victim set writes");
  endtask

  // Partial write misses granted E get their GO and first half, and a snoop
  // to each line parks on its tracker until the second half.
  task automatic bound_park(int round, longint line[BoundSnoops], int kind[BoundSnoops],
                            output int cqid[BoundSnoops]);
    for (int i = 0; i < BoundSnoops; i++) begin
      if (kind[i] != BoundKindParked) continue;
      u_host.hold(line[i], 1'b1);
      write(i % NumPorts, mk(i % 16, line[i] * LineBytes + 8, 0, 3), 1'b1);
    end
    for (int i = 0; i < BoundSnoops; i++) begin
      if (kind[i] != BoundKindParked) continue;
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("round %0d: partial write to line 0x%0h did not send RdOwn", round,
                      line[i]));
      u_host.script_grant(cqid[i], MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(10);
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[i] == BoundKindParked) u_host.script_half(cqid[i], 0);
    clocks(10);
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[i] == BoundKindParked)
        u_host.script_snoop(line[i], bound_op(round, BoundBehind, i));
    clocks(60);
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[i] == BoundKindParked)
        check(!u_host.cpu_idle(line[i]) && !u_host.cpu[line[i]].rsp_seen,
              $sformatf("round %0d: snoop to line 0x%0h answered before its last half", round,
                        line[i]));
  endtask

  // ===========================================================================
  // Snoop burst
  // ===========================================================================

  longint bound_worst[BoundPhases];
  longint bound_park_worst;
  longint bound_fwd_worst;
  longint bound_ifwdm_worst;
  int     bound_out_worst;
  int     bound_count[BoundKinds];
  int     bound_fwd_count;
  int     bound_ifwdm_count;
  int     bound_recent_min = -1;

  // Expected responses follow the snoop tables on the model's state of the
  // line. A parked snoop is answered from M, the state its write installs.
  function automatic d2h_rsp_op_e bound_expect(longint line, int kind, h2d_req_op_e op,
                                               string what);
    int    state = ref_line_state(line);
    int    want;
    mesi_e mesi;
    if (kind == BoundKindParked) return snoop_expect(op, MesiM);
    case (kind)
      BoundKindI: want = OwnStateI;
      BoundKindS: want = OwnStateS;
      BoundKindE: want = OwnStateE;
      default:    want = OwnStateM;
    endcase
    check(state == want, $sformatf("%s: line 0x%0h is in model state %0d, expected %s", what,
                                   line, state, BoundKindName[kind]));
    if (kind == BoundKindVictim) begin
      check(bound_victim_waiting(line),
            $sformatf("%s: line 0x%0h is not in the victim buffer before WritePull", what, line));
      return victim_expect(op);
    end
    case (state)
      OwnStateI: mesi = MesiI;
      OwnStateS: mesi = MesiS;
      OwnStateE: mesi = MesiE;
      default:   mesi = MesiM;
    endcase
    return snoop_expect(op, mesi);
  endfunction

  function automatic bit bound_forwards(d2h_rsp_op_e rsp);
    return rsp inside {RspSFwdM, RspIFwdM, RspVFwdV};
  endfunction

  // Sends the snoops of the burst that are not parked yet, back to back, and
  // checks every snoop of the burst once all are answered.
  task automatic bound_burst(int round, int phase, longint line[BoundSnoops],
                             int kind[BoundSnoops]);
    h2d_req_op_e op[BoundSnoops];
    d2h_rsp_op_e want[BoundSnoops];
    string       what = $sformatf("round %0d %s", round, BoundPhaseName[phase]);
    int          recent;
    longint      worst = 0;
    longint      fwd   = 0;

    for (int i = 0; i < BoundSnoops; i++) begin
      op[i]   = bound_op(round, phase, i);
      want[i] = bound_expect(line[i], kind[i], op[i], what);
    end
    recent = bound_recent_requests();
    bound_out_max = 0;
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[i] != BoundKindParked) u_host.script_snoop(line[i], op[i]);
    for (int i = 0; i < BoundSnoops; i++) race_wait_snoop(line[i], what);

    for (int i = 0; i < BoundSnoops; i++) begin
      longint      accept  = u_host.snp_accept_at[line[i]];
      longint      budget  = u_host.snp_budget_at[line[i]];
      longint      latency = u_host.snp_rsp_at[line[i]] - budget;
      d2h_rsp_op_e got     = d2h_rsp_op_e'(u_host.rsp_last[line[i]]);
      string       name    = $sformatf("%s: %s on %s line 0x%0h", what, op[i].name(),
                                       BoundKindName[kind[i]], line[i]);
      bound_count[kind[i]]++;
      check(got == want[i], $sformatf("%s got %s, expected %s", name, got.name(),
                                      want[i].name()));
      if (kind[i] == BoundKindParked) begin
        check(budget > accept, $sformatf("%s did not wait for its write's last half", name));
        check(latency <= BoundRspLimit,
              $sformatf("%s answered %0d cycles after its last half, bound %0d", name, latency,
                        BoundRspLimit));
        if (latency > bound_park_worst) bound_park_worst = latency;
      end else begin
        check(budget == accept, $sformatf("%s waited on a request of its line", name));
        check(latency <= BoundRspLimit,
              $sformatf("%s answered %0d cycles after acceptance, bound %0d", name, latency,
                        BoundRspLimit));
        if (latency > worst) worst = latency;
      end
      if (bound_forwards(got)) begin
        longint gap = u_host.snp_data_at.exists(line[i])
                      ? u_host.snp_data_at[line[i]] - u_host.snp_rsp_at[line[i]] : -1;
        check(u_host.snp_data_at.exists(line[i]) && u_host.snp_data_at[line[i]] >= accept,
              $sformatf("%s sent %s without data", name, got.name()));
        check(gap >= 0, $sformatf("%s sent its data %0d cycles before %s", name, -gap,
                                  got.name()));
        check(gap <= BoundFwdLimit,
              $sformatf("%s sent its data %0d cycles after %s, bound %0d", name, gap,
                        got.name(), BoundFwdLimit));
        if (gap > fwd) fwd = gap;
        if (got == RspIFwdM && gap > bound_ifwdm_worst) bound_ifwdm_worst = gap;
        if (got == RspIFwdM) bound_ifwdm_count++;
        bound_fwd_count++;
      end
    end

    $display("queue_bank: %s, %0d bank requests in the %0d cycles before, %0d snoops %s",
             what, recent, BoundWindow, bound_out_max,
             $sformatf("outstanding at most, worst queued response %0d cycles, worst data %0d",
                       worst, fwd));
    check(recent > 0, $sformatf("%s: no port request reached the bank in the %0d cycles %s",
                                what, BoundWindow, "before the burst"));
    if (bound_recent_min < 0 || recent < bound_recent_min) bound_recent_min = recent;
    if (worst > bound_worst[phase]) bound_worst[phase] = worst;
    if (fwd > bound_fwd_worst) bound_fwd_worst = fwd;
    if (bound_out_max > bound_out_worst) bound_out_worst = bound_out_max;
  endtask

  // ===========================================================================
  // Rounds
  // ===========================================================================

  // The sweep offset `round` moves each burst against the grants of the
  // writes that anchor it.
  task automatic bound_round(int round);
    longint      line[BoundPhases][BoundSnoops];
    int          kind[BoundPhases][BoundSnoops];
    int          cqid[BoundSnoops];
    longint      victim[BoundVicSets];
    longint      start;
    logic [31:0] value;

    bound_prepare(round, line, kind);
    bound_make_victims(victim);
    for (int ph = 0; ph < BoundPhases; ph++)
      for (int i = 0; i < BoundVicPerSet; i++) line[ph][i] = victim[ph * BoundVicPerSet + i];

    // allocation wave, saturated hold and release
    start = cycle;
    bound_load(BoundHold);
    bound_anchor(0, 8, "allocation wave");
    clocks(round);
    bound_burst(round, BoundWave, line[BoundWave], kind[BoundWave]);

    while (cycle < start + BoundHold / 2) clocks(1);
    apb_read(RegOccTrk, value);
    $display("queue_bank: round %0d, %0d trackers live in the hold", round, int'(value[8:0]));
    check(int'(value[8:0]) == TrkPerBank,
          $sformatf("round %0d: %0d trackers live in the hold, expected the bank's %0d", round,
                    int'(value[8:0]), TrkPerBank));
    bound_anchor(2, 1, "saturated hold");
    clocks(round);
    bound_burst(round, BoundHeld, line[BoundHeld], kind[BoundHeld]);

    while (cycle < start + BoundHold + 20) clocks(1);
    bound_anchor(0, 1, "release");
    clocks(round);
    bound_burst(round, BoundRelease, line[BoundRelease], kind[BoundRelease]);
    clocks(200);
    bound_settle($sformatf("round %0d", round));

    // The last halves of the parked writes go out together, and the two
    // queued snoops follow 6 to 11 cycles later. They wait longest when they
    // reach the bank just as the urgent completions start.
    bound_park(round, line[BoundBehind], kind[BoundBehind], cqid);
    start = cycle;
    bound_load(BoundParkHold);
    while (cycle < start + BoundParkHold / 2) clocks(1);
    bound_anchor(2, 1, "parked completions");
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[BoundBehind][i] == BoundKindParked) u_host.script_half(cqid[i], 1);
    clocks(BoundParkLead + round);
    bound_burst(round, BoundBehind, line[BoundBehind], kind[BoundBehind]);
    clocks(200);
    bound_feed_on = 1'b0;
    for (int i = 0; i < BoundSnoops; i++)
      if (kind[BoundBehind][i] == BoundKindParked) u_host.hold(line[BoundBehind][i], 1'b0);
    for (int s = 0; s < BoundVicSets; s++) u_host.hold(victim[s], 1'b0);
    wait_idle(200000);
    check(race_errors() == 0, $sformatf("round %0d: an access completed with SLVERR", round));
  endtask

  task automatic test_race_snoop_queue_bank();
    longint worst = 0;
    bound_active = 1'b1;
    bound_setup();
    for (int round = 0; round < BoundRounds; round++) bound_round(round);
    bound_active = 1'b0;
    foreach (bound_worst[ph]) if (bound_worst[ph] > worst) worst = bound_worst[ph];

    $display("queue_bank: %0d bursts of %0d snoops, lines I %0d, S %0d, E %0d, M %0d, %s",
             BoundRounds * BoundPhases, BoundSnoops, bound_count[BoundKindI],
             bound_count[BoundKindS], bound_count[BoundKindE], bound_count[BoundKindM],
             $sformatf("victim %0d, parked %0d", bound_count[BoundKindVictim],
                       bound_count[BoundKindParked]));
    $display("queue_bank: %0d miss lines used, at least %0d bank requests before each burst",
             bound_miss_next, bound_recent_min);
    $display("queue_bank: worst queued response %0d cycles after acceptance, bound %0d", worst,
             BoundRspLimit);
    foreach (bound_worst[ph])
      $display("queue_bank: worst queued response %0d cycles, %s", bound_worst[ph],
               BoundPhaseName[ph]);
    $display("queue_bank: worst parked response %0d cycles after the last half, bound %0d",
             bound_park_worst, BoundRspLimit);
    $display("queue_bank: worst forwarded data %0d cycles after its response (%0d lines)",
             bound_fwd_worst, bound_fwd_count);
    $display("queue_bank: worst RspIFwdM data %0d cycles after its response (%0d lines), %s",
             bound_ifwdm_worst, bound_ifwdm_count, $sformatf("bound %0d", BoundFwdLimit));
    $display("queue_bank: at most %0d snoops outstanding", bound_out_worst);
    check(bound_ifwdm_count > 0, "no RspIFwdM was measured");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("race_snoop_queue_bank", test_race_snoop_queue_bank())

  localparam string BoundTestNames = " race_snoop_queue_bank ";

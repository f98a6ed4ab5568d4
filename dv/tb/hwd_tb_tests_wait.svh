// =============================================================================
// hwd_tb_tests_wait.svh : top-level test programs, bounded waits
// =============================================================================

  localparam int WaitRspLimit = 40;
  localparam int WaitFwdLimit = 8;

  // ===========================================================================
  // Tracker finish monitor
  // ===========================================================================

  // Counts, per sampling edge, the watched trackers whose last GO or half the
  // block takes in that cycle.
  bit     wait_watched[NumTrk];
  bit     wait_go_seen[NumTrk];
  int     wait_halves_seen[NumTrk];
  int     wait_finished_at[longint];

  always @(posedge clk) begin
    automatic int finished = 0;
    if (h2d_rsp_valid && h2d_rsp.opcode == H2dGo && int'(h2d_rsp.cqid) < NumTrk &&
        wait_watched[int'(h2d_rsp.cqid)]) begin
      automatic int c = int'(h2d_rsp.cqid);
      wait_go_seen[c] = 1'b1;
      if (wait_halves_seen[c] == 2) finished++;
    end
    for (int l = 0; l < NumDataLanes; l++) begin
      if (h2d_data_valid[l] && int'(h2d_data[l].cqid) < NumTrk &&
          wait_watched[int'(h2d_data[l].cqid)]) begin
        automatic int c = int'(h2d_data[l].cqid);
        wait_halves_seen[c]++;
        if (wait_halves_seen[c] == 2 && wait_go_seen[c]) finished++;
      end
    end
    if (finished > 0) wait_finished_at[cycle] = finished;
  end

  function automatic void wait_watch(int cqid);
    wait_watched[cqid]     = 1'b1;
    wait_go_seen[cqid]     = 1'b0;
    wait_halves_seen[cqid] = 0;
  endfunction

  function automatic int wait_pair_cycles(longint from, longint to);
    int n = 0;
    foreach (wait_finished_at[t]) if (t >= from && t <= to && wait_finished_at[t] >= 2) n++;
    return n;
  endfunction

  // ===========================================================================
  // Snoop checks
  // ===========================================================================

  longint wait_worst;
  longint wait_worst_accept;
  longint wait_worst_fwd;
  string  wait_worst_what;

  // Checks one answered snoop against the snoop table for the state its
  // line is in once the write installs, and returns its wait from the last
  // GO or half it awaits.
  function automatic longint wait_check_snoop(longint line, h2d_req_op_e op, mesi_e state,
                                              bit parked, string what);
    longint      accept  = u_host.snp_accept_at[line];
    longint      budget  = u_host.snp_budget_at[line];
    longint      latency = u_host.snp_rsp_at[line] - budget;
    d2h_rsp_op_e want    = snoop_expect(op, state);
    d2h_rsp_op_e got     = d2h_rsp_op_e'(u_host.rsp_last[line]);
    string       name    = $sformatf("%s: %s to line 0x%0h", what, op.name(), line);
    check(got == want, $sformatf("%s got %s, expected %s", name, got.name(), want.name()));
    if (parked)
      check(budget > accept, $sformatf("%s was answered before its last GO or half", name));
    check(latency <= WaitRspLimit,
          $sformatf("%s answered %0d cycles after the last GO or half it awaits, limit %0d",
                    name, latency, WaitRspLimit));
    if (latency > wait_worst) begin
      wait_worst      = latency;
      wait_worst_what = name;
    end
    if (u_host.snp_rsp_at[line] - accept > wait_worst_accept)
      wait_worst_accept = u_host.snp_rsp_at[line] - accept;
    if (got inside {RspSFwdM, RspIFwdM, RspVFwdV}) begin
      longint gap = u_host.snp_data_at.exists(line)
                    ? u_host.snp_data_at[line] - u_host.snp_rsp_at[line] : -1;
      check(u_host.snp_data_at.exists(line) && u_host.snp_data_at[line] >= accept,
            $sformatf("%s sent %s without data", name, got.name()));
      check(gap >= 0 && gap <= WaitFwdLimit,
            $sformatf("%s sent its data %0d cycles after %s, limit %0d", name, gap, got.name(),
                      WaitFwdLimit));
      if (gap > wait_worst_fwd) wait_worst_fwd = gap;
    end
    return latency;
  endfunction

  // ===========================================================================
  // Parked snoops on trackers that finish in pairs
  // ===========================================================================

  localparam int PairBank  = 2;
  localparam int PairSet0  = 40;
  localparam int PairLines = NumSnpSlots;
  localparam int PairCount = PairLines / 2;

  // how each pair of trackers finishes
  localparam int PairLanes = 0;
  localparam int PairSame  = 1;
  localparam int PairGo    = 2;
  localparam int PairModes = 3;

  localparam string PairModeName[PairModes] = '{"last halves of both positions",
                                                "last halves of one position",
                                                "GO and last half"};

  // mode, last trackers first, snoop lag of each round
  localparam int PairRounds = 7;
  localparam int PairMode[PairRounds]    = '{PairLanes, PairSame, PairGo, PairLanes, PairGo,
                                             PairSame, PairGo};
  localparam bit PairReverse[PairRounds] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
  localparam int PairLag[PairRounds]     = '{0, 0, 1, 0, 3, 0, 2};

  // In a pair, tracker 2k finishes first in line order and 2k + 1 with it.
  // In the GO mode the even trackers hold both halves and wait for GO, so
  // their snoops can only arrive after it, `lag` cycles behind.
  task automatic pair_round(int round);
    longint      line[PairLines];
    int          cqid[PairLines];
    h2d_req_op_e op[PairLines];
    bit          early[PairLines];
    longint      start;
    longint      worst  = 0;
    int          pairs;
    string       what   = $sformatf("round %0d, %s%s", round, PairModeName[PairMode[round]],
                                     PairReverse[round] ? ", last trackers first" : "");

    for (int i = 0; i < PairLines; i++) begin
      line[i]  = set_line(PairBank, PairSet0 + i, round);
      op[i]    = h2d_req_op_e'((i + round + seed) % 3);
      early[i] = (PairMode[round] != PairGo) || (i % 2 == 1);
      u_host.hold(line[i], 1'b1);
      write((i + round) % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3),
            1'b0);
    end
    for (int i = 0; i < PairLines; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      wait_watch(cqid[i]);
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      if (early[i]) u_host.script_go(cqid[i]);
    end

    // first halves, then the snoops that can park
    clocks(10);
    for (int i = 0; i < PairLines; i++) begin
      case (PairMode[round])
        PairLanes: u_host.script_half(cqid[i], (i % 2) ? 0 : 1);
        PairSame:  u_host.script_half(cqid[i], 0);
        default: begin
          u_host.script_half(cqid[i], 0);
          if (!early[i]) u_host.script_half(cqid[i], 1);
        end
      endcase
    end
    clocks(30);
    for (int i = 0; i < PairLines; i++) if (early[i]) u_host.script_snoop(line[i], op[i]);
    clocks(70);
    for (int i = 0; i < PairLines; i++)
      if (early[i])
        check(!race_answered(line[i]) && !u_host.cpu_idle(line[i]),
              $sformatf("%s: snoop to line 0x%0h answered before its tracker finished", what,
                        line[i]));

    // one pair per cycle
    start = cycle;
    for (int t = 0; t < PairCount + PairLag[round]; t++) begin
      if (t < PairCount) begin
        int k = PairReverse[round] ? PairCount - 1 - t : t;
        case (PairMode[round])
          PairLanes: begin
            u_host.script_half(cqid[2*k], 0);
            u_host.script_half(cqid[2*k+1], 1);
          end
          PairSame: begin
            u_host.script_half(cqid[2*k], 1);
            u_host.script_half(cqid[2*k+1], 1);
          end
          default: begin
            u_host.script_go(cqid[2*k]);
            u_host.script_half(cqid[2*k+1], 1);
          end
        endcase
      end
      if (PairMode[round] == PairGo && t >= PairLag[round]) begin
        int k = PairReverse[round] ? PairCount - 1 - (t - PairLag[round]) : t - PairLag[round];
        u_host.script_snoop(line[2*k], op[2*k]);
      end
      clocks(1);
    end
    for (int i = 0; i < PairLines; i++) race_wait_snoop(line[i], what);

    pairs = wait_pair_cycles(start, start + PairCount + 4);
    check(pairs == PairCount,
          $sformatf("%s: %0d cycles finished two trackers, expected %0d", what, pairs,
                    PairCount));
    for (int i = 0; i < PairLines; i++) begin
      longint latency = wait_check_snoop(line[i], op[i], MesiM, early[i], what);
      if (latency > worst) worst = latency;
    end
    $display("park_pairs: %s, %0d pair cycles, worst %0d cycles", what, pairs, worst);

    for (int i = 0; i < PairLines; i++) begin
      u_host.hold(line[i], 1'b0);
      wait_watched[cqid[i]] = 1'b0;
    end
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    for (int i = 0; i < PairLines; i++) begin
      race_host_copy(line[i], what);
      read_line((i + 1) % NumPorts, line[i]);
    end
  endtask

  task automatic test_wait_park_pairs();
    wait_init();
    all_ports_quiet();
    wait_worst        = 0;
    wait_worst_accept = 0;
    wait_worst_fwd    = 0;
    for (int r = 0; r < PairRounds; r++) pair_round(r);
    $display("park_pairs: worst %0d cycles after the last GO or half awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
    $display("park_pairs: worst %0d cycles after acceptance, worst data %0d cycles after %s",
             wait_worst_accept, wait_worst_fwd, "its response");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("wait_park_pairs", test_wait_park_pairs())

  localparam string WaitTestNames = " wait_park_pairs ";

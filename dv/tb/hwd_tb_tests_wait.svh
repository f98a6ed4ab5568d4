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
  // Parked snoops on groups of trackers that finish together
  // ===========================================================================

  localparam int GroupBank  = 2;
  localparam int GroupSet0  = 40;
  localparam int GroupLines = NumSnpSlots;

  // how the trackers of a group finish in one cycle
  localparam int GroupLanes  = 0;
  localparam int GroupSame   = 1;
  localparam int GroupGo     = 2;
  localparam int GroupTriple = 3;
  localparam int GroupModes  = 4;

  localparam string GroupModeName[GroupModes] = '{"last halves of both positions",
                                                "last halves of one position",
                                                "GO and last half",
                                                "GO and last halves of both positions"};

  // mode, last groups first, snoop lag of each round
  localparam int GroupRounds = 9;
  localparam int GroupMode[GroupRounds]    = '{GroupLanes, GroupSame, GroupGo, GroupLanes, GroupGo,
                                             GroupSame, GroupGo, GroupTriple, GroupTriple};
  localparam bit GroupReverse[GroupRounds] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0,
                                             1'b1};
  localparam int GroupLag[GroupRounds]     = '{0, 0, 1, 0, 3, 0, 2, 1, 2};

  localparam int GroupByGo = -1;

  function automatic int group_size(int mode);
    return (mode == GroupTriple) ? 3 : 2;
  endfunction

  // the message that finishes member `j` of a group: GO or the half named
  function automatic int group_last(int mode, int j);
    case (mode)
      GroupLanes:  return j % 2;
      GroupSame:   return 1;
      GroupGo:     return (j == 0) ? GroupByGo : 1;
      default:    return (j == 0) ? GroupByGo : j - 1;
    endcase
  endfunction

  // A tracker finished by its GO holds both halves before it, so its snoop
  // can only park after the GO and is sent `lag` cycles behind it. Every
  // other tracker has its GO and its first half before the snoops.
  task automatic group_round(int round);
    int          mode    = GroupMode[round];
    int          size    = group_size(mode);
    int          groups  = (GroupLines + size - 1) / size;
    longint      line[GroupLines];
    int          cqid[GroupLines];
    int          last[GroupLines];
    h2d_req_op_e op[GroupLines];
    longint      start;
    longint      worst   = 0;
    int          together;
    int          full;
    string       what    = $sformatf("round %0d, %s%s", round, GroupModeName[mode],
                                     GroupReverse[round] ? ", last trackers first" : "");

    for (int i = 0; i < GroupLines; i++) begin
      line[i] = set_line(GroupBank, GroupSet0 + i, round);
      op[i]   = h2d_req_op_e'((i + round + seed) % 3);
      last[i] = group_last(mode, i % size);
      u_host.hold(line[i], 1'b1);
      write((i + round) % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3),
            1'b0);
    end
    for (int i = 0; i < GroupLines; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      wait_watch(cqid[i]);
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      if (last[i] != GroupByGo) u_host.script_go(cqid[i]);
    end

    // first halves, then the snoops that can park
    clocks(10);
    for (int i = 0; i < GroupLines; i++) begin
      if (last[i] == GroupByGo) begin
        u_host.script_half(cqid[i], 0);
        u_host.script_half(cqid[i], 1);
      end else begin
        u_host.script_half(cqid[i], 1 - last[i]);
      end
    end
    clocks(30);
    for (int i = 0; i < GroupLines; i++)
      if (last[i] != GroupByGo) u_host.script_snoop(line[i], op[i]);
    clocks(70);
    for (int i = 0; i < GroupLines; i++)
      if (last[i] != GroupByGo)
        check(!race_answered(line[i]) && !u_host.cpu_idle(line[i]),
              $sformatf("%s: snoop to line 0x%0h answered before its tracker finished", what,
                        line[i]));

    // one group per cycle
    start = cycle;
    for (int t = 0; t < groups + GroupLag[round]; t++) begin
      if (t < groups) begin
        int k = GroupReverse[round] ? groups - 1 - t : t;
        for (int i = k * size; i < k * size + size && i < GroupLines; i++) begin
          if (last[i] == GroupByGo) u_host.script_go(cqid[i]);
          else u_host.script_half(cqid[i], last[i]);
        end
      end
      if (t >= GroupLag[round]) begin
        int k = GroupReverse[round] ? groups - 1 - (t - GroupLag[round]) : t - GroupLag[round];
        for (int i = k * size; i < k * size + size && i < GroupLines; i++)
          if (last[i] == GroupByGo) u_host.script_snoop(line[i], op[i]);
      end
      clocks(1);
    end
    for (int i = 0; i < GroupLines; i++) race_wait_snoop(line[i], what);

    // every group must have finished in one cycle
    together = 0;
    full     = 0;
    foreach (wait_finished_at[t]) begin
      if (t < start || t > start + groups + 4) continue;
      if (wait_finished_at[t] >= 2) together++;
      if (wait_finished_at[t] == size) full++;
    end
    check(together == groups && full >= GroupLines / size,
          $sformatf("%s: %0d cycles finished two trackers or more and %0d finished %0d, %s",
                    what, together, full, size, $sformatf("expected %0d groups", groups)));
    for (int i = 0; i < GroupLines; i++) begin
      longint latency = wait_check_snoop(line[i], op[i], MesiM, last[i] != GroupByGo, what);
      if (latency > worst) worst = latency;
    end
    $display("park_groups: %s, %0d groups finished together, worst %0d cycles", what,
             together, worst);

    for (int i = 0; i < GroupLines; i++) begin
      u_host.hold(line[i], 1'b0);
      wait_watched[cqid[i]] = 1'b0;
    end
    wait_finished_at.delete();
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    for (int i = 0; i < GroupLines; i++) begin
      race_host_copy(line[i], what);
      read((i + 1) % NumPorts, mk(i % 16, line[i] * LineBytes));
    end
    wait_idle();
  endtask

  task automatic test_wait_park_groups();
    wait_init();
    all_ports_quiet();
    wait_worst        = 0;
    wait_worst_accept = 0;
    wait_worst_fwd    = 0;
    for (int r = 0; r < GroupRounds; r++) group_round(r);
    $display("park_groups: worst %0d cycles after the last GO or half awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
    $display("park_groups: worst %0d cycles after acceptance, worst data %0d cycles after %s",
             wait_worst_accept, wait_worst_fwd, "its response");
  endtask

  // ===========================================================================
  // Both lanes at one host half array position
  // ===========================================================================

  localparam int LaneBank  = 3;
  localparam int LaneSet0  = 60;
  localparam int LaneLines = NumSnpSlots;

  // A lane's head is written at most 1 cycle after it becomes the head
  // (microarchitecture, fill queue, bound F1), so while a lane holds a
  // backlog the block frees one of its entries, and returns its credit, at
  // least once in 2 cycles.
  localparam int LaneGapLimit = 2;
  localparam int LaneBacklog  = 8;

  bit     lane_watch;
  int     lane_out[NumDataLanes];
  int     lane_quiet[NumDataLanes];
  int     lane_gap_worst;
  longint lane_in_at[NumDataLanes][$];
  longint lane_stay_worst;

  always @(posedge clk) begin
    if (lane_watch) begin
      for (int l = 0; l < NumDataLanes; l++) begin
        if (h2d_data_valid[l]) begin
          lane_out[l]++;
          lane_in_at[l].push_back(cycle);
        end
        if (h2d_data_credit[l] && lane_in_at[l].size() > 0) begin
          if (cycle - lane_in_at[l][0] > lane_stay_worst) lane_stay_worst = cycle - lane_in_at[l][0];
          void'(lane_in_at[l].pop_front());
          lane_out[l]--;
          lane_quiet[l] = 0;
        end else if (lane_out[l] >= LaneBacklog) begin
          lane_quiet[l]++;
          if (lane_quiet[l] + 1 > lane_gap_worst) lane_gap_worst = lane_quiet[l] + 1;
        end
      end
    end
  end

  // Every tracker has its GO and a parked snoop before the stream. The
  // stream sends two halves per cycle, both of position 0 and then both of
  // position 1, or one of each position when `mixed` is set.
  task automatic lane_round(int round, bit mixed);
    longint      line[LaneLines];
    int          cqid[LaneLines];
    h2d_req_op_e op[LaneLines];
    longint      worst = 0;
    string       what  = $sformatf("round %0d, %s", round,
                                   mixed ? "both positions per cycle" : "one position per cycle");

    for (int i = 0; i < LaneLines; i++) begin
      line[i] = set_line(LaneBank, LaneSet0 + i, round);
      op[i]   = h2d_req_op_e'((i + round + seed) % 3);
      u_host.hold(line[i], 1'b1);
      write((i + round) % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3),
            1'b0);
    end
    for (int i = 0; i < LaneLines; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(40);
    for (int i = 0; i < LaneLines; i++) u_host.script_snoop(line[i], op[i]);
    clocks(70);
    for (int i = 0; i < LaneLines; i++)
      check(!race_answered(line[i]), $sformatf("%s: snoop to line 0x%0h answered early", what,
                                                line[i]));

    lane_out        = '{0, 0};
    lane_quiet      = '{0, 0};
    lane_gap_worst  = 0;
    lane_stay_worst = 0;
    lane_in_at[0].delete();
    lane_in_at[1].delete();
    lane_watch = 1'b1;
    for (int t = 0; t < LaneLines; t++) begin
      int k = 2 * (t % (LaneLines / 2));
      int h = t / (LaneLines / 2);
      u_host.script_half(cqid[k], mixed ? (h + k / 2) % 2 : h);
      u_host.script_half(cqid[k+1], mixed ? 1 - (h + k / 2) % 2 : h);
      clocks(1);
    end
    for (int i = 0; i < LaneLines; i++) race_wait_snoop(line[i], what);
    lane_watch = 1'b0;

    for (int i = 0; i < LaneLines; i++) begin
      longint latency = wait_check_snoop(line[i], op[i], MesiM, 1'b1, what);
      if (latency > worst) worst = latency;
    end
    $display("lane_position: %s, credit gap %0d cycles with a backlog (limit %0d), %s", what,
             lane_gap_worst, LaneGapLimit,
             $sformatf("half held up to %0d cycles, worst snoop %0d cycles", lane_stay_worst,
                       worst));
    check(lane_gap_worst <= LaneGapLimit,
          $sformatf("%s: a lane with %0d or more halves waiting returned no credit for %0d %s",
                    what, LaneBacklog, lane_gap_worst, "cycles"));

    for (int i = 0; i < LaneLines; i++) u_host.hold(line[i], 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    for (int i = 0; i < LaneLines; i++) begin
      race_host_copy(line[i], what);
      read((i + 1) % NumPorts, mk(i % 16, line[i] * LineBytes));
    end
    wait_idle();
  endtask

  task automatic test_wait_lane_position();
    wait_init();
    all_ports_quiet();
    wait_worst = 0;
    lane_round(0, 1'b0);
    lane_round(1, 1'b1);
    lane_round(2, 1'b0);
    $display("lane_position: worst %0d cycles after the last half awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
  endtask

  // ===========================================================================
  // Write replay behind unbroken host write data
  // ===========================================================================

  localparam int ReplayBank    = 0;
  localparam int ReplayStream  = 40;
  localparam int ReplayOffsets = 4;
  localparam int ReplayOffset[ReplayOffsets] = '{2, 6, 12, 20};

  // The chained write waits at most 16 cycles out of the replay pick
  // (microarchitecture, write replay loads, bound W1), then at most 4 for
  // the replay spacing, 3 from A to T2 and about 10 for its resend round
  // trip to the completion's T2. Both writes end through the same B path,
  // so the limit applies to the gap between their B responses.
  localparam int ReplayLimit = 16 + 4 + 3 + 10;

  function automatic longint replay_b_after(int port, int id, longint from);
    foreach (race_b_times[port][id][i])
      if (race_b_times[port][id][i] >= from) return race_b_times[port][id][i];
    return -1;
  endfunction

  task automatic replay_round(int round, int offset, output longint gap);
    longint line = set_line(ReplayBank, 200 + round, 0);
    longint stream[ReplayStream];
    int     head;
    int     cqid[ReplayStream];
    longint start;
    longint first_b;
    longint chained_b;
    int     n = 0;
    string  what = $sformatf("round %0d, last half of the head %0d cycles into the stream",
                             round, offset);

    u_host.hold(line, 1'b1);
    write(0, mk(1, line * LineBytes + 8, 0, 3), 1'b0);
    wait_head(line, head);
    write(1, mk(2, line * LineBytes + 40, 0, 3), 1'b0);
    for (int i = 0; i < ReplayStream; i++) begin
      stream[i] = set_line(ReplayBank, 100 + i, round);
      u_host.hold(stream[i], 1'b1);
      write(2 + i % 2, mk(i % 16, stream[i] * LineBytes + 8, 0, 3), 1'b0);
    end
    for (int i = 0; i < ReplayStream; i++) begin
      wait_head(stream[i], cqid[i]);
      u_host.script_grant(cqid[i], MesiE);
    end
    u_host.script_grant(head, MesiE);
    u_host.script_go(head);
    u_host.script_half(head, 0);
    clocks(30);
    check(u_host.count_op(line, D2hRdOwn) == 1, $sformatf("%s: the chained write sent %s", what,
                                                          "a request"));

    // one half per cycle, GO withheld, so no stream tracker completes
    start = cycle;
    for (int t = 0; t < 2 * ReplayStream; t++) begin
      u_host.script_half(cqid[t / 2], t % 2);
      if (t == offset) u_host.script_half(head, 1);
      clocks(1);
    end
    first_b   = replay_b_after(0, 1, start);
    chained_b = replay_b_after(1, 2, start);
    while (chained_b < 0) begin
      clocks(1);
      chained_b = replay_b_after(1, 2, start);
      if (++n > 3000) finish_test($sformatf("%s: the chained write did not complete", what));
    end
    first_b = replay_b_after(0, 1, start);
    gap = chained_b - first_b;
    $display("replay_stream: %s, head B at %0d, chained B %0d cycles later, stream ends at %0d",
             what, first_b - start, gap, 2 * ReplayStream);
    check(first_b >= 0, $sformatf("%s: the head write did not complete", what));
    check(gap <= ReplayLimit, $sformatf("%s: chained write completed %0d cycles after the head, %s",
                                        what, gap, $sformatf("limit %0d", ReplayLimit)));
    check(u_host.count_op(line, D2hRdOwn) == 1 && u_host.count_op(line, D2hRdOwnNoData) == 0,
          $sformatf("%s: the chained write did not replay on the owned line", what));

    for (int i = 0; i < ReplayStream; i++) begin
      u_host.script_go(cqid[i]);
      u_host.hold(stream[i], 1'b0);
    end
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    read(0, mk(3, line * LineBytes));
    for (int i = 0; i < ReplayStream; i++) read(1 + i % 3, mk(i % 16, stream[i] * LineBytes));
    wait_idle();
  endtask

  task automatic test_wait_replay_stream();
    longint worst = 0;
    longint gap;
    wait_init();
    all_ports_quiet();
    for (int r = 0; r < ReplayOffsets; r++) begin
      replay_round(r, ReplayOffset[r], gap);
      if (gap > worst) worst = gap;
    end
    $display("replay_stream: worst %0d cycles from the head's B to the chained write's B, %s",
             worst, $sformatf("limit %0d", ReplayLimit));
  endtask

  // ===========================================================================
  // Plain completion displaced by a run of urgent completions
  // ===========================================================================

  localparam int DispBank   = 1;
  localparam int DispUrgent = 16;
  localparam int DispFirst  = 8;
  localparam int DispIdle   = 6;
  localparam int DispRounds = 24;
  localparam int DispGroups = 3;

  // A displaced completion is granted within 19 cycles of its first
  // displacement while its bank's snoop queue holds 8 snoops or fewer
  // (microarchitecture, displaced completions).
  localparam int DispLimit = 19;

  // fewest displaced completions a run must measure
  localparam int DispReach = DispRounds / 2;

  // The bound is stated at the tracker op handshake of the bank, so the
  // monitor watches that handshake inside the block.
  bit     disp_watch;
  bit     disp_open_q;
  int     disp_open_idx;
  bit     disp_waiting;
  int     disp_idx;
  longint disp_start;
  bit     disp_backlog;
  int     disp_lost;
  int     disp_count;
  int     disp_void;
  int     disp_worst;
  int     disp_worst_lost;
  int     disp_relost;
  int     disp_lost_total;

  always @(posedge clk) begin
    if (disp_watch) begin
      automatic logic    valid   = u_dut.g_bank[DispBank].u_trk.op_valid_o;
      automatic logic    ready   = u_dut.g_bank[DispBank].u_trk.op_ready_i;
      automatic trk_op_t op      = u_dut.g_bank[DispBank].u_trk.op_o;
      automatic logic    backlog = u_dut.snp_backlog[DispBank];
      if (disp_waiting) begin
        disp_backlog |= backlog;
        if (valid && int'(op.idx) == disp_idx) begin
          if (ready) begin
            automatic int waited = int'(cycle - disp_start);
            disp_waiting = 1'b0;
            if (disp_backlog) begin
              disp_void++;
            end else begin
              disp_count++;
              disp_lost_total += disp_lost;
              if (disp_lost > 0) disp_relost++;
              if (waited > disp_worst) begin
                disp_worst      = waited;
                disp_worst_lost = disp_lost;
              end
              check(waited <= DispLimit,
                    $sformatf("%s %0d granted %0d cycles after its displacement, limit %0d",
                              "completion of tracker", disp_idx, waited, DispLimit));
            end
          end else begin
            disp_lost++;
          end
        end
      end else if (disp_open_q && !(valid && int'(op.idx) == disp_open_idx)) begin
        disp_waiting = 1'b1;
        disp_idx     = disp_open_idx;
        disp_start   = cycle;
        disp_backlog = backlog;
        disp_lost    = 0;
      end
      disp_open_q   = valid && !ready && (op.kind == TrkOpComplete) && !op.urgent;
      disp_open_idx = int'(op.idx);
    end
  end

  // The slice picks a plain completion only in a cycle without a pending
  // urgent one, and displaces it only when it loses an offer just as an
  // urgent one becomes pending. An unbroken run of urgent completions keeps
  // the read waiting until the run has drained, so the writes' last halves
  // come in two runs split by a gap of one or two cycles. The read finishes
  // during the first run, the idle snoops queue behind it, and at the gap
  // the read is offered, loses to a queued snoop and is displaced by the
  // first completion of the second run.
  task automatic disp_round(int round);
    longint      line[DispUrgent];
    int          cqid[DispUrgent];
    h2d_req_op_e op[DispUrgent];
    int          half_at[DispUrgent];
    longint      idle[DispIdle];
    h2d_req_op_e idle_op[DispIdle];
    int          group      = round % DispGroups;
    longint      plain_line = set_line(DispBank, 140 + group, round);
    int          plain;
    int          gap        = 1 + round % 2;
    int          plain_at   = 1 + (round / 2) % 4;
    int          idle_at    = 1 + (round / 8) % 3;
    string       what       = $sformatf("round %0d, gap %0d, read halves at %0d, %s %0d", round,
                                        gap, plain_at, "idle snoops from", idle_at);

    // each group of sets takes every third round, so no set fills its ways
    for (int i = 0; i < DispUrgent; i++) begin
      line[i]    = set_line(DispBank, 40 + 20 * group + i, round);
      op[i]      = h2d_req_op_e'((i + round + seed) % 3);
      half_at[i] = (i < DispFirst) ? i : i + gap;
      u_host.hold(line[i], 1'b1);
      write(i % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3), 1'b0);
    end
    for (int j = 0; j < DispIdle; j++) begin
      idle[j]    = set_line(DispBank, 160 + 8 * group + j, round);
      idle_op[j] = h2d_req_op_e'((j + round) % 3);
    end
    u_host.hold(plain_line, 1'b1);
    read(round % NumPorts, mk(15, plain_line * LineBytes));
    for (int i = 0; i < DispUrgent; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    wait_head(plain_line, plain);
    u_host.script_grant(plain, MesiS);
    u_host.script_go(plain);
    clocks(10);
    for (int i = 0; i < DispUrgent; i++) u_host.script_half(cqid[i], 0);
    clocks(30);
    for (int i = 0; i < DispUrgent; i++) u_host.script_snoop(line[i], op[i]);
    clocks(60);
    for (int i = 0; i < DispUrgent; i++)
      check(!race_answered(line[i]), $sformatf("%s: snoop to line 0x%0h answered early", what,
                                                line[i]));

    // two runs of last halves, with the read and the idle snoops in the first
    for (int t = 0; t <= DispUrgent + gap; t++) begin
      for (int i = 0; i < DispUrgent; i++)
        if (half_at[i] == t) u_host.script_half(cqid[i], 1);
      if (t == plain_at) begin
        u_host.script_half(plain, 0);
        u_host.script_half(plain, 1);
      end
      if (t >= idle_at && t < idle_at + DispIdle)
        u_host.script_snoop(idle[t - idle_at], idle_op[t - idle_at]);
      clocks(1);
    end
    for (int i = 0; i < DispUrgent; i++) race_wait_snoop(line[i], what);
    for (int j = 0; j < DispIdle; j++) begin
      race_wait_snoop(idle[j], what);
      race_expect_rsp(idle[j], snoop_expect(idle_op[j], MesiI), what);
    end
    for (int i = 0; i < DispUrgent; i++) void'(wait_check_snoop(line[i], op[i], MesiM, 1'b1, what));

    for (int i = 0; i < DispUrgent; i++) u_host.hold(line[i], 1'b0);
    u_host.hold(plain_line, 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a request completed with an error", what));
    for (int i = 0; i < DispUrgent; i++) race_host_copy(line[i], what);
  endtask

  task automatic test_wait_displaced();
    wait_init();
    all_ports_quiet();
    wait_worst      = 0;
    disp_count      = 0;
    disp_void       = 0;
    disp_worst      = 0;
    disp_worst_lost = 0;
    disp_relost     = 0;
    disp_lost_total = 0;
    disp_open_q     = 1'b0;
    disp_waiting    = 1'b0;
    disp_watch      = 1'b1;
    for (int r = 0; r < DispRounds; r++) disp_round(r);
    disp_watch = 1'b0;
    $display("%s: %0d displaced completions measured in %0d rounds, %0d %s",
             "wait_displaced", disp_count, DispRounds, disp_void,
             "left out for a snoop backlog");
    $display("%s: %0d later offers lost, by %0d of the displaced completions",
             "wait_displaced", disp_lost_total, disp_relost);
    $display("wait_displaced: worst %0d cycles from displacement to grant (%0d offers lost), %s",
             disp_worst, disp_worst_lost, $sformatf("limit %0d", DispLimit));
    check(disp_count >= DispReach,
          $sformatf("wait_displaced: %0d displaced completions measured, at least %0d expected",
                    disp_count, DispReach));
    check(disp_relost > 0, "wait_displaced: no displaced completion lost a later offer");
  endtask

  // ===========================================================================
  // Parked snoops ordered by their budgets
  // ===========================================================================

  localparam int AgeBank   = 0;
  localparam int AgeSet0   = 20;
  localparam int AgeLines  = NumSnpSlots;
  localparam int AgeRounds = 4;

  // first tracker of each round, and the cycles between the last data of
  // the others and its last half
  localparam int AgeFirst[AgeRounds] = '{0, 13, 31, 6};
  localparam int AgeGap[AgeRounds]   = '{1, 1, 4, 2};

  // Every tracker holds its GO and first half. One of them (the first) has
  // its snoop parked before its last half, while the others get their last
  // halves two per cycle just before it and have their snoops accepted one
  // per cycle after it, so their data is in and the plain completions hold
  // the commit lines while the first tracker's budget runs.
  task automatic age_round(int round, output longint first_latency);
    longint      line[AgeLines];
    int          cqid[AgeLines];
    h2d_req_op_e op[AgeLines];
    int          first = AgeFirst[round];
    int          others[$];
    string       what  = $sformatf("round %0d, first tracker on line %0d, gap %0d", round, first,
                                   AgeGap[round]);

    for (int i = 0; i < AgeLines; i++) begin
      line[i] = set_line(AgeBank, AgeSet0 + i, round);
      op[i]   = h2d_req_op_e'((i + round + seed) % 3);
      u_host.hold(line[i], 1'b1);
      write((i + round) % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3),
            1'b0);
      if (i != first) others.push_back(i);
    end
    for (int i = 0; i < AgeLines; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(10);
    for (int i = 0; i < AgeLines; i++) u_host.script_half(cqid[i], 0);
    clocks(30);
    u_host.script_snoop(line[first], op[first]);
    clocks(40);
    check(!race_answered(line[first]), $sformatf("%s: first snoop answered early", what));

    // the others' data, the first tracker's last half, then the snoops in
    // the reverse order of the data
    for (int k = 0; k < others.size(); k += 2) begin
      u_host.script_half(cqid[others[k]], 1);
      if (k + 1 < others.size()) u_host.script_half(cqid[others[k+1]], 1);
      clocks(1);
    end
    clocks(AgeGap[round] - 1);
    u_host.script_half(cqid[first], 1);
    clocks(1);
    for (int k = others.size() - 1; k >= 0; k--) begin
      u_host.script_snoop(line[others[k]], op[others[k]]);
      clocks(1);
    end
    for (int i = 0; i < AgeLines; i++) race_wait_snoop(line[i], what);

    first_latency = wait_check_snoop(line[first], op[first], MesiM, 1'b1, what);
    foreach (others[k]) void'(wait_check_snoop(line[others[k]], op[others[k]], MesiM, 1'b0, what));
    $display("park_age: %s, first snoop %0d cycles after its last half", what, first_latency);

    for (int i = 0; i < AgeLines; i++) u_host.hold(line[i], 1'b0);
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    for (int i = 0; i < AgeLines; i++) begin
      race_host_copy(line[i], what);
      read((i + 1) % NumPorts, mk(i % 16, line[i] * LineBytes));
    end
    wait_idle();
  endtask

  task automatic test_wait_park_age();
    longint first_worst = 0;
    longint latency;
    wait_init();
    all_ports_quiet();
    wait_worst        = 0;
    wait_worst_accept = 0;
    wait_worst_fwd    = 0;
    for (int r = 0; r < AgeRounds; r++) begin
      age_round(r, latency);
      if (latency > first_worst) first_worst = latency;
    end
    $display("park_age: worst first snoop %0d cycles after its last half, limit %0d", first_worst,
             WaitRspLimit);
    $display("park_age: worst %0d cycles after the budget start (%s), %0d after acceptance",
             wait_worst, wait_worst_what, wait_worst_accept);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("wait_park_pairs", test_wait_park_pairs())
  `HWD_TEST("wait_park_groups", test_wait_park_groups())
  `HWD_TEST("wait_lane_position", test_wait_lane_position())
  `HWD_TEST("wait_replay_stream", test_wait_replay_stream())
  `HWD_TEST("wait_displaced", test_wait_displaced())
  `HWD_TEST("wait_park_age", test_wait_park_age())

  localparam string WaitTestNames = {
    " wait_park_pairs wait_park_groups wait_lane_position wait_replay_stream wait_fill_macro ",
    "wait_displaced wait_park_age "
  };

  // ===========================================================================
  // Both lanes at one data macro under hits
  // ===========================================================================

  // Read misses of fresh sets take way 0, where the hit feed of the fill
  // stall test also reads and writes, so their halves of one position all
  // wait for one macro. Write trackers of the same bank get GO while the
  // halves wait, and their snoops park on them.
  localparam int FillBank    = StallBank;
  localparam int FillPort    = StallMissPort;
  localparam int FillReads   = 16;
  localparam int FillWrites  = 8;
  localparam int FillRounds  = 3;
  localparam int FillReadSet = 64;
  localparam int FillWrSet   = 160;
  localparam int FillGoAfter = 12;

  localparam int FillLag[FillRounds] = '{1, 3, 2};

  // A bank takes at most one pair of fill stalls in any 12 cycles, and a
  // read half is written at most 23 cycles after it becomes the head of its
  // lane (microarchitecture, fill queue, bound F2).
  localparam int FillStallWindow = 12;
  localparam int FillStallLimit  = 2;
  localparam int FillWaitLimit   = 23;

  bit     fill_watch;
  bit     fill_stall_seen[$];
  int     fill_stall_cycles;
  int     fill_stall_worst;
  int     fill_stall_run;
  int     fill_stall_run_worst;
  int     fill_wait_worst;
  int     fill_same_macro;
  int     fill_round_wait;
  int     fill_round_stalls;

  always @(posedge clk) begin
    if (fill_watch) begin
      automatic bit stall = u_dut.fill_stall[FillBank];
      automatic int in_window = 0;

      fill_stall_seen.push_back(stall);
      if (fill_stall_seen.size() > FillStallWindow) void'(fill_stall_seen.pop_front());
      foreach (fill_stall_seen[i]) if (fill_stall_seen[i]) in_window++;
      if (in_window > fill_stall_worst) fill_stall_worst = in_window;
      if (stall) begin
        fill_stall_cycles++;
        fill_stall_run++;
        if (fill_stall_run > fill_stall_run_worst) fill_stall_run_worst = fill_stall_run;
      end else begin
        fill_stall_run = 0;
      end

      for (int l = 0; l < NumDataLanes; l++) begin
        if (u_dut.g_bank[FillBank].u_data.u_fill.write[l] &&
            !u_dut.g_bank[FillBank].u_data.u_fill.head[l].write &&
            int'(u_dut.g_bank[FillBank].u_data.u_fill.age_q[l]) > fill_wait_worst)
          fill_wait_worst = int'(u_dut.g_bank[FillBank].u_data.u_fill.age_q[l]);
      end
      if (&u_dut.g_bank[FillBank].u_data.u_fill.head_valid &&
          !u_dut.g_bank[FillBank].u_data.u_fill.head[0].write &&
          !u_dut.g_bank[FillBank].u_data.u_fill.head[1].write &&
          u_dut.g_bank[FillBank].u_data.u_fill.head[0].way ==
          u_dut.g_bank[FillBank].u_data.u_fill.head[1].way &&
          u_dut.g_bank[FillBank].u_data.u_fill.head[0].half ==
          u_dut.g_bank[FillBank].u_data.u_fill.head[1].half)
        fill_same_macro++;
    end
  end

  task automatic fill_stream(int cqid[FillReads]);
    for (int h = 0; h < 2; h++)
      for (int k = 0; k < FillReads; k += 2) begin
        u_host.script_half(cqid[k], h);
        u_host.script_half(cqid[k+1], h);
        clocks(1);
      end
  endtask

  task automatic fill_round(int round);
    longint      rd_line[FillReads];
    int          rd_cqid[FillReads];
    longint      wr_line[FillWrites];
    int          wr_cqid[FillWrites];
    h2d_req_op_e op[FillWrites];
    int          done  = ways_reads_done();
    int          n     = 0;
    longint      worst = 0;
    string       what  = $sformatf("round %0d, snoop lag %0d", round, FillLag[round]);

    // parked writes, halves in, GO held
    for (int i = 0; i < FillWrites; i++) begin
      wr_line[i] = set_line(FillBank, FillWrSet + FillWrites * round + i, 0);
      op[i]      = h2d_req_op_e'((i + round + seed) % 3);
      u_host.hold(wr_line[i], 1'b1);
      write(FillPort, mk(i, wr_line[i] * LineBytes + 8 * (1 + i % 6), 0, 3), 1'b0);
    end
    for (int i = 0; i < FillWrites; i++) begin
      wait_head(wr_line[i], wr_cqid[i]);
      check(u_host.jobs[wr_cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, wr_line[i]));
      u_host.script_grant(wr_cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_half(wr_cqid[i], 0);
      u_host.script_half(wr_cqid[i], 1);
    end

    // read misses to way 0, GO sent, halves held
    for (int k = 0; k < FillReads; k++) begin
      rd_line[k] = set_line(FillBank, FillReadSet + FillReads * round + k, 0);
      u_host.hold(rd_line[k], 1'b1);
      read(FillPort, mk(k, rd_line[k] * LineBytes));
    end
    for (int k = 0; k < FillReads; k++) begin
      wait_head(rd_line[k], rd_cqid[k]);
      check(u_host.jobs[rd_cqid[k]].op == D2hRdShared,
            $sformatf("%s: read of line 0x%0h did not send RdShared", what, rd_line[k]));
      u_host.script_grant(rd_cqid[k], MesiS);
      u_host.script_go(rd_cqid[k]);
    end
    clocks(40);

    fill_stall_seen.delete();
    fill_stall_worst     = 0;
    fill_stall_cycles    = 0;
    fill_stall_run       = 0;
    fill_stall_run_worst = 0;
    fill_wait_worst      = 0;
    fill_same_macro      = 0;
    fill_watch           = 1'b1;
    fork
      fill_stream(rd_cqid);
    join_none

    // GO of each write, its snoop a few cycles behind
    clocks(FillGoAfter);
    for (int t = 0; t < FillWrites + FillLag[round]; t++) begin
      if (t < FillWrites) u_host.script_go(wr_cqid[t]);
      if (t >= FillLag[round]) u_host.script_snoop(wr_line[t-FillLag[round]],
                                                   op[t-FillLag[round]]);
      clocks(1);
    end
    for (int i = 0; i < FillWrites; i++) race_wait_snoop(wr_line[i], what);
    while (ways_reads_done() < done + FillReads) begin
      clocks(1);
      if (++n > 5000) finish_test($sformatf("%s: read misses did not complete", what));
    end
    fill_watch = 1'b0;

    for (int i = 0; i < FillWrites; i++) begin
      longint latency = wait_check_snoop(wr_line[i], op[i], MesiM, 1'b0, what);
      if (latency > worst) worst = latency;
    end
    $display("fill_macro: %s, both heads on one macro in %0d cycles, %s", what, fill_same_macro,
             $sformatf("%0d stall cycles, at most %0d in %0d cycles and %0d in a row",
                       fill_stall_cycles, fill_stall_worst, FillStallWindow,
                       fill_stall_run_worst));
    $display("fill_macro: %s, worst read half %0d cycles at the head, worst snoop %0d cycles",
             what, fill_wait_worst, worst);
    check(fill_same_macro > 0, $sformatf("%s: the lanes never held two halves for one macro",
                                         what));
    check(fill_stall_cycles > 0, $sformatf("%s: no fill stall was taken", what));
    check(fill_stall_worst <= FillStallLimit,
          $sformatf("%s: %0d fill stalls in %0d cycles, limit %0d", what, fill_stall_worst,
                    FillStallWindow, FillStallLimit));
    check(fill_wait_worst <= FillWaitLimit,
          $sformatf("%s: a read half waited %0d cycles at the head, limit %0d", what,
                    fill_wait_worst, FillWaitLimit));
    if (fill_wait_worst > fill_round_wait) fill_round_wait = fill_wait_worst;
    if (fill_stall_worst > fill_round_stalls) fill_round_stalls = fill_stall_worst;

    for (int i = 0; i < FillWrites; i++) u_host.hold(wr_line[i], 1'b0);
    for (int k = 0; k < FillReads; k++) u_host.hold(rd_line[k], 1'b0);
  endtask

  task automatic test_wait_fill_macro();
    wait_init();
    all_ports_quiet();
    for (int p = 0; p < StallHitPorts; p++)
      for (int i = 0; i < StallHitSets; i++) write(p, mk(i, stall_hit_line(p, i) * LineBytes), 1'b0);
    wait_idle();

    wait_worst        = 0;
    fill_round_wait   = 0;
    fill_round_stalls = 0;
    for (int r = 0; r < FillRounds; r++) begin
      stall_hits_on = 1'b1;
      fork
        stall_feed();
      join_none
      clocks(StallWarmup);
      fill_round(r);
      stall_hits_on = 1'b0;
      wait_idle();
      check(race_errors() == 0, $sformatf("round %0d: a request completed with SLVERR", r));
    end
    $display("fill_macro: worst %0d cycles after the snoop or GO awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
    $display("fill_macro: worst %0d fill stalls in %0d cycles (limit %0d), %s", fill_round_stalls,
             FillStallWindow, FillStallLimit,
             $sformatf("worst read half %0d cycles at the head (limit %0d)", fill_round_wait,
                       FillWaitLimit));
  endtask

  `HWD_TEST("wait_fill_macro", test_wait_fill_macro())

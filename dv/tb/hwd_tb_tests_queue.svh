// =============================================================================
// hwd_tb_tests_queue.svh : full snoop queue behind partial write misses
// =============================================================================

  localparam int PartialMissBank    = StallBank;
  localparam int PartialMissParked  = NumSnpSlots - 2;
  localparam int PartialMissQueued  = NumSnpSlots - PartialMissParked;
  localparam int PartialMissWrites  = 2;
  localparam int PartialMissReads   = 8;
  localparam int PartialMissRounds  = 4;
  localparam int PartialMissLimit   = 40;
  localparam int PartialMissStrobes = 8;
  localparam int PartialMissWindow  = 8;

  // Offsets from the cycle the last halves of the parked trackers are
  // scripted. A write offset of PartialMissNone sends no write, which gives
  // the figure of the same alignment without bubbles.
  localparam int PartialMissNone     = 1000;
  localparam int PartialMissSnoopAts = 7;
  localparam int PartialMissWriteAts = 9;
  localparam int PartialMissSnoopAt[PartialMissSnoopAts] = '{-1, 0, 1, 2, 3, 4, 5};
  localparam int PartialMissWriteAt[PartialMissWriteAts] = '{PartialMissNone, -6, -4, -2, -1,
                                                             0, 1, 2, 3};

  // Round kinds. Both writes go to port 3 in the rounds marked one port. In
  // the fill rounds read misses of way 0 get their first half from the read
  // offset on, one per cycle, so their fill halves compete with the parked
  // completions for the macros.
  localparam bit PartialMissOnePort[PartialMissRounds] = '{1'b0, 1'b1, 1'b0, 1'b1};
  localparam bit PartialMissFill[PartialMissRounds]    = '{1'b0, 1'b0, 1'b1, 1'b1};
  localparam int PartialMissReadAt[PartialMissRounds]  = '{0, 0, 2, 6};

  // queued line kinds
  localparam int PartialMissKindI = 0;
  localparam int PartialMissKindS = 1;
  localparam int PartialMissKindE = 2;
  localparam string PartialMissKindName[3] = '{"I", "S", "E"};

  // ===========================================================================
  // Monitors
  // ===========================================================================

  bit     partial_miss_watch;
  int     partial_miss_out_max;
  int     partial_miss_beats[NumPorts];
  int     partial_miss_strobes[NumPorts];
  int     partial_miss_full_beats[NumPorts];
  longint partial_miss_req_at[longint];

  always @(posedge clk) begin
    if (partial_miss_watch) begin
      if (u_host.snp_sent_count - u_host.rsp_count > partial_miss_out_max)
        partial_miss_out_max = u_host.snp_sent_count - u_host.rsp_count;
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_w_valid[p] && axi_w_ready[p]) begin
          partial_miss_beats[p]++;
          partial_miss_strobes[p] += $countones(axi_w[p].strb);
          if (&axi_w[p].strb) partial_miss_full_beats[p]++;
        end
      end
      if (d2h_req_valid && !partial_miss_req_at.exists(longint'(d2h_req.addr)))
        partial_miss_req_at[longint'(d2h_req.addr)] = cycle;
    end
  end

  // ===========================================================================
  // Lines
  // ===========================================================================

  int     partial_miss_next;
  longint partial_miss_parked_line[PartialMissParked];
  longint partial_miss_read_line[PartialMissReads];

  // Fresh lines take one tag at a time across the sets of the bank, so no
  // install of the test evicts a line.
  task automatic partial_miss_line(output longint line);
    int way = partial_miss_next / NumSets;
    if (way >= NumWays - 1)
      finish_test($sformatf("all %0d fresh lines of bank %0d were used",
                            NumSets * (NumWays - 1), PartialMissBank));
    line = set_line(PartialMissBank, partial_miss_next % NumSets, way);
    partial_miss_next++;
  endtask

  function automatic mesi_e partial_miss_state(int state);
    case (state)
      OwnStateS: return MesiS;
      OwnStateE: return MesiE;
      OwnStateM: return MesiM;
      default:   return MesiI;
    endcase
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  longint partial_miss_worst;
  int     partial_miss_worst_round;
  int     partial_miss_worst_snoop;
  int     partial_miss_worst_write;
  longint partial_miss_plain_worst;
  int     partial_miss_aligned[PartialMissRounds];
  int     partial_miss_runs;
  int     partial_miss_over;

  // ===========================================================================
  // One alignment
  // ===========================================================================

  // The parked trackers are partial write misses granted E or M that hold
  // their GO and first half, with a SnpInv parked on each, so their lines end
  // in I and serve every alignment. Their last halves go out two per cycle
  // from offset 0, and their urgent completions then take every grant of the
  // bank. The queued snoops and the partial write misses follow at their
  // offsets.
  task automatic partial_miss_run(int round, int snoop_at, int write_at);
    longint      queued[PartialMissQueued];
    int          kind[PartialMissQueued];
    h2d_req_op_e queued_op[PartialMissQueued];
    d2h_rsp_op_e want[PartialMissQueued];
    int          cqid[PartialMissParked];
    int          read_cqid[PartialMissReads];
    longint      written[PartialMissWrites];
    int          port[PartialMissWrites];
    int          port_writes[NumPorts];
    bit          writes  = write_at != PartialMissNone;
    int          first   = (snoop_at < 0) ? snoop_at : 0;
    int          last    = (snoop_at > 0) ? snoop_at : 0;
    longint      run_at  = -1;
    longint      accept_at;
    longint      worst   = 0;
    longint      req_at[PartialMissWrites];
    longint      start;
    bit          aligned;
    int          n;
    string       what = $sformatf("round %0d, snoops at %0d, writes at %s", round, snoop_at,
                                  writes ? $sformatf("%0d", write_at) : "none");

    if (writes && write_at < first) first = write_at;
    if (writes && write_at > last) last = write_at;
    if (PartialMissFill[round] && PartialMissReadAt[round] + PartialMissReads > last)
      last = PartialMissReadAt[round] + PartialMissReads;

    // queued lines in I, S and E
    reg_write(RegPortCtrl, 32'h8);
    for (int j = 0; j < PartialMissQueued; j++) begin
      partial_miss_line(queued[j]);
      kind[j]      = (partial_miss_runs + j) % 3;
      queued_op[j] = h2d_req_op_e'((partial_miss_runs + 2 * j + round) % 3);
      case (kind[j])
        PartialMissKindS: read(0, mk(j, queued[j] * LineBytes));
        PartialMissKindE: read(3, mk(j, queued[j] * LineBytes));
        default: ;
      endcase
    end
    wait_idle();
    reg_write(RegPortCtrl, 32'h0);
    for (int j = 0; j < PartialMissQueued; j++) begin
      int state      = ref_line_state(queued[j]);
      int state_want = (kind[j] == PartialMissKindS) ? OwnStateS :
                       (kind[j] == PartialMissKindE) ? OwnStateE : OwnStateI;
      check(state == state_want,
            $sformatf("%s: queued line 0x%0h is in model state %0d, expected %s", what,
                      queued[j], state, PartialMissKindName[kind[j]]));
      want[j] = snoop_expect(queued_op[j], partial_miss_state(state));
    end

    // parked trackers
    for (int i = 0; i < PartialMissParked; i++) begin
      u_host.hold(partial_miss_parked_line[i], 1'b1);
      write(i % NumPorts, mk(i % 16, partial_miss_parked_line[i] * LineBytes + 8 * (1 + i % 6),
                             0, 3), 1'b0);
    end
    for (int i = 0; i < PartialMissParked; i++) begin
      wait_head(partial_miss_parked_line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn,
            $sformatf("%s: partial write to parked line 0x%0h did not send RdOwn", what,
                      partial_miss_parked_line[i]));
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(10);
    for (int i = 0; i < PartialMissParked; i++) u_host.script_half(cqid[i], 0);
    clocks(10);
    for (int i = 0; i < PartialMissParked; i++)
      u_host.script_snoop(partial_miss_parked_line[i], SnpInv);
    clocks(60);
    for (int i = 0; i < PartialMissParked; i++)
      check(!race_answered(partial_miss_parked_line[i]),
            $sformatf("%s: snoop to parked line 0x%0h answered before its last half", what,
                      partial_miss_parked_line[i]));

    // read misses with their GO, held before their halves
    for (int k = 0; k < PartialMissReads && PartialMissFill[round]; k++) begin
      u_host.hold(partial_miss_read_line[k], 1'b1);
      read(2, mk(k, partial_miss_read_line[k] * LineBytes));
    end
    for (int k = 0; k < PartialMissReads && PartialMissFill[round]; k++) begin
      wait_head(partial_miss_read_line[k], read_cqid[k]);
      check(u_host.jobs[read_cqid[k]].op == D2hRdShared,
            $sformatf("%s: read of line 0x%0h did not send RdShared", what,
                      partial_miss_read_line[k]));
      u_host.script_grant(read_cqid[k], MesiS);
      u_host.script_go(read_cqid[k]);
    end

    // partial write misses, held before their GO
    for (int w = 0; w < PartialMissWrites; w++) begin
      partial_miss_line(written[w]);
      port[w] = PartialMissOnePort[round] ? 3 : w;
      u_host.hold(written[w], 1'b1);
    end

    // run
    for (int p = 0; p < NumPorts; p++) begin
      partial_miss_beats[p]      = 0;
      partial_miss_strobes[p]    = 0;
      partial_miss_full_beats[p] = 0;
      port_writes[p]             = 0;
    end
    partial_miss_req_at.delete();
    partial_miss_out_max = 0;
    partial_miss_watch   = 1'b1;
    drain_stall_at.delete();
    drain_watch = 1'b1;
    start = cycle - first;
    for (int t = first; t <= last; t++) begin
      if (t == 0)
        for (int i = 0; i < PartialMissParked; i++) u_host.script_half(cqid[i], 1);
      if (t == snoop_at)
        for (int j = 0; j < PartialMissQueued; j++) u_host.script_snoop(queued[j], queued_op[j]);
      for (int k = 0; k < PartialMissReads && PartialMissFill[round]; k++)
        if (t == PartialMissReadAt[round] + k) u_host.script_half(read_cqid[k], 0);
      if (writes && t == write_at)
        for (int w = 0; w < PartialMissWrites; w++) begin
          write(port[w], mk(12 + w, written[w] * LineBytes + 8 * (1 + w), 0, 3), 1'b0);
          port_writes[port[w]]++;
        end
      clocks(1);
    end
    for (int i = 0; i < PartialMissParked; i++)
      race_wait_snoop(partial_miss_parked_line[i], what);
    for (int j = 0; j < PartialMissQueued; j++) race_wait_snoop(queued[j], what);
    n = 0;
    while (writes && !(partial_miss_req_at.exists(written[0]) &&
                       partial_miss_req_at.exists(written[1]))) begin
      clocks(1);
      if (++n > 2000) finish_test($sformatf("%s: no request for a written line", what));
    end
    clocks(4);
    partial_miss_watch = 1'b0;
    drain_watch        = 1'b0;

    // parked answers
    for (int i = 0; i < PartialMissParked; i++) begin
      longint      line = partial_miss_parked_line[i];
      d2h_rsp_op_e got  = d2h_rsp_op_e'(u_host.rsp_last[line]);
      check(got == RspIFwdM, $sformatf("%s: parked SnpInv to line 0x%0h got %s, %s", what,
                                       line, got.name(), "expected RspIFwdM"));
      check(u_host.snp_budget_at[line] > u_host.snp_accept_at[line],
            $sformatf("%s: parked snoop to line 0x%0h did not wait for its last half", what,
                      line));
      if (run_at < 0 || u_host.snp_rsp_at[line] < run_at) run_at = u_host.snp_rsp_at[line];
    end

    // queued answers, timed from acceptance
    accept_at = u_host.snp_accept_at[queued[0]];
    for (int j = 0; j < PartialMissQueued; j++) begin
      longint      accept  = u_host.snp_accept_at[queued[j]];
      longint      latency = u_host.snp_rsp_at[queued[j]] - accept;
      d2h_rsp_op_e got     = d2h_rsp_op_e'(u_host.rsp_last[queued[j]]);
      string       name    = $sformatf("%s: %s on %s line 0x%0h", what, queued_op[j].name(),
                                       PartialMissKindName[kind[j]], queued[j]);
      check(got == want[j], $sformatf("%s got %s, expected %s", name, got.name(),
                                      want[j].name()));
      if (latency > PartialMissLimit)
        $display("%s answered %0d cycles after acceptance, bound %0d", name, latency,
                 PartialMissLimit);
      if (accept < accept_at) accept_at = accept;
      if (latency > worst) worst = latency;
    end

    // setup seen from the testbench
    check(partial_miss_out_max == NumSnpSlots,
          $sformatf("%s: at most %0d snoops outstanding, expected %0d", what,
                    partial_miss_out_max, NumSnpSlots));
    for (int p = 0; p < NumPorts; p++) begin
      check(partial_miss_beats[p] == port_writes[p] &&
            partial_miss_strobes[p] == PartialMissStrobes * port_writes[p] &&
            partial_miss_full_beats[p] == 0,
            $sformatf("%s: port %0d took %0d W beats with %0d strobes, expected %0d and %0d",
                      what, p, partial_miss_beats[p], partial_miss_strobes[p], port_writes[p],
                      PartialMissStrobes * port_writes[p]));
    end
    // The writes count as granted just before the queue when both RdOwn leave
    // within the window ahead of the first parked response and the queued
    // snoops are accepted by then.
    aligned = writes && accept_at <= run_at;
    for (int w = 0; w < PartialMissWrites && writes; w++) begin
      check(u_host.count_op(written[w], D2hRdOwn) == 1 &&
            u_host.count_op(written[w], D2hRdOwnNoData) == 0,
            $sformatf("%s: partial write to line 0x%0h did not send one RdOwn", what,
                      written[w]));
      req_at[w] = partial_miss_req_at[written[w]] - run_at;
      if (req_at[w] < -PartialMissWindow || req_at[w] > 0) aligned = 1'b0;
    end

    $display("%s: %s, %0d snoops outstanding, queued snoop accepted %0d cycles %s, %s, %s",
             "queue_partial_miss", what, partial_miss_out_max, run_at - accept_at,
             "before the first parked response",
             writes ? $sformatf("RdOwn at %0d and %0d", req_at[0], req_at[1]) : "no writes",
             $sformatf("%0d fill stall cycles, worst queued response %0d cycles",
                       drain_stalls(start, run_at + PartialMissLimit), worst));

    if (aligned) partial_miss_aligned[round]++;
    if (worst > PartialMissLimit) partial_miss_over++;
    if (!writes && worst > partial_miss_plain_worst) partial_miss_plain_worst = worst;
    if (writes && worst > partial_miss_worst) begin
      partial_miss_worst       = worst;
      partial_miss_worst_round = round;
      partial_miss_worst_snoop = snoop_at;
      partial_miss_worst_write = write_at;
    end
    partial_miss_runs++;

    for (int i = 0; i < PartialMissParked; i++) u_host.hold(partial_miss_parked_line[i], 1'b0);
    for (int w = 0; w < PartialMissWrites; w++) u_host.hold(written[w], 1'b0);
    for (int k = 0; k < PartialMissReads && PartialMissFill[round]; k++) begin
      u_host.script_half(read_cqid[k], 1);
      u_host.hold(partial_miss_read_line[k], 1'b0);
    end
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", what));

    // The read lines leave in I, so the next fill round installs them in way 0 again.
    for (int k = 0; k < PartialMissReads && PartialMissFill[round]; k++)
      snoop_and_check(partial_miss_read_line[k], SnpInv, RspIHitSE, what);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic test_race_queue_partial_miss();
    wait_init();
    all_ports_quiet();
    u_host.go_m_pct = 0;
    for (int i = 0; i < PartialMissParked; i++) partial_miss_line(partial_miss_parked_line[i]);
    for (int k = 0; k < PartialMissReads; k++) partial_miss_line(partial_miss_read_line[k]);
    partial_miss_worst       = 0;
    partial_miss_plain_worst = 0;
    partial_miss_runs        = 0;
    partial_miss_over        = 0;

    for (int round = 0; round < PartialMissRounds; round++) begin
      partial_miss_aligned[round] = 0;
      for (int s = 0; s < PartialMissSnoopAts; s++)
        for (int w = 0; w < PartialMissWriteAts; w++)
          partial_miss_run(round, PartialMissSnoopAt[s], PartialMissWriteAt[w]);
    end

    $display("queue_partial_miss: worst queued response %0d cycles after acceptance %s, bound %0d",
             partial_miss_worst, $sformatf("(round %0d, snoops at %0d, writes at %0d)",
                                           partial_miss_worst_round, partial_miss_worst_snoop,
                                           partial_miss_worst_write), PartialMissLimit);
    $display("queue_partial_miss: worst queued response %0d cycles without the writes, %s",
             partial_miss_plain_worst, $sformatf("%0d of %0d alignments over the bound",
                                                 partial_miss_over, partial_miss_runs));
    check(partial_miss_over == 0,
          $sformatf("%0d of %0d alignments over the bound, worst %0d cycles after acceptance",
                    partial_miss_over, partial_miss_runs,
                    (partial_miss_worst > partial_miss_plain_worst) ? partial_miss_worst
                                                                    : partial_miss_plain_worst));
    for (int round = 0; round < PartialMissRounds; round++) begin
      $display("queue_partial_miss: round %0d, %0d alignments with both RdOwn within %0d %s",
               round, partial_miss_aligned[round], PartialMissWindow,
               "cycles before the first parked response");
      check(partial_miss_aligned[round] > 0,
            $sformatf("round %0d: no alignment put both write misses just before the queue",
                      round));
    end
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("race_queue_partial_miss", test_race_queue_partial_miss())

  localparam string QueueTestNames = " race_queue_partial_miss ";

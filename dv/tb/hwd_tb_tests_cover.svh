// =============================================================================
// hwd_tb_tests_cover.svh : top-level test programs, rare limits and overlaps
// =============================================================================

  localparam int CoverWaitLimit    = 5000;
  localparam int CoverRspLimit     = 40;

  localparam int CoverFlushSet     = 120;
  localparam int CoverFlushWalk    = 2000;

  localparam int CoverDataSet      = 130;
  localparam int CoverDataLines    = 12;
  localparam int CoverDataSettle   = 200;

  localparam int CoverErrSet       = 140;
  localparam int CoverErrSkew      = 6;
  localparam int CoverErrGoCqid    = 12;
  localparam int CoverErrHalfCqid  = 20;

  localparam int CoverCommitBank   = 1;
  localparam int CoverCommitSet0   = 150;
  localparam int CoverCommitRounds = 12;

  localparam int CoverReadsRdSet   = 20;
  localparam int CoverReadsWrSet   = 60;
  localparam int CoverReadsRounds  = 8;

  localparam int CoverCopySet0     = 200;
  localparam int CoverCopyRounds   = 24;

  localparam int CoverSweepSet0    = 10;
  localparam int CoverSweepFirst   = -8;
  localparam int CoverSweepLast    = 24;

  // ===========================================================================
  // D2H Data monitor
  // ===========================================================================

  // UQIDs of the D2H Data messages sent while armed, in order
  bit cover_data_watch;
  int cover_data_uqid[$];

  always @(posedge clk) begin
    if (cover_data_watch && d2h_data_valid) cover_data_uqid.push_back(int'(d2h_data.uqid));
  end

  // ===========================================================================
  // Flush by range over a busy line
  // ===========================================================================

  // Each bank holds an S line in range whose write has sent its request and
  // is held at the host, so the walk meets the line busy until the write
  // completes. The line is M by then and must leave by DirtyEvict.
  task automatic test_cover_flush_range_busy();
    longint line[NumBanks];
    longint outside[NumBanks];
    int     cqid[NumBanks];
    longint dirty[$];
    longint clean[$];
    int     dirty_before[$];
    int     writes_before[NumBanks];
    int     shared_before;
    int     shared_after;

    wait_init();
    all_ports_quiet();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);

    // S lines in range and outside it
    for (int b = 0; b < NumBanks; b++) begin
      line[b]    = set_line(b, CoverFlushSet + b, b);
      outside[b] = set_line(b, CoverFlushSet + b, 16 + b);
      read(b, mk(1, line[b] * LineBytes));
      read((b + 1) % NumPorts, mk(2, outside[b] * LineBytes));
    end
    wait_idle();
    for (int b = 0; b < NumBanks; b++) begin
      check(in_range(line[b]) && !in_range(outside[b]), "range of the test lines");
      sweep_expect_state(line[b], MesiS, "line in range before the flush");
      sweep_expect_state(outside[b], MesiS, "line outside the range before the flush");
    end

    // upgrades held at the host, partial in even banks and full in odd ones
    for (int b = 0; b < NumBanks; b++) begin
      writes_before[b] = race_writes_done(b);
      u_host.hold(line[b], 1'b1);
      write(b, mk(3, line[b] * LineBytes), b % 2 == 0);
    end
    for (int b = 0; b < NumBanks; b++) begin
      wait_head(line[b], cqid[b]);
      check(u_host.jobs[cqid[b]].op == ((b % 2 == 0) ? D2hRdOwn : D2hRdOwnNoData),
            $sformatf("write to S line 0x%0h sent %s", line[b], u_host.jobs[cqid[b]].op.name()));
      dirty.push_back(line[b]);
      dirty_before.push_back(u_host.count_op(line[b], D2hDirtyEvict));
    end
    clocks(20);
    reg_expect(RegOccTrk, NumBanks, "OCC_TRK with the upgrades held");

    // the walk finds every line busy and waits for it
    flush_start(1'b0, RangeBase, RangeLimit);
    clocks(CoverFlushWalk);
    flush_expect_busy("upgrades held at the host");
    for (int b = 0; b < NumBanks; b++) begin
      check(race_evictions(line[b]) == 0,
            $sformatf("busy line 0x%0h was evicted before its write completed", line[b]));
      check(race_writes_done(b) == writes_before[b],
            $sformatf("write to line 0x%0h completed without its GO", line[b]));
    end
    reg_expect(RegOccTrk, NumBanks, "OCC_TRK while the flush waits for the upgrades");

    // GO and data, then the flush evicts the written lines
    for (int b = 0; b < NumBanks; b++) u_host.hold(line[b], 1'b0);
    flush_wait(CoverWaitLimit);
    for (int b = 0; b < NumBanks; b++)
      check(race_writes_done(b) == writes_before[b] + 1,
            $sformatf("write to line 0x%0h did not complete", line[b]));
    check(race_errors() == 0, "an upgrade completed with SLVERR");
    flush_after_checks(dirty, clean, dirty_before);
    check(mon_evict_dup == 0, "a line was evicted twice");

    // the lines outside the range stayed in S
    shared_before = 0;
    for (int b = 0; b < NumBanks; b++) shared_before += u_host.count_op(outside[b], D2hRdShared);
    for (int b = 0; b < NumBanks; b++) read((b + 2) % NumPorts, mk(4, outside[b] * LineBytes));
    wait_idle();
    shared_after = 0;
    for (int b = 0; b < NumBanks; b++) shared_after += u_host.count_op(outside[b], D2hRdShared);
    check(shared_after == shared_before, "a line outside the range missed after the flush");
    reg_expect(RegErrStatus, 0, "error log after the flush");
  endtask

  // ===========================================================================
  // D2H Data credits withheld
  // ===========================================================================

  task automatic test_cover_d2h_data_credit();
    longint      line[CoverDataLines];
    h2d_req_op_e op[CoverDataLines];
    longint      spend = set_line(3, CoverDataSet + 8, 0);
    longint      victim;
    int          cqid;
    int          fwd;
    int          pulls;
    int          n;
    int          last_snoop;
    int          first_pull;
    logic [31:0] value;

    wait_init();
    all_ports_quiet();
    u_host.bound_clear();

    // M lines in every bank
    for (int i = 0; i < CoverDataLines; i++) begin
      line[i] = set_line(i % NumBanks, CoverDataSet + i / NumBanks, 0);
      op[i]   = h2d_req_op_e'(i % 3);
      write(i % NumPorts, mk(i % 16, line[i] * LineBytes), 1'b0);
    end
    write(3, mk(15, spend * LineBytes), 1'b0);
    for (int k = 0; k < NumWays; k++)
      write(k % NumPorts, mk(k, set_line(0, CoverDataSet + 4, k) * LineBytes), 1'b0);
    wait_idle();

    // the block's data credits spent on forwarded data
    u_host.d2h_hold_until[2] = Forever;
    n = 0;
    while (u_host.d2h_given[2] > 0) begin
      snoop_and_check(spend, SnpCur, RspVFwdV, "credit spending snoop");
      if (++n > 64) finish_test("D2H Data credits were not spent");
    end
    clocks(20);

    // forwarding snoops answered while their data waits
    fwd = u_host.fwd_count;
    for (int i = 0; i < CoverDataLines; i++) u_host.script_snoop(line[i], op[i]);
    n = 0;
    for (int i = 0; i < CoverDataLines; i++) begin
      while (!race_answered(line[i])) begin
        clocks(1);
        if (++n > CoverWaitLimit)
          finish_test($sformatf("snoop to line 0x%0h not answered without data credits", line[i]));
      end
      race_expect_rsp(line[i], snoop_expect(op[i], MesiM), "snoop with data credits withheld");
    end

    // a write-back whose pull data also waits
    u_host.hold_cmp        = 1'b1;
    u_host.evict_cqid_last = -1;
    write(0, mk(14, set_line(0, CoverDataSet + 4, NumWays) * LineBytes), 1'b0);
    n = 0;
    while (u_host.evict_cqid_last < 0) begin
      clocks(1);
      if (++n > CoverWaitLimit) finish_test("no eviction from the full set");
    end
    victim = u_host.evict_line_last;
    cqid   = u_host.evict_cqid_last;
    check(u_host.jobs[cqid].op == D2hDirtyEvict,
          $sformatf("M line 0x%0h left by %s", victim, u_host.jobs[cqid].op.name()));
    n = 0;
    while (!u_host.jobs[cqid].pull_sent) begin
      clocks(1);
      if (++n > CoverWaitLimit) finish_test("WritePull not sent");
    end
    clocks(CoverDataSettle);
    check(u_host.fwd_count == fwd, $sformatf("%0d data lines sent without a credit",
                                             u_host.fwd_count - fwd));
    check(!u_host.jobs[cqid].data_seen, "pull data sent without a credit");
    for (int i = 0; i < CoverDataLines; i++)
      check(!u_host.cpu_idle(line[i]) && !u_host.cpu[line[i]].data_seen,
            $sformatf("snoop to line 0x%0h finished without its data", line[i]));

    // the slots stay live until their data is sent
    reg_expect(RegOccSnpVb, occ_value(CoverDataLines, 1), "OCC_SNP_VB with data waiting");
    check(u_host.h2d_cred[0] == H2dReqDepth - CoverDataLines,
          $sformatf("host holds %0d H2D Request credits with %0d slots waiting for data, %s",
                    u_host.h2d_cred[0], CoverDataLines, "expected the rest of the depth"));

    // credits back: snoop data ahead of the pull data
    cover_data_uqid.delete();
    cover_data_watch = 1'b1;
    u_host.d2h_hold_until[2] = 0;
    n = 0;
    while (!u_host.jobs[cqid].data_seen ||
           u_host.fwd_count < fwd + CoverDataLines) begin
      clocks(1);
      if (++n > CoverWaitLimit) finish_test("data not sent after the credits returned");
    end
    cover_data_watch = 1'b0;
    last_snoop = -1;
    first_pull = -1;
    pulls      = 0;
    foreach (cover_data_uqid[k]) begin
      if (cover_data_uqid[k] == u_host.jobs[cqid].pull_uqid) begin
        pulls++;
        if (first_pull < 0) first_pull = k;
      end else begin
        last_snoop = k;
      end
    end
    check(pulls == 1 && cover_data_uqid.size() == CoverDataLines + 1,
          $sformatf("%0d data messages with %0d pulls after the credits returned",
                    cover_data_uqid.size(), pulls));
    check(first_pull > last_snoop,
          $sformatf("pull data sent as message %0d, ahead of snoop data at %0d", first_pull,
                    last_snoop));
    check(own_pull_be.exists(victim) && own_pull_be[victim] == -1,
          "pull data without all 64 byte enables");

    // the write-back completes, and every slot and credit is back
    u_host.hold_cmp = 1'b0;
    u_host.script_cmp(cqid);
    wait_idle();
    for (int i = 0; i < CoverDataLines; i++) race_host_copy(line[i], "forwarded line");
    race_host_copy(victim, "written-back line");
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB after the data was sent");
    reg_expect(RegErrStatus, 0, "error log after the data was sent");
    check(u_host.h2d_cred[0] == H2dReqDepth,
          $sformatf("host holds %0d H2D Request credits after the data was sent",
                    u_host.h2d_cred[0]));
    value = 0;
    reg_read(RegOccTrk, value);
    check(value == 0, $sformatf("OCC_TRK reads %0d at the end", value));
    $display("d2h_data_credit: %0d snoop data lines and one pull held, pull sent as message %0d",
             CoverDataLines, first_pull);
  endtask

  // ===========================================================================
  // Two error classes together
  // ===========================================================================

  // A GO for a free tracker (ErrRspCqid) and a half for another free tracker
  // (ErrDataCqid) arrive `skew` cycles apart, the GO first for a positive
  // skew. Both are logged and counted, and either may be the first error,
  // because the two channels are checked in different stages.
  task automatic cover_err_pair(int skew);
    logic [31:0] first;
    logic [31:0] first_id;
    logic [31:0] count;
    int          uqid = 12'h0c0 + skew + CoverErrSkew;
    int          lane = (skew < 0) ? 1 : 0;
    string       what = $sformatf("GO and half %0d cycles apart", skew);
    logic [31:0] go_id   = (32'(uqid) << 16) | 32'(CoverErrGoCqid);
    logic [31:0] half_id = 32'(CoverErrHalfCqid + lane);

    u_host.inject_lane = lane;
    if (skew >= 0) begin
      u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, CoverErrGoCqid, uqid));
      clocks(skew);
      u_host.inject_data_q.push_back(half_msg(CoverErrHalfCqid + lane, 0));
    end else begin
      u_host.inject_data_q.push_back(half_msg(CoverErrHalfCqid + lane, 0));
      clocks(-skew);
      u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, CoverErrGoCqid, uqid));
    end
    clocks(30);

    reg_expect(RegErrStatus, (32'h1 << ErrRspCqid) | (32'h1 << ErrDataCqid),
               {what, ": ERR_STATUS"});
    reg_expect(RegErrCount, 2, {what, ": ERR_COUNT"});
    reg_read(RegErrFirst, first);
    reg_read(RegErrFirstId, first_id);
    check(first[31] && first[30:4] == 0 &&
          (first[3:0] == 4'(ErrRspCqid) || first[3:0] == 4'(ErrDataCqid)),
          $sformatf("%s: ERR_FIRST reads 0x%08h", what, first));
    if (first[3:0] == 4'(ErrRspCqid))
      check(first_id == go_id, $sformatf("%s: ERR_FIRST_ID reads 0x%08h for the GO, expected 0x%08h",
                                         what, first_id, go_id));
    else
      check(first_id == half_id,
            $sformatf("%s: ERR_FIRST_ID reads 0x%08h for the half, expected 0x%08h", what,
                      first_id, half_id));
    reg_read(RegStatus, count);
    check(count[2], {what, ": STATUS.error is clear"});
    check(irq, {what, ": irq_o is low with the error interrupt enabled"});

    // clear one class, then the other
    reg_write(RegErrStatus, 32'h1 << ErrRspCqid);
    reg_expect(RegErrStatus, 32'h1 << ErrDataCqid, {what, ": ERR_STATUS with one class cleared"});
    reg_expect(RegErrFirst, first, {what, ": ERR_FIRST with one class left"});
    reg_write(RegErrStatus, 32'h1 << ErrDataCqid);
    reg_expect(RegErrStatus, 0, {what, ": ERR_STATUS after both classes were cleared"});
    reg_expect(RegErrFirst, 0, {what, ": ERR_FIRST after ERR_STATUS became clear"});
    reg_expect(RegErrFirstId, 0, {what, ": ERR_FIRST_ID after ERR_STATUS became clear"});
    reg_write(RegErrCount, 32'h0);
    reg_expect(RegErrCount, 0, {what, ": ERR_COUNT after a write"});
    reg_write(RegIrqStatus, 32'h1 << IrqErr);
    clocks(2);
    check(!irq, {what, ": irq_o stayed high after IRQ_STATUS was cleared"});
  endtask

  task automatic test_cover_err_two_classes();
    error_setup();
    for (int skew = -CoverErrSkew; skew <= CoverErrSkew; skew++) cover_err_pair(skew);
    traffic_after_error(CoverErrSet);
  endtask

  // ===========================================================================
  // Commit lines of one bank in use
  // ===========================================================================

  // Partial writes to one bank get GO and half 0, and a snoop parks on most
  // of them. The writes without a snoop get half 1 first, and `lead` cycles
  // later half 1 of every parked write arrives, two per cycle. The plain
  // writes then hold their commit lines while the parked ones take every
  // grant and ask for a line each cycle. With `late` set, the snoops park
  // before any half, and all halves 0 and then all halves 1 arrive in one
  // stream, so the fill writes of the first halves are still running when
  // the writes finish two per cycle.
  task automatic cover_commit_round(int round, int lines, int plain, int lead, int queued,
                                   bit late);
    longint      line[$];
    longint      idle[$];
    int          cqid[$];
    h2d_req_op_e op[$];
    longint      worst = 0;
    int          total = lines + plain;
    int          start_writes[NumPorts];
    int          done;
    string       what  = $sformatf("round %0d, %0d parked and %0d plain writes, %s", round,
                                   lines, plain,
                                   late ? "all halves late" : $sformatf("lead %0d", lead));

    for (int p = 0; p < NumPorts; p++) start_writes[p] = race_writes_done(p);
    for (int i = 0; i < total; i++) begin
      line.push_back(set_line(CoverCommitBank, CoverCommitSet0 + i, round));
      op.push_back(h2d_req_op_e'((i + round) % 3));
      u_host.hold(line[i], 1'b1);
      write(i % NumPorts, mk(i % 16, line[i] * LineBytes + 8 * (1 + i % 6), 0, 3), 1'b0);
    end
    for (int i = 0; i < total; i++) begin
      int c;
      wait_head(line[i], c);
      cqid.push_back(c);
      check(u_host.jobs[c].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, line[i]));
      u_host.script_grant(c, (i % 2) ? MesiM : MesiE);
      u_host.script_go(c);
    end
    clocks(40);
    if (!late) for (int i = 0; i < total; i++) u_host.script_half(cqid[i], 0);
    clocks(40);
    for (int i = plain; i < total; i++) u_host.script_snoop(line[i], op[i]);
    clocks(80);
    for (int i = plain; i < total; i++)
      check(!race_answered(line[i]),
            $sformatf("%s: snoop to line 0x%0h answered before its write finished", what,
                      line[i]));

    // the last halves, plain writes first
    if (late) begin
      for (int i = 0; i < total; i++) u_host.script_half(cqid[i], 0);
      clocks((total + 1) / 2);
      for (int i = 0; i < total; i++) u_host.script_half(cqid[i], 1);
    end else begin
      for (int i = 0; i < plain; i++) u_host.script_half(cqid[i], 1);
      clocks(lead);
      for (int i = plain; i < total; i++) u_host.script_half(cqid[i], 1);
    end
    for (int i = 0; i < queued; i++) begin
      idle.push_back(set_line(CoverCommitBank, CoverCommitSet0 + i, 32 + round));
      u_host.script_snoop(idle[i], SnpData);
    end
    for (int i = plain; i < total; i++) race_wait_snoop(line[i], what);
    for (int i = 0; i < queued; i++) begin
      longint wait_rsp;
      race_wait_snoop(idle[i], what);
      race_expect_rsp(idle[i], RspIHitI, {what, ": snoop to a line the device never held"});
      wait_rsp = u_host.snp_rsp_at[idle[i]] - u_host.snp_accept_at[idle[i]];
      check(wait_rsp <= CoverRspLimit,
            $sformatf("%s: snoop to line 0x%0h answered %0d cycles after acceptance, limit %0d",
                      what, idle[i], wait_rsp, CoverRspLimit));
    end
    for (int i = plain; i < total; i++) begin
      longint latency = wait_check_snoop(line[i], op[i], MesiM, 1'b1, what);
      if (latency > worst) worst = latency;
    end

    for (int i = 0; i < total; i++) u_host.hold(line[i], 1'b0);
    wait_idle();
    done = 0;
    for (int p = 0; p < NumPorts; p++) done += race_writes_done(p) - start_writes[p];
    check(done == total, $sformatf("%s: %0d writes completed, expected %0d", what, done, total));
    check(race_errors() == 0, $sformatf("%s: a write completed with SLVERR", what));
    for (int i = 0; i < plain; i++) sweep_expect_state(line[i], MesiM, what);
    for (int i = plain; i < total; i++) race_host_copy(line[i], what);
    for (int i = 0; i < total; i++) read((i + 1) % NumPorts, mk(i % 16, line[i] * LineBytes));
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a read after the writes returned SLVERR", what));
    $display("commit_full: %s, worst snoop %0d cycles after its last half", what, worst);
  endtask

  task automatic test_cover_commit_full();
    int lines  = 28;
    int plain  = 4;
    int queued = 0;
    int rounds = CoverCommitRounds;
    int step   = 1;
    int late_lines  = 20;
    int late_rounds = 3;
    void'($value$plusargs("COMMIT_LINES=%d", lines));
    void'($value$plusargs("COMMIT_PLAIN=%d", plain));
    void'($value$plusargs("COMMIT_QUEUED=%d", queued));
    void'($value$plusargs("COMMIT_ROUNDS=%d", rounds));
    void'($value$plusargs("COMMIT_STEP=%d", step));
    void'($value$plusargs("COMMIT_LATE_LINES=%d", late_lines));
    void'($value$plusargs("COMMIT_LATE_ROUNDS=%d", late_rounds));
    wait_init();
    all_ports_quiet();
    wait_worst        = 0;
    wait_worst_accept = 0;
    wait_worst_fwd    = 0;
    for (int r = 0; r < rounds; r++) cover_commit_round(r, lines, plain, r * step, queued, 1'b0);
    for (int r = 0; r < late_rounds; r++)
      cover_commit_round(rounds + r, late_lines, plain, 0, queued, 1'b1);
    $display("commit_full: worst %0d cycles after the last half awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
    reg_expect(RegErrStatus, 0, "error log after the writes");
  endtask

  // ===========================================================================
  // Commit lines held behind parked reads
  // ===========================================================================

  // most commit lines of the bank taken and loaded at once
  bit cover_line_watch;
  int cover_line_busy;
  int cover_line_loaded;

  always @(posedge clk) begin
    if (cover_line_watch) begin
      automatic int busy   = $countones(u_dut.g_bank[CoverCommitBank].u_trk.u_sched.cb_busy_q);
      automatic int loaded = $countones(u_dut.g_bank[CoverCommitBank].u_data.commit_full_q);
      if (busy > cover_line_busy) cover_line_busy = busy;
      if (loaded > cover_line_loaded) cover_line_loaded = loaded;
    end
  end

  // Reads and partial writes to one bank get GO and their first half, and a
  // snoop parks on every read and on most writes. The last halves of the
  // reads arrive two per cycle, faster than the bank completes them, so
  // parked reads stay queued ahead of the writes by age. The plain writes get
  // their GO and the parked writes their last halves behind the reads. The
  // writes load their commit lines one per cycle while the reads take every
  // grant, and the plain writes never complete while an urgent op is pending.
  task automatic cover_reads_round(int round, int reads, int parked, int plain, int gap,
                                   int plain_at);
    longint      rd_line[$];
    int          rd_cqid[$];
    h2d_req_op_e rd_op[$];
    longint      wr_line[$];
    int          wr_cqid[$];
    h2d_req_op_e wr_op[$];
    int          writes    = plain + parked;
    int          parked_at = (reads + 1) / 2 + gap;
    int          start_writes[NumPorts];
    int          start_reads;
    int          done;
    int          rd_next;
    int          wr_next;
    int          go_next;
    longint      worst = 0;
    string       what  = $sformatf("round %0d, %0d reads, %0d parked and %0d plain writes, %s",
                                   round, reads, parked, plain,
                                   $sformatf("gap %0d, plain GO at %0d", gap, plain_at));

    for (int p = 0; p < NumPorts; p++) start_writes[p] = race_writes_done(p);
    start_reads = ways_reads_done();

    // plain writes first in the list, then the parked ones
    for (int i = 0; i < writes; i++) begin
      wr_line.push_back(set_line(CoverCommitBank, CoverReadsWrSet + i, round));
      wr_op.push_back(h2d_req_op_e'((i + round) % 3));
      u_host.hold(wr_line[i], 1'b1);
      write(i % NumPorts, mk(i / NumPorts, wr_line[i] * LineBytes + 8 * (1 + i % 6), 0, 3),
            1'b0);
    end
    for (int k = 0; k < reads; k++) begin
      rd_line.push_back(set_line(CoverCommitBank, CoverReadsRdSet + k, round));
      rd_op.push_back(h2d_req_op_e'((k + round + 1) % 3));
      u_host.hold(rd_line[k], 1'b1);
      read(k % NumPorts, mk(k / NumPorts, rd_line[k] * LineBytes));
    end

    // GO and the first half, the plain writes both halves and no GO
    for (int i = 0; i < writes; i++) begin
      int c;
      wait_head(wr_line[i], c);
      wr_cqid.push_back(c);
      check(u_host.jobs[c].op == D2hRdOwn,
            $sformatf("%s: partial write to line 0x%0h did not send RdOwn", what, wr_line[i]));
      u_host.script_grant(c, (i % 2) ? MesiM : MesiE);
      u_host.script_half(c, 0);
      if (i < plain) u_host.script_half(c, 1);
      else u_host.script_go(c);
    end
    for (int k = 0; k < reads; k++) begin
      int c;
      wait_head(rd_line[k], c);
      rd_cqid.push_back(c);
      check(u_host.jobs[c].op == D2hRdShared,
            $sformatf("%s: read of line 0x%0h did not send RdShared", what, rd_line[k]));
      u_host.script_grant(c, MesiS);
      u_host.script_go(c);
      u_host.script_half(c, 1 - k % 2);
    end
    clocks(40);

    // snoops park on the reads and on the parked writes
    for (int k = 0; k < reads; k++) u_host.script_snoop(rd_line[k], rd_op[k]);
    for (int i = plain; i < writes; i++) u_host.script_snoop(wr_line[i], wr_op[i]);
    clocks(80);
    for (int k = 0; k < reads; k++)
      check(!race_answered(rd_line[k]),
            $sformatf("%s: snoop to line 0x%0h answered before its read finished", what,
                      rd_line[k]));
    for (int i = plain; i < writes; i++)
      check(!race_answered(wr_line[i]),
            $sformatf("%s: snoop to line 0x%0h answered before its write finished", what,
                      wr_line[i]));

    // The reads alternate their last half, so the two lanes fill different macros.
    cover_line_busy   = 0;
    cover_line_loaded = 0;
    cover_line_watch  = 1'b1;
    rd_next = 0;
    wr_next = plain;
    go_next = 0;
    for (int t = 0; rd_next < reads || wr_next < writes || go_next < plain; t++) begin
      for (int l = 0; l < NumDataLanes; l++) begin
        if (rd_next < reads) begin
          u_host.script_half(rd_cqid[rd_next], rd_next % 2);
          rd_next++;
        end else if (t >= parked_at && wr_next < writes) begin
          u_host.script_half(wr_cqid[wr_next], 1);
          wr_next++;
        end
      end
      if (t >= plain_at && go_next < plain) begin
        u_host.script_go(wr_cqid[go_next]);
        go_next++;
      end
      clocks(1);
    end

    for (int k = 0; k < reads; k++) race_wait_snoop(rd_line[k], what);
    for (int i = plain; i < writes; i++) race_wait_snoop(wr_line[i], what);
    cover_line_watch = 1'b0;
    for (int k = 0; k < reads; k++) begin
      longint latency = wait_check_snoop(rd_line[k], rd_op[k], MesiS, 1'b1, what);
      if (latency > worst) worst = latency;
    end
    for (int i = plain; i < writes; i++) begin
      longint latency = wait_check_snoop(wr_line[i], wr_op[i], MesiM, 1'b1, what);
      if (latency > worst) worst = latency;
    end

    // every access done, the written bytes visible
    for (int i = 0; i < writes; i++) u_host.hold(wr_line[i], 1'b0);
    for (int k = 0; k < reads; k++) u_host.hold(rd_line[k], 1'b0);
    wait_idle();
    done = 0;
    for (int p = 0; p < NumPorts; p++) done += race_writes_done(p) - start_writes[p];
    check(done == writes, $sformatf("%s: %0d writes completed, expected %0d", what, done,
                                    writes));
    check(ways_reads_done() - start_reads == reads,
          $sformatf("%s: %0d reads completed, expected %0d", what,
                    ways_reads_done() - start_reads, reads));
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", what));
    for (int i = 0; i < plain; i++) sweep_expect_state(wr_line[i], MesiM, what);
    for (int i = plain; i < writes; i++) race_host_copy(wr_line[i], what);
    for (int i = 0; i < writes; i++)
      read((i + 1) % NumPorts, mk(i / NumPorts, wr_line[i] * LineBytes));
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: a read after the writes returned SLVERR", what));
    $display("commit_reads: %s, %0d lines taken and %0d loaded at most, worst snoop %0d cycles",
             what, cover_line_busy, cover_line_loaded, worst);
  endtask

  task automatic test_cover_commit_reads();
    int plain  = CommitDepth / 4;
    int parked = CommitDepth - plain;
    int reads  = NumSnpSlots - parked;
    int rounds = CoverReadsRounds;
    int busy   = 0;
    int loaded = 0;
    void'($value$plusargs("COMMIT_READS=%d", reads));
    void'($value$plusargs("COMMIT_ROUNDS=%d", rounds));
    wait_init();
    all_ports_quiet();
    wait_worst        = 0;
    wait_worst_accept = 0;
    wait_worst_fwd    = 0;
    for (int r = 0; r < rounds; r++) begin
      cover_reads_round(r, reads, parked, plain, r % 4, r / 4);
      if (cover_line_busy > busy) busy = cover_line_busy;
      if (cover_line_loaded > loaded) loaded = cover_line_loaded;
    end
    $display("commit_reads: worst %0d cycles after the last half awaited (%s), limit %0d",
             wait_worst, wait_worst_what, WaitRspLimit);
    $display("commit_reads: at most %0d of %0d commit lines taken and %0d loaded", busy,
             CommitDepth, loaded);
    check(busy == CommitDepth && loaded == CommitDepth,
          "the writes never held every commit line of the bank at once");
    reg_expect(RegErrStatus, 0, "error log after the writes");
  endtask

  // ===========================================================================
  // Snoops on lines leaving for the victim buffer
  // ===========================================================================

  // Every bank fills one set with M lines, and a 17th write evicts one of
  // them while SnpCur goes to all 16, starting `delay` cycles after the
  // write. The victim is snooped in the cache or in its entry before the
  // WritePull, and both answer RspVFwdV with the line.
  task automatic cover_copy_round(int round, int delay);
    longint line[NumBanks][NumWays];
    longint fill[NumBanks];
    int     evicts[NumBanks];
    int     fwd;
    int     rsp;
    int     n;
    string  what = $sformatf("round %0d, snoops %0d cycles after the evicting writes", round,
                             delay);

    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumWays; k++) begin
        line[b][k] = set_line(b, CoverCopySet0 + round, k);
        write((b + k) % NumPorts, mk(k, line[b][k] * LineBytes), 1'b0);
      end
      fill[b] = set_line(b, CoverCopySet0 + round, NumWays);
    end
    wait_idle();
    for (int b = 0; b < NumBanks; b++) evicts[b] = 0;

    // evicting writes, then the snoops
    u_host.hold_pull = 1'b1;
    fwd = u_host.fwd_count;
    rsp = u_host.rsp_count;
    for (int b = 0; b < NumBanks; b++) write(b, mk(8, fill[b] * LineBytes), 1'b0);
    clocks(delay);
    for (int b = 0; b < NumBanks; b++)
      for (int k = 0; k < NumWays; k++) u_host.script_snoop(line[b][k], SnpCur);
    for (int b = 0; b < NumBanks; b++)
      for (int k = 0; k < NumWays; k++) race_wait_snoop(line[b][k], what);
    for (int b = 0; b < NumBanks; b++)
      for (int k = 0; k < NumWays; k++) race_expect_rsp(line[b][k], RspVFwdV, what);
    check(u_host.fwd_count - fwd == NumBanks * NumWays,
          $sformatf("%s: %0d data lines for %0d forwarding responses", what,
                    u_host.fwd_count - fwd, u_host.rsp_count - rsp));

    // one write-back per bank, pulled with every byte
    n = 0;
    while (race_victims_live() < NumBanks) begin
      clocks(1);
      if (++n > CoverWaitLimit) finish_test({what, ": an evicting write sent no eviction"});
    end
    u_host.hold_pull = 1'b0;
    wait_idle();
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumWays; k++) begin
        evicts[b] += u_host.count_op(line[b][k], D2hDirtyEvict);
        if (u_host.count_op(line[b][k], D2hDirtyEvict) > 0) begin
          check(own_pull_be.exists(line[b][k]) && own_pull_be[line[b][k]] == -1,
                $sformatf("%s: pull data of line 0x%0h without all 64 byte enables", what,
                          line[b][k]));
          race_host_copy(line[b][k], what);
        end
      end
      check(evicts[b] == 1, $sformatf("%s: bank %0d sent %0d DirtyEvicts", what, b, evicts[b]));
    end
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", what));
  endtask

  task automatic test_cover_victim_copy();
    wait_init();
    all_ports_quiet();
    u_host.bound_clear();
    for (int r = 0; r < CoverCopyRounds; r++) cover_copy_round(r, r);
    race_bound_report("victim_copy");
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB at the end");
    reg_expect(RegErrStatus, 0, "error log at the end");
  endtask

  // ===========================================================================
  // Snoop on the victim at each distance from its eviction
  // ===========================================================================

  // Fills one set per bank with M lines from one port in way order, so every
  // round picks the same way, and writes a 17th line into each.
  task automatic cover_sweep_fill(int set, output longint line[NumBanks][NumWays],
                                  output longint fill[NumBanks]);
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < NumWays; k++) begin
        line[b][k] = set_line(b, set, k);
        write(b, mk(k, line[b][k] * LineBytes), 1'b0);
      end
      fill[b] = set_line(b, set, NumWays);
    end
    wait_idle();
  endtask

  // the way each bank evicted, -1 when none or more than one
  function automatic int cover_sweep_victim(longint line[NumBanks][NumWays], int b);
    int way = -1;
    for (int k = 0; k < NumWays; k++) begin
      if (u_host.count_op(line[b][k], D2hDirtyEvict) > 0) begin
        if (way >= 0) return -1;
        way = k;
      end
    end
    return way;
  endfunction

  task automatic cover_sweep_evict(longint fill[NumBanks], string what);
    int n = 0;
    for (int b = 0; b < NumBanks; b++) write(b, mk(8, fill[b] * LineBytes), 1'b0);
    while (race_victims_live() < NumBanks) begin
      clocks(1);
      if (++n > CoverWaitLimit) finish_test({what, ": an evicting write sent no eviction"});
    end
  endtask

  // Each bank's SnpCur goes to the line that the probe round evicted, from
  // `delay` cycles before the evicting writes to `delay` cycles after them.
  // Whether it meets the line in the cache or in its entry, it is answered
  // RspVFwdV with the line, and the pull data keeps all 64 byte enables.
  task automatic cover_sweep_round(int set, int pick[NumBanks], int delay, inout int met);
    longint line[NumBanks][NumWays];
    longint fill[NumBanks];
    longint guess[NumBanks];
    int     way;
    int     n = 0;
    string  what = $sformatf("set %0d, snoop %0d cycles after the evicting write", set, delay);

    cover_sweep_fill(set, line, fill);
    for (int b = 0; b < NumBanks; b++) guess[b] = line[b][pick[b]];
    u_host.hold_pull = 1'b1;
    if (delay < 0) begin
      for (int b = 0; b < NumBanks; b++) u_host.script_snoop(guess[b], SnpCur);
      clocks(-delay);
      cover_sweep_evict(fill, what);
    end else begin
      fork
        cover_sweep_evict(fill, what);
        begin
          clocks(delay);
          for (int b = 0; b < NumBanks; b++) u_host.script_snoop(guess[b], SnpCur);
        end
      join
    end
    for (int b = 0; b < NumBanks; b++) begin
      race_wait_snoop(guess[b], what);
      race_expect_rsp(guess[b], RspVFwdV, what);
    end
    u_host.hold_pull = 1'b0;
    wait_idle();

    for (int b = 0; b < NumBanks; b++) begin
      way = cover_sweep_victim(line, b);
      check(way >= 0, $sformatf("%s: bank %0d did not evict exactly one line", what, b));
      if (way < 0) continue;
      if (way == pick[b]) met++;
      check(own_pull_be.exists(line[b][way]) && own_pull_be[line[b][way]] == -1,
            $sformatf("%s: pull data of line 0x%0h without all 64 byte enables", what,
                      line[b][way]));
      race_host_copy(line[b][way], what);
    end
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", what));
  endtask

  task automatic test_cover_victim_sweep();
    longint line[NumBanks][NumWays];
    longint fill[NumBanks];
    int     pick[NumBanks];
    int     met    = 0;
    int     rounds = 0;
    wait_init();
    all_ports_quiet();
    u_host.bound_clear();

    // probe round, no snoop
    cover_sweep_fill(CoverSweepSet0, line, fill);
    cover_sweep_evict(fill, "probe round");
    wait_idle();
    for (int b = 0; b < NumBanks; b++) begin
      pick[b] = cover_sweep_victim(line, b);
      if (pick[b] < 0) finish_test($sformatf("probe round: bank %0d did not evict one line", b));
    end

    for (int d = CoverSweepFirst; d <= CoverSweepLast; d++) begin
      cover_sweep_round(CoverSweepSet0 + 1 + rounds, pick, d, met);
      rounds++;
    end
    $display("victim_sweep: the snooped line was the victim in %0d of %0d cases", met,
             rounds * NumBanks);
    check(met > 0, "the snooped line was never the victim");
    race_bound_report("victim_sweep");
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB at the end");
    reg_expect(RegErrStatus, 0, "error log at the end");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("cover_flush_range_busy", test_cover_flush_range_busy())
  `HWD_TEST("cover_d2h_data_credit", test_cover_d2h_data_credit())
  `HWD_TEST("cover_err_two_classes", test_cover_err_two_classes())
  `HWD_TEST("cover_commit_full", test_cover_commit_full())
  `HWD_TEST("cover_commit_reads", test_cover_commit_reads())
  `HWD_TEST("cover_victim_copy", test_cover_victim_copy())
  `HWD_TEST("cover_victim_sweep", test_cover_victim_sweep())

  localparam string CoverTestNames = {
    " cover_flush_range_busy cover_d2h_data_credit cover_err_two_classes cover_commit_full",
    " cover_commit_reads cover_victim_copy cover_victim_sweep "
  };

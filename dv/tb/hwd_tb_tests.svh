// =============================================================================
// hwd_tb_tests.svh : top-level test programs
// =============================================================================

  // ===========================================================================
  // Reads
  // ===========================================================================

  task automatic test_read_miss_hit();
    longint line = set_line(1, 10, 0);
    longint other = set_line(2, 11, 0);
    all_ports_quiet();

    read_line(0, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "miss did not send exactly one RdShared");
    check(g_axi[0].u_axi.reads_done == 1 && !g_axi[0].u_axi.last_rd_err, "miss read failed");

    read_line(0, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "hit sent a D2H request");
    $display("read hit latency: %0d cycles from AR acceptance to the first R beat",
             g_axi[0].u_axi.last_rd_latency);
    check(g_axi[0].u_axi.last_rd_latency <= 8,
          $sformatf("read hit took %0d cycles, limit 8", g_axi[0].u_axi.last_rd_latency));

    // hit behind a pending miss to another line
    u_host.hold(other, 1'b1);
    read(0, mk(3, other * LineBytes));
    clocks(40);
    read(0, mk(4, line * LineBytes));
    clocks(40);
    check(g_axi[0].u_axi.reads_done == 3, "hit waited behind a miss to another line");
    check(g_axi[0].u_axi.last_rd_latency <= 8,
          $sformatf("hit behind a miss took %0d cycles", g_axi[0].u_axi.last_rd_latency));
    u_host.hold(other, 1'b0);
    wait_idle();
  endtask

  task automatic test_rdcurr();
    longint line = set_line(0, 3, 0);
    read_line(1, line, 4'b0000);
    read_line(1, line, 4'b0010);
    check(u_host.count_op(line, D2hRdCurr) == 2, "non-allocating reads did not send RdCurr");
    check(u_host.count_op(line, D2hRdShared) == 0, "non-allocating read sent RdShared");
    check(g_axi[1].u_axi.rd_errors == 0, "RdCurr read returned an error");
  endtask

  // ===========================================================================
  // Writes
  // ===========================================================================

  task automatic test_write_hit();
    longint line = set_line(2, 20, 0);
    write_line(0, line, 1'b1);
    check(u_host.count_op(line, D2hRdOwn) == 1, "partial write miss did not send RdOwn");
    write_line(0, line, 1'b1);
    write(1, mk(5, line * LineBytes + 8, 3, 2), 1'b1);
    wait_idle();
    check(u_host.count_op(line, D2hRdOwn) == 1, "write hit on M sent a D2H request");
    read_line(2, line);
    check(u_host.count_op(line, D2hRdShared) == 0, "read of an M line sent a D2H request");
    check(g_axi[0].u_axi.wr_errors + g_axi[1].u_axi.wr_errors == 0, "write returned SLVERR");
  endtask

  task automatic test_write_miss_partial();
    longint line_e = set_line(3, 30, 0);
    longint line_m = set_line(3, 31, 0);
    u_host.go_m_pct = 0;
    write_line(0, line_e, 1'b1);
    u_host.go_m_pct = 100;
    write(1, mk(6, line_m * LineBytes + 5, 6, 3), 1'b0);
    wait_idle();
    check(u_host.count_op(line_e, D2hRdOwn) == 1, "GO-E partial write did not send RdOwn");
    check(u_host.count_op(line_m, D2hRdOwn) == 1, "GO-M partial write did not send RdOwn");
    check(u_host.count_op(line_m, D2hRdOwnNoData) == 0, "partial write sent RdOwnNoData");
    read_line(2, line_e);
    read_line(3, line_m);
  endtask

  task automatic test_write_miss_full();
    longint line = set_line(1, 40, 0);
    longint wrap = set_line(0, 41, 0);
    write_line(0, line, 1'b0);
    write(1, mk(7, wrap * LineBytes + 32, 1, 5, AxiBurstWrap), 1'b0);
    wait_idle();
    check(u_host.count_op(line, D2hRdOwnNoData) == 1, "full write did not send RdOwnNoData");
    check(u_host.count_op(line, D2hRdOwn) == 0, "full write sent RdOwn");
    check(u_host.count_op(wrap, D2hRdOwnNoData) == 1, "full WRAP write did not send RdOwnNoData");
    read_line(2, line);
    read_line(3, wrap);
  endtask

  task automatic test_upgrade_s();
    longint line = set_line(2, 50, 0);
    read_line(0, line);
    write(1, mk(8, line * LineBytes + 17, 4, 0), 1'b0);
    wait_idle();
    check(u_host.count_op(line, D2hRdShared) == 1, "read did not send RdShared");
    check(u_host.count_op(line, D2hRdOwn) == 1, "write to an S line did not send RdOwn");
    read_line(2, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "read after the upgrade missed");
  endtask

  // ===========================================================================
  // Evictions
  // ===========================================================================

  task automatic test_evict_dirty();
    int dirty = 0;
    int clean = 0;
    for (int k = 0; k <= NumWays; k++) begin
      write(k % NumPorts, mk(k % 16, set_line(1, 77, k) * LineBytes), 1'b1);
      wait_idle();
    end
    for (int k = 0; k <= NumWays; k++) begin
      dirty += u_host.count_op(set_line(1, 77, k), D2hDirtyEvict);
      clean += u_host.count_op(set_line(1, 77, k), D2hCleanEvict);
    end
    check(dirty == 1, $sformatf("17 M lines in one set gave %0d DirtyEvicts", dirty));
    check(clean == 0, "an M victim left by CleanEvict");
    for (int k = 0; k <= NumWays; k++) read_line(k % NumPorts, set_line(1, 77, k));
  endtask

  task automatic test_evict_silent_s();
    int evicts = 0;
    int misses = 0;
    for (int k = 0; k <= NumWays + 2; k++) read_line(k % NumPorts, set_line(3, 99, k));
    for (int k = 0; k <= NumWays + 2; k++) read_line(k % NumPorts, set_line(3, 99, k));
    for (int k = 0; k <= NumWays + 2; k++) begin
      evicts += u_host.count_op(set_line(3, 99, k), D2hDirtyEvict);
      evicts += u_host.count_op(set_line(3, 99, k), D2hCleanEvict);
      misses += u_host.count_op(set_line(3, 99, k), D2hRdShared);
    end
    check(evicts == 0, $sformatf("S victims sent %0d evictions", evicts));
    check(misses > NumWays + 3, "19 lines in a 16-way set did not miss again");
  endtask

  // ===========================================================================
  // Snoops on each state and on victim entries
  // ===========================================================================

  function automatic d2h_rsp_op_e snoop_expect(h2d_req_op_e op, mesi_e state);
    case (op)
      SnpData: return (state == MesiI) ? RspIHitI : (state == MesiM) ? RspSFwdM : RspSHitSE;
      SnpInv:  return (state == MesiI) ? RspIHitI : (state == MesiM) ? RspIFwdM : RspIHitSE;
      default: return (state == MesiI) ? RspIHitI : (state == MesiM) ? RspVFwdV : RspVHitV;
    endcase
  endfunction

  function automatic d2h_rsp_op_e victim_expect(h2d_req_op_e op);
    return (op == SnpCur) ? RspVFwdV : RspIFwdM;
  endfunction

  task automatic snoop_and_check(longint line, h2d_req_op_e op, d2h_rsp_op_e expect_rsp,
                                 string what);
    int n = 0;
    u_host.script_snoop(line, op);
    while (!u_host.cpu_idle(line)) begin
      clocks(1);
      if (++n > 2000) finish_test($sformatf("%s: no snoop response", what));
    end
    check(u_host.rsp_last.exists(line) && u_host.rsp_last[line] == int'(expect_rsp),
          $sformatf("%s: %s got response %0d, expected %s", what, op.name(),
                    u_host.rsp_last.exists(line) ? u_host.rsp_last[line] : -1,
                    expect_rsp.name()));
  endtask

  // makes an M victim and returns its line and CQID with its WritePull held
  task automatic make_victim(int set, int base, output longint line, output int cqid);
    int n         = 0;
    bit hold_pull = u_host.hold_pull;
    bit hold_cmp  = u_host.hold_cmp;

    // In a small build the set can still hold lines of an earlier step, and
    // their evictions must finish before the caller's holds apply.
    u_host.hold_pull = 1'b0;
    u_host.hold_cmp  = 1'b0;
    for (int k = 0; k < NumWays; k++) begin
      write(k % NumPorts, mk(k % 16, set_line(0, set, base + k) * LineBytes), 1'b1);
      wait_idle();
    end

    u_host.hold_pull       = hold_pull;
    u_host.hold_cmp        = hold_cmp;
    u_host.evict_cqid_last = -1;
    write(NumWays % NumPorts, mk(NumWays % 16, set_line(0, set, base + NumWays) * LineBytes), 1'b1);
    while (u_host.evict_cqid_last < 0) begin
      clocks(1);
      if (++n > 5000) finish_test("no eviction after 17 writes to one set");
    end
    line = u_host.evict_line_last;
    cqid = u_host.evict_cqid_last;
    clocks(20);
  endtask

  task automatic snoop_suite(h2d_req_op_e op);
    longint line_i = set_line(2, 60 + int'(op), 0);
    longint line_s = set_line(2, 64 + int'(op), 0);
    longint line_m = set_line(2, 68 + int'(op), 0);
    longint victim;
    int     cqid;
    int     n;
    int     taken;

    // stable states
    snoop_and_check(line_i, op, snoop_expect(op, MesiI), "line I");
    read_line(0, line_s);
    snoop_and_check(line_s, op, snoop_expect(op, MesiS), "line S");
    read_line(1, line_s);
    check(u_host.count_op(line_s, D2hRdShared) == ((op == SnpInv) ? 2 : 1),
          "read after the snoop on S did not find the expected state");
    write_line(2, line_m, 1'b1);
    snoop_and_check(line_m, op, snoop_expect(op, MesiM), "line M");
    read_line(3, line_m);
    check(u_host.count_op(line_m, D2hRdShared) == ((op == SnpInv) ? 1 : 0),
          "read after the snoop on M did not find the expected state");

    // victim entry before its WritePull
    u_host.hold_pull = 1'b1;
    make_victim(100 + 2 * int'(op), 0, victim, cqid);
    snoop_and_check(victim, op, victim_expect(op), "victim before WritePull");
    taken = u_host.evict_be_zero;
    u_host.hold_pull = 1'b0;
    u_host.script_pull(cqid);
    wait_idle();
    check(u_host.evict_be_zero == taken + ((op == SnpCur) ? 0 : 1),
          "pull data byte enables do not show whether the snoop took the entry");
    read_line(0, victim);

    // victim entry after its WritePull, Cmp held
    u_host.hold_cmp = 1'b1;
    make_victim(101 + 2 * int'(op), 0, victim, cqid);
    n = 0;
    while (!u_host.jobs[cqid].data_seen) begin
      clocks(1);
      if (++n > 5000) finish_test("no pull data");
    end
    snoop_and_check(victim, op, RspIHitI, "victim after WritePull");
    u_host.hold_cmp = 1'b0;
    u_host.script_cmp(cqid);
    wait_idle();
    read_line(1, victim);
  endtask

  // ===========================================================================
  // Random coherence
  // ===========================================================================

  task automatic coherence(int bursts, int cpu_pct, int grant_min, int grant_max);
    longint pool[$];
    for (int k = 0; k < 32; k++) pool.push_back(set_line(k % NumBanks, 3 * k + 1, 0));
    for (int k = 0; k < 32; k++) pool.push_back(set_line(2, 200, k));
    u_host.cpu_pool          = pool;
    u_host.cpu_pct           = cpu_pct;
    u_host.grant_lat_min     = grant_min;
    u_host.grant_lat_max     = grant_max;
    u_host.go_order          = seed % 4;
    u_host.d2h_ret_pct       = 60;
    u_host.d2h_hold_until[0] = 3000;
    g_axi[0].u_axi.pool = pool;
    g_axi[1].u_axi.pool = pool;
    g_axi[2].u_axi.pool = pool;
    g_axi[3].u_axi.pool = pool;
    g_axi[0].u_axi.rand_bursts = bursts;
    g_axi[1].u_axi.rand_bursts = bursts;
    g_axi[2].u_axi.rand_bursts = bursts;
    g_axi[3].u_axi.rand_bursts = bursts;
    while (g_axi[0].u_axi.rand_bursts + g_axi[1].u_axi.rand_bursts +
           g_axi[2].u_axi.rand_bursts + g_axi[3].u_axi.rand_bursts > 0) clocks(100);
    u_host.cpu_pct = 0;
    wait_idle(200000);
    $display("coherence: %0d reads, %0d writes, %0d host accesses, %0d snoops",
             g_axi[0].u_axi.reads_done + g_axi[1].u_axi.reads_done +
             g_axi[2].u_axi.reads_done + g_axi[3].u_axi.reads_done,
             g_axi[0].u_axi.writes_done + g_axi[1].u_axi.writes_done +
             g_axi[2].u_axi.writes_done + g_axi[3].u_axi.writes_done,
             u_host.cpu_done, u_host.snp_sent_count);
    $display("worst snoop response %0d cycles, worst snoop data %0d cycles after the snoop",
             u_host.snp_rsp_worst, u_host.snp_data_worst);
    check(u_host.snp_sent_count > 0, "no snoop was sent");
  endtask


  // ===========================================================================
  // Races against trackers
  // ===========================================================================

  task automatic wait_head(longint line, output int cqid);
    int n = 0;
    while (u_host.head(line) < 0) begin
      clocks(1);
      if (++n > 5000) finish_test($sformatf("no request for line 0x%0h", line));
    end
    cqid = u_host.head(line);
  endtask

  // a snoop after an exclusive GO and before both halves parks until the write commits
  task automatic test_snoop_after_go();
    longint line = set_line(1, 130, 0);
    int     cqid;
    u_host.hold(line, 1'b1);
    write(0, mk(1, line * LineBytes + 4, 0, 3), 1'b0);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, "partial write did not send RdOwn");
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    clocks(10);
    u_host.script_snoop(line, SnpInv);
    clocks(60);
    check(!u_host.cpu_idle(line) && !u_host.cpu[line].rsp_seen,
          "snoop answered before the halves arrived");
    u_host.script_half(cqid, 1);
    clocks(5);
    u_host.script_half(cqid, 0);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(u_host.rsp_last.exists(line) && u_host.rsp_last[line] == int'(RspIFwdM),
          "parked SnpInv on a committed write did not answer RspIFwdM");
    read_line(1, line);
  endtask

  // the data-less ownership read for a full write against SnpData, before and after GO
  task automatic test_rdown_nodata_snpdata();
    longint line_a = set_line(3, 140, 0);
    longint line_b = set_line(3, 141, 0);
    int     cqid;

    u_host.hold(line_a, 1'b1);
    write(0, mk(1, line_a * LineBytes), 1'b0);
    wait_head(line_a, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwnNoData, "full write did not send RdOwnNoData");
    snoop_and_check(line_a, SnpData, RspIHitI, "SnpData before GO");
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    u_host.hold(line_a, 1'b0);
    wait_idle();
    read_line(1, line_a);

    u_host.hold(line_b, 1'b1);
    write(2, mk(1, line_b * LineBytes), 1'b0);
    wait_head(line_b, cqid);
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    clocks(1);
    u_host.script_snoop(line_b, SnpData);
    u_host.hold(line_b, 1'b0);
    wait_idle();
    check(u_host.rsp_last.exists(line_b) && u_host.rsp_last[line_b] == int'(RspSFwdM),
          "SnpData after GO of a full write did not answer RspSFwdM");
    read_line(3, line_b);
    check(u_host.count_op(line_b, D2hRdShared) == 0, "line left I after SnpData on M");
  endtask

  // ===========================================================================
  // Errors
  // ===========================================================================

  task automatic test_go_i();
    longint line_r = set_line(0, 150, 0);
    longint line_w = set_line(1, 151, 0);
    u_host.go_i_pct = 100;
    read_line(0, line_r);
    check(g_axi[0].u_axi.last_rd_err, "read completed by GO-I did not return SLVERR");
    write_line(1, line_w, 1'b1);
    check(g_axi[1].u_axi.last_wr_err, "write completed by GO-I did not return SLVERR");
    u_host.go_i_pct = 0;
    read_line(2, line_r);
    check(!g_axi[2].u_axi.last_rd_err, "read after GO-I failed");
    check(u_host.count_op(line_r, D2hRdShared) == 2, "GO-I installed the line");
    read_line(3, line_w);
  endtask

  task automatic test_err_rsp_cqid();
    logic [31:0] value;
    h2d_rsp_t    rsp;
    longint      line = set_line(2, 160, 0);
    int          n = 0;
    apb_read(RegStatus, value);
    while (!value[0]) begin
      apb_read(RegStatus, value);
      if (++n > 1000) finish_test("init never finished");
    end
    clocks(50);
    rsp = '0;
    rsp.opcode = H2dGo;
    rsp.state  = MesiS;
    rsp.cqid   = cqid_t'(5);
    u_host.inject_rsp_q.push_back(rsp);
    clocks(50);
    rsp.opcode = H2dWritePull;
    rsp.cqid   = cqid_t'(300);
    rsp.uqid   = uqid_t'(77);
    u_host.inject_rsp_q.push_back(rsp);
    clocks(100);
    apb_read(RegErrStatus, value);
    check(value[ErrRspCqid] && value[31:1] == '0,
          $sformatf("ERR_STATUS 0x%0h, expected only the response CQID bit", value));
    apb_read(RegErrCount, value);
    check(value == 2, $sformatf("ERR_COUNT %0d, expected 2", value));
    apb_read(RegErrFirst, value);
    check(value[31] && value[3:0] == ErrRspCqid, $sformatf("ERR_FIRST 0x%0h", value));
    apb_read(RegErrFirstId, value);
    check(value[8:0] == 5, $sformatf("ERR_FIRST_ID 0x%0h, expected CQID 5", value));
    check(u_host.h2d_cred[1] == H2dRspDepth, "credits of dropped responses were not returned");
    read_line(0, line);
    check(!g_axi[0].u_axi.last_rd_err, "read after the dropped messages failed");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // Each test runs from its own initial block, which keeps every generated
  // coroutine small enough to compile in reasonable time.
  `define HWD_TEST(name, call) \
    initial begin \
      wait (test_started); \
      if (test_name == name) begin \
        call; \
        wait_idle(); \
        finish_test(""); \
      end \
    end

  `HWD_TEST("read_miss_hit", test_read_miss_hit())
  `HWD_TEST("rdcurr", test_rdcurr())
  `HWD_TEST("write_hit", test_write_hit())
  `HWD_TEST("write_miss_partial", test_write_miss_partial())
  `HWD_TEST("write_miss_full", test_write_miss_full())
  `HWD_TEST("upgrade_s", test_upgrade_s())
  `HWD_TEST("evict_dirty", test_evict_dirty())
  `HWD_TEST("evict_silent_s", test_evict_silent_s())
  `HWD_TEST("snoop_data", snoop_suite(SnpData))
  `HWD_TEST("snoop_inv", snoop_suite(SnpInv))
  `HWD_TEST("snoop_cur", snoop_suite(SnpCur))
  `HWD_TEST("snoop_after_go", test_snoop_after_go())
  `HWD_TEST("rdown_nodata_snpdata", test_rdown_nodata_snpdata())
  `HWD_TEST("go_i", test_go_i())
  `HWD_TEST("err_rsp_cqid", test_err_rsp_cqid())
  `HWD_TEST("coh_random", coherence(250, 4, 4, 40))
  `HWD_TEST("coh_random_lat192", coherence(60, 2, 180, 200))

  localparam string TestNames = {
    " read_miss_hit rdcurr write_hit write_miss_partial write_miss_full upgrade_s",
    " evict_dirty evict_silent_s snoop_data snoop_inv snoop_cur snoop_after_go",
    " rdown_nodata_snpdata go_i err_rsp_cqid coh_random coh_random_lat192 "
  };

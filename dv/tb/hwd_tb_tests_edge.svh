// =============================================================================
// hwd_tb_tests_edge.svh : top-level test programs, victim resnoops, credits, blocked banks
// =============================================================================

  import "DPI-C" function int ref_victim_rsp(input longint line, input int op);
  import "DPI-C" function longint ref_victim_pull_be(input longint line);

  localparam int          EdgeVictimSet   = 96;
  localparam int          EdgeVictimGaps  = 2;
  localparam int          EdgeVictimGap[EdgeVictimGaps] = '{0, 40};
  localparam h2d_req_op_e EdgeSnoopOp[3]  = '{SnpData, SnpInv, SnpCur};
  localparam int          EdgeWaitLimit   = 5000;

  localparam int          EdgeChReq       = 0;
  localparam int          EdgeChRsp       = 1;
  localparam int          EdgeChLane      = 2;
  localparam int          EdgeEarlyUqid   = 4002;
  localparam int          EdgeCreditSet   = 110;

  localparam int          BlockBank       = 2;
  localparam int          BlockHitBank    = 1;
  localparam int          BlockPort       = 0;
  localparam int          BlockProbeId    = 15;
  localparam int          BlockHitLimit   = 8;
  localparam int          BlockArLimit    = 4;
  localparam int          BlockDeep       = 40;
  localparam int          BlockReadLines  = 64;
  localparam int          BlockServeLimit = 600;
  localparam int          BlockDrainLimit = 30000;

  // ===========================================================================
  // Port probe
  // ===========================================================================

  // Follows the bursts of one ID on one port: when each AR is first valid,
  // when it is taken and when its first R beat arrives, and the longest run
  // of cycles in which the port held off an AR of any ID.
  int     probe_port = -1;
  int     probe_id;
  longint probe_valid_at;
  longint probe_accept_at;
  longint probe_beat_at;
  bit     probe_seen;
  bit     probe_taken;
  bit     probe_served;
  longint probe_ar_held;
  longint probe_ar_held_worst;
  longint probe_ar_count;

  always @(posedge clk) begin
    if (probe_port >= 0) begin
      automatic int p = probe_port;
      if (axi_ar_valid[p] && !axi_ar_ready[p]) probe_ar_held++;
      else probe_ar_held = 0;
      if (probe_ar_held > probe_ar_held_worst) probe_ar_held_worst = probe_ar_held;
      if (axi_ar_valid[p] && axi_ar_ready[p]) probe_ar_count++;
      if (axi_ar_valid[p] && int'(axi_ar[p].id) == probe_id && !probe_taken) begin
        if (!probe_seen) probe_valid_at = cycle;
        probe_seen = 1'b1;
        if (axi_ar_ready[p]) begin
          probe_accept_at = cycle;
          probe_taken     = 1'b1;
        end
      end
      if (axi_r_valid[p] && axi_r_ready[p] && int'(axi_r[p].id) == probe_id && probe_taken &&
          !probe_served) begin
        probe_beat_at = cycle;
        probe_served  = 1'b1;
      end
    end
  end

  function automatic void probe_arm(int port, int id);
    probe_port   = port;
    probe_id     = id;
    probe_seen   = 1'b0;
    probe_taken  = 1'b0;
    probe_served = 1'b0;
  endfunction

  // ===========================================================================
  // Second snoop to a victim entry before its WritePull
  // ===========================================================================

  int edge_rows;
  int edge_rows_taken;

  function automatic bit edge_forwards(d2h_rsp_op_e rsp);
    return rsp inside {RspSFwdM, RspIFwdM, RspVFwdV};
  endfunction

  function automatic string edge_be_name(longint be);
    return (be == 0) ? "none" : (be == -1) ? "all 64" : $sformatf("0x%0h", be);
  endfunction

  // one snoop to a victim entry, with the response the model gives and, when
  // the response forwards, the line as the model has it
  task automatic edge_victim_snoop(longint victim, h2d_req_op_e op, string what,
                                   output d2h_rsp_op_e want);
    int expect_rsp = ref_victim_rsp(victim, int'(op));
    int fwd        = u_host.fwd_count;
    if (expect_rsp < 0) finish_test({what, ": the model holds no victim entry of the line"});
    want = d2h_rsp_op_e'(expect_rsp);
    u_host.snp_fwd_data.delete(victim);
    snoop_and_check(victim, op, want, what);
    check(u_host.fwd_count == fwd + (edge_forwards(want) ? 1 : 0),
          $sformatf("%s: %0d data lines forwarded with %s", what, u_host.fwd_count - fwd,
                    want.name()));
    if (edge_forwards(want) && u_host.snp_fwd_data.exists(victim))
      check(ref_check(victim, -1, u_host.snp_fwd_data[victim], cycle, cycle) == 0,
            {what, ": forwarded line is not the line as evicted"});
  endtask

  task automatic edge_wait_evict(int port, bit is_write, int done_before, string what);
    int n = 0;
    while (u_host.evict_cqid_last < 0 ||
           (is_write ? race_writes_done(port) : own_reads_done(port)) == done_before) begin
      clocks(1);
      if (++n > EdgeWaitLimit) finish_test({what, ": no eviction from the full set"});
    end
  endtask

  // One row: a miss into the full set evicts a line, two or three snoops
  // reach its entry, and then come the WritePull, the pull data and the Cmp.
  task automatic edge_victim_row(int bank, int set, mesi_e state, longint fill,
                                 h2d_req_op_e first, h2d_req_op_e second, int gap,
                                 bit third);
    longint      victim;
    longint      want_be;
    int          cqid;
    int          port     = bank;
    int          other    = (bank + 1) % NumPorts;
    bit          is_write = state == MesiM;
    int          start    = is_write ? race_writes_done(port) : own_reads_done(port);
    int          rdcurr;
    int          n        = 0;
    d2h_rsp_op_e rsp[3];
    string       what;
    string       row;

    // evict a line with its WritePull held
    u_host.hold_pull       = 1'b1;
    u_host.hold_cmp        = 1'b1;
    u_host.evict_cqid_last = -1;
    if (is_write) write(port, mk(2, fill * LineBytes), 1'b1);
    else read(port, mk(1, fill * LineBytes));
    edge_wait_evict(port, is_write, start, $sformatf("bank %0d", bank));
    victim = u_host.evict_line_last;
    cqid   = u_host.evict_cqid_last;
    row    = $sformatf("%s entry, %s then %s%s", (state == MesiM) ? "M" : "E", first.name(),
                       second.name(), third ? $sformatf(" then %s", first.name()) : "");
    what   = $sformatf("victim row %s, gap %0d, bank %0d", row, gap, bank);
    check(u_host.jobs[cqid].op == (is_write ? D2hDirtyEvict : D2hCleanEvict),
          $sformatf("%s: line left by %s", what, u_host.jobs[cqid].op.name()));
    check(victim != fill && int'(victim[BankW-1:0]) == bank,
          $sformatf("%s: evicted line 0x%0h", what, victim));
    reg_expect(RegOccSnpVb, occ_value(0, 1), {what, ": OCC_SNP_VB with the entry held"});

    // snoops before the WritePull
    edge_victim_snoop(victim, first, {what, ": first snoop"}, rsp[0]);
    clocks(gap);
    edge_victim_snoop(victim, second, {what, ": second snoop"}, rsp[1]);
    if (third) edge_victim_snoop(victim, first, {what, ": third snoop"}, rsp[2]);

    // WritePull and its data
    want_be = ref_victim_pull_be(victim);
    u_host.script_pull(cqid);
    while (!u_host.jobs[cqid].data_seen) begin
      clocks(1);
      if (++n > EdgeWaitLimit) finish_test({what, ": no pull data"});
    end
    clocks(2);
    check(own_pull_be.exists(victim) && own_pull_be[victim] == want_be,
          $sformatf("%s: pull data byte enables %s, expected %s", what,
                    own_pull_be.exists(victim) ? edge_be_name(own_pull_be[victim]) : "absent",
                    edge_be_name(want_be)));
    if (want_be == -1 && own_pull_data.exists(victim))
      check(ref_check(victim, -1, own_pull_data[victim], cycle, cycle) == 0,
            {what, ": pull data is not the line as evicted"});
    reg_expect(RegOccSnpVb, occ_value(0, 1), {what, ": OCC_SNP_VB between pull data and Cmp"});

    // the Cmp frees the entry
    u_host.script_cmp(cqid);
    n = 0;
    while (u_host.jobs.exists(cqid)) begin
      clocks(1);
      if (++n > EdgeWaitLimit) finish_test({what, ": Cmp not sent"});
    end
    u_host.hold_pull = 1'b0;
    u_host.hold_cmp  = 1'b0;
    clocks(10);
    reg_expect(RegOccSnpVb, 0, {what, ": OCC_SNP_VB after the Cmp"});
    reg_expect(RegErrStatus, 0, {what, ": error log"});
    check(own_pulls.exists(victim) && own_pulls[victim] == 1,
          $sformatf("%s: line pulled %0d times", what,
                    own_pulls.exists(victim) ? own_pulls[victim] : 0));
    race_host_copy(victim, what);

    // the line has left the cache, so a non-allocating read goes to the host
    rdcurr = u_host.count_op(victim, D2hRdCurr);
    race_read(other, victim, 4'b0000);
    check(u_host.count_op(victim, D2hRdCurr) == rdcurr + 1,
          {what, ": read after the Cmp did not send RdCurr"});
    race_check_equal(race_rd_line[other], u_host.mem_get(victim), {what, ": read after the Cmp"});

    $display("%s: %s, %s%s, pull data byte enables %s, Cmp freed the entry", what,
             rsp[0].name(), rsp[1].name(), third ? $sformatf(", %s", rsp[2].name()) : "",
             edge_be_name(want_be));
    edge_rows++;
    if (want_be == 0) edge_rows_taken++;
  endtask

  task automatic test_victim_resnoop();
    int rows[NumBanks][2];
    int total;
    own_setup(4'b1111);
    u_host.go_m_pct = 0;
    u_host.bound_clear();
    for (int bank = 0; bank < NumBanks; bank++) begin
      rows[bank][0] = 0;
      rows[bank][1] = 0;
    end

    // a full set of E lines and one of M lines in every bank
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int k = 0; k < NumWays; k++) begin
        read(k % NumPorts, mk(k, set_line(bank, EdgeVictimSet, k) * LineBytes));
        write(k % NumPorts, mk(k, set_line(bank, EdgeVictimSet + 1, k) * LineBytes), 1'b1);
      end
      wait_idle();
      for (int k = 0; k < NumWays; k++) begin
        sweep_expect_state(set_line(bank, EdgeVictimSet, k), MesiE, "E fill");
        sweep_expect_state(set_line(bank, EdgeVictimSet + 1, k), MesiM, "M fill");
      end
    end

    // every pair of snoops on every entry state, spread over the banks
    total = 0;
    for (int s = 0; s < 2; s++) begin
      automatic mesi_e state = (s == 0) ? MesiE : MesiM;
      for (int g = 0; g < EdgeVictimGaps; g++) begin
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 3; j++) begin
            automatic int     bank = total % NumBanks;
            automatic longint fill = set_line(bank, EdgeVictimSet + s, NumWays + rows[bank][s]);
            rows[bank][s]++;
            total++;
            edge_victim_row(bank, EdgeVictimSet + s, state, fill, EdgeSnoopOp[i],
                            EdgeSnoopOp[j], EdgeVictimGap[g], g == 1);
          end
        end
      end
    end
    $display("victim_resnoop: %0d rows, %0d with the line taken before the WritePull", edge_rows,
             edge_rows_taken);
    check(edge_rows == 2 * EdgeVictimGaps * 9, $sformatf("%0d rows run", edge_rows));
    check(race_errors() == 0, "an access returned an error response");
    race_bound_report("victim_resnoop");
  endtask

  // ===========================================================================
  // Messages one cycle ahead of their credit
  // ===========================================================================

  task automatic edge_wait_early(int channel, string what);
    int n = 0;
    while (u_host.early_armed[channel]) begin
      clocks(1);
      if (++n > EdgeWaitLimit) finish_test({what, ": no credit pulse came with no credit held"});
    end
    $display("%s: sent in cycle %0d, the cycle of the credit pulse that allows it", what,
             u_host.early_at[channel]);
  endtask

  // times at which the block samples each snoop, by line
  longint edge_snp_at[longint];

  always @(posedge clk) if (h2d_req_valid) edge_snp_at[longint'(h2d_req.addr)] = cycle;

  // The credit of the pulse is used by the next message, in the cycle after it.
  function automatic void edge_expect_next(longint line, int channel, string what);
    check(edge_snp_at.exists(line) && edge_snp_at[line] == u_host.early_at[channel] + 1,
          $sformatf("%s: sent in cycle %0d, expected %0d", what,
                    edge_snp_at.exists(line) ? edge_snp_at[line] : -1,
                    u_host.early_at[channel] + 1));
  endfunction

  // The first pulses of the credit return after initialization find the
  // host with no credit, so an armed message goes out with the first pulse.
  task automatic test_credit_early_req();
    longint line  = set_line(1, EdgeCreditSet, 0);
    longint legal = set_line(2, EdgeCreditSet, 0);
    u_host.inject_uqid[EdgeEarlyUqid]     = 0;
    u_host.inject_uqid[EdgeEarlyUqid + 1] = 0;
    u_host.early_req              = snoop_msg(SnpInv, line, EdgeEarlyUqid);
    u_host.early_armed[EdgeChReq] = 1'b1;
    u_host.script_snoop(legal, SnpCur);
    edge_wait_early(EdgeChReq, "snoop at the first H2D Request credit pulse");
    race_wait_snoop(legal, "snoop sent with the first credit");
    race_expect_rsp(legal, RspIHitI, "snoop sent with the first credit");
    edge_expect_next(legal, EdgeChReq, "snoop sent with the first credit");
    wait_init();
    clocks(50);
    reg_write(RegIrqEnable, 32'h1);
    error_expect(ErrReqCredit, 1, 0, EdgeEarlyUqid);
    traffic_after_error(EdgeCreditSet + 1);
    check(u_host.inject_uqid[EdgeEarlyUqid] == 0, "snoop one cycle ahead of its credit was answered");

    // every slot held, then the first slot to free
    spend_rsp_credits(EdgeCreditSet + 2);
    for (int k = 0; k < H2dReqDepth; k++)
      u_host.script_snoop(set_line(k % NumBanks, EdgeCreditSet + 3, k), SnpCur);
    begin
      int n = 0;
      while (u_host.h2d_cred[0] > 0) begin
        clocks(1);
        if (++n > EdgeWaitLimit) finish_test("host did not spend its H2D Request credits");
      end
    end
    clocks(40);
    reg_expect(RegOccSnpVb, occ_value(NumSnpSlots, 0), "OCC_SNP_VB with every slot held");
    u_host.early_req              = snoop_msg(SnpData, set_line(3, EdgeCreditSet + 4, 0),
                                              EdgeEarlyUqid + 1);
    u_host.early_armed[EdgeChReq] = 1'b1;
    u_host.script_snoop(legal, SnpData);
    u_host.d2h_hold_until[1] = 0;
    edge_wait_early(EdgeChReq, "snoop at the pulse of a freed slot");
    wait_idle();
    edge_expect_next(legal, EdgeChReq, "snoop sent with a freed slot's credit");
    clocks(100);
    check(u_host.inject_uqid[EdgeEarlyUqid + 1] == 0,
          "snoop one cycle ahead of a freed slot's credit was answered");
    error_expect(ErrReqCredit, 1, 0, EdgeEarlyUqid + 1);
    traffic_after_error(EdgeCreditSet + 5);
  endtask

  // A GO for a free tracker would be logged as ErrRspCqid if it were taken.
  task automatic test_credit_early_rsp();
    u_host.early_rsp              = rsp_msg(H2dGo, MesiS, 12, 12'h0e1);
    u_host.early_armed[EdgeChRsp] = 1'b1;
    edge_wait_early(EdgeChRsp, "GO at the first H2D Response credit pulse");
    wait_init();
    clocks(100);
    reg_write(RegIrqEnable, 32'h1);
    error_expect(ErrRspCredit, 1, 12, 12'h0e1);
    traffic_after_error(EdgeCreditSet + 6);
  endtask

  // A half for a free tracker would be logged as ErrDataCqid if it were taken.
  task automatic credit_early_lane(int lane);
    string what = $sformatf("half at the first credit pulse of H2D Data lane %0d", lane);
    u_host.early_data                      = half_msg(20 + lane, lane);
    u_host.early_armed[EdgeChLane + lane] = 1'b1;
    edge_wait_early(EdgeChLane + lane, what);
    wait_init();
    clocks(100);
    reg_write(RegIrqEnable, 32'h1);
    error_expect(ErrDataCredit, 1, 20 + lane, 0);
    traffic_after_error(EdgeCreditSet + 7 + lane);
  endtask

  task automatic test_credit_early_data();
    credit_early_lane(0);
    reset_block(5, 3);
    clocks(2);
    credit_early_lane(1);
  endtask

  // ===========================================================================
  // A blocked bank and the other banks of a port
  // ===========================================================================

  function automatic longint block_line(int index);
    return set_line(BlockBank, index % NumSets, 1 + index / NumSets);
  endfunction

  // Queues one read of `line` on the probe ID and reports its AR wait and its
  // first R beat after AR acceptance. A port that does not take the AR or
  // serve it within the limit is reported and left to finish later.
  task automatic block_probe(longint line, string what, output longint ar_wait,
                             output longint latency);
    int n = 0;
    probe_arm(BlockPort, BlockProbeId);
    read(BlockPort, mk(BlockProbeId, line * LineBytes));
    while (!probe_served && n < BlockServeLimit) begin
      clocks(1);
      n++;
    end
    ar_wait = probe_taken ? probe_accept_at - probe_valid_at : -1;
    latency = probe_served ? probe_beat_at - probe_accept_at : -1;
    if (!probe_taken) begin
      $display("%s: AR not taken within %0d cycles", what, BlockServeLimit);
      tb_error($sformatf("%s: the port held the AR of a read hit for %0d cycles", what,
                         BlockServeLimit));
      return;
    end
    $display("%s: AR taken %0d cycles after valid, first R beat %0d cycles after AR acceptance",
             what, ar_wait, latency);
    check(ar_wait == 0,
          $sformatf("%s: AR of a read hit waited %0d cycles with the AR queue empty", what,
                    ar_wait));
    check(probe_served && latency <= BlockHitLimit,
          $sformatf("%s: read hit took %0d cycles from AR acceptance, limit %0d", what, latency,
                    BlockHitLimit));
  endtask

  task automatic block_reads(int first, int count, string what);
    longint ar_before = probe_ar_count;
    int     n         = 0;
    for (int k = first; k < first + count; k++)
      read(BlockPort, mk(k % BlockProbeId, block_line(TrkPerBank + k) * LineBytes));
    while (probe_ar_count < ar_before + count) begin
      clocks(1);
      if (++n > 20 * count + 200) begin
        tb_error($sformatf("%s: port %0d took %0d of %0d ARs", what, BlockPort,
                           probe_ar_count - ar_before, count));
        return;
      end
    end
    clocks(50);
  endtask

  task automatic test_bank_block_port();
    longint hit   = set_line(BlockHitBank, 200, 0);
    longint other = set_line(3, 201, 0);
    longint ar_wait[4];
    longint latency[4];
    longint released;
    longint done_at;
    int     rd_before;
    int     wr_before;
    int     n;
    logic [31:0] value;
    wait_init();
    all_ports_quiet();
    read_line(BlockPort, hit);
    probe_port = BlockPort;

    // idle port
    block_probe(hit, "read hit, idle block", ar_wait[0], latency[0]);
    wait_idle();

    // every tracker of the bank held by the other ports
    for (int k = 0; k < TrkPerBank; k++) begin
      u_host.hold(block_line(k), 1'b1);
      read(1 + k % 3, mk(k % 16, block_line(k) * LineBytes));
    end
    wait_jobs(TrkPerBank, EdgeWaitLimit);
    clocks(50);
    reg_expect(RegOccTrk, TrkPerBank, "OCC_TRK with one bank's trackers held");
    for (int k = 0; k < BlockReadLines; k++) u_host.hold(block_line(TrkPerBank + k), 1'b1);

    // two refused reads, the bank's retry list not full
    rd_before = own_reads_done(BlockPort);
    block_reads(0, 2, "two refused reads");
    block_probe(hit, "read hit, two reads of the blocked bank waiting", ar_wait[1], latency[1]);

    // a deep backlog, and a write to another bank
    probe_ar_held_worst = 0;
    block_reads(2, BlockDeep - 2, "deep backlog");
    $display("port %0d AR held at most %0d cycles in a row while %0d reads of the blocked bank queued",
             BlockPort, probe_ar_held_worst, BlockDeep);
    check(probe_ar_held_worst <= BlockArLimit,
          $sformatf("port %0d held an AR for %0d cycles with read lines free", BlockPort,
                    probe_ar_held_worst));
    block_probe(hit, $sformatf("read hit, %0d reads of the blocked bank waiting", BlockDeep),
                ar_wait[2], latency[2]);
    wr_before = race_writes_done(BlockPort);
    write(BlockPort, mk(BlockProbeId - 1, other * LineBytes), 1'b1);
    n = 0;
    while (race_writes_done(BlockPort) == wr_before && n < BlockServeLimit) begin
      clocks(1);
      n++;
    end
    $display("write to bank 3 with %0d reads of the blocked bank waiting: B after %0d cycles",
             BlockDeep, n);
    check(race_writes_done(BlockPort) == wr_before + 1,
          $sformatf("write to another bank not completed within %0d cycles behind the backlog",
                    BlockServeLimit));

    // every read line but one held, then all of them
    block_reads(BlockDeep, BlockReadLines - 1 - BlockDeep, "backlog to the read line limit");
    block_probe(hit, $sformatf("read hit as line %0d of the port", BlockReadLines), ar_wait[3],
                latency[3]);
    block_reads(BlockReadLines - 1, 1, "last read line");
    probe_arm(BlockPort, BlockProbeId);
    read(BlockPort, mk(BlockProbeId, hit * LineBytes));
    clocks(100);
    check(probe_taken, "AR not taken with every read line held and the AR queue empty");

    // the bank's trackers released, and nothing else done
    released = cycle;
    for (int k = 0; k < TrkPerBank + BlockReadLines; k++) u_host.hold(block_line(k), 1'b0);
    n = 0;
    while (!(probe_served && all_idle())) begin
      clocks(1);
      if (++n > BlockDrainLimit) begin
        tb_error($sformatf("port %0d did not resume within %0d cycles of the release", BlockPort,
                           BlockDrainLimit));
        break;
      end
    end
    done_at = cycle;
    $display("after the release: held read hit served %0d cycles later, all traffic done %0d cycles later",
             probe_served ? probe_beat_at - released : -1, done_at - released);
    check(own_reads_done(BlockPort) == rd_before + BlockReadLines + 4,
          $sformatf("port %0d completed %0d reads, expected %0d", BlockPort,
                    own_reads_done(BlockPort) - rd_before, BlockReadLines + 4));
    check(race_errors() == 0, "an access returned an error response");
    reg_read(RegOccTrk, value);
    check(value == 0, $sformatf("OCC_TRK reads %0d after the release", value));
    $display("bank_block_port figures: AR wait %0d, %0d, %0d, %0d cycles; first R beat %0d, %0d, %0d, %0d cycles",
             ar_wait[0], ar_wait[1], ar_wait[2], ar_wait[3], latency[0], latency[1], latency[2],
             latency[3]);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("victim_resnoop", test_victim_resnoop())
  `HWD_TEST("credit_early_req", test_credit_early_req())
  `HWD_TEST("credit_early_rsp", test_credit_early_rsp())
  `HWD_TEST("credit_early_data", test_credit_early_data())
  `HWD_TEST("bank_block_port", test_bank_block_port())

  localparam string EdgeTestNames = {
    " victim_resnoop credit_early_req credit_early_rsp credit_early_data bank_block_port "
  };

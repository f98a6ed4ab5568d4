// =============================================================================
// hwd_tb_tests_ways.svh : top-level test programs, way choice and fill stalls
// =============================================================================

  localparam int WaysCases = 8;
  localparam int WaysSet0  = 180;

  // Ways and touch counts are for sixteen ways and wrap in a smaller set.
  localparam int WaysDropped[WaysCases] = '{0, 15, 7, 3, 12, 9, 1, 14};
  localparam int WaysTouches[WaysCases] = '{0, 3, 15, 8, 1, 12, 5, 10};

  localparam int StallBank     = 2;
  localparam int StallHitPorts = 3;
  localparam int StallMissPort = 3;
  localparam int StallHitSets  = 16;
  localparam int StallMissSet0 = 128;
  localparam int StallMisses   = 12;
  localparam int StallGoLead   = 20;
  localparam int StallWarmup   = 200;
  localparam real StallMinRate = 0.9;

  // The first R beat of a miss is due 17 cycles after its last half: 2 in the
  // H2D Data FIFO, 4 waiting for the macro and 2 more for the bubble taken at
  // A to reach the macros, 1 for the done pulse, 1 for the slice, 1 for the op
  // register, 3 for A, T1 and T2, and 2 for the done pulse to the port and the
  // R output register. The limit adds a margin of 3 cycles.
  localparam int StallLimit    = 20;

  // ===========================================================================
  // Port and channel monitor
  // ===========================================================================

  longint ways_req_count;
  longint ways_evict_count;
  longint ways_evict_line;
  longint stall_hit_beats;
  int     stall_cqid = -1;
  int     stall_id;
  longint stall_half_at[2];
  int     stall_half_lane[2];
  longint stall_rbeat_at;

  always @(posedge clk) begin
    if (d2h_req_valid) begin
      ways_req_count++;
      if (d2h_req.opcode inside {D2hCleanEvict, D2hDirtyEvict}) begin
        ways_evict_count++;
        ways_evict_line = longint'(d2h_req.addr);
      end
    end

    for (int p = 0; p < StallHitPorts; p++) begin
      if (axi_r_valid[p] && axi_r_ready[p]) stall_hit_beats++;
      if (axi_b_valid[p] && axi_b_ready[p]) stall_hit_beats += 2;
    end

    if (stall_cqid >= 0) begin
      for (int l = 0; l < NumDataLanes; l++)
        if (h2d_data_valid[l] && int'(h2d_data[l].cqid) == stall_cqid) begin
          stall_half_at[h2d_data[l].half]   = cycle;
          stall_half_lane[h2d_data[l].half] = l;
        end
      if (axi_r_valid[StallMissPort] && axi_r_ready[StallMissPort] &&
          int'(axi_r[StallMissPort].id) == stall_id && stall_rbeat_at < 0)
        stall_rbeat_at = cycle;
    end
  end

  // ===========================================================================
  // Victim choice with a free way
  // ===========================================================================

  function automatic int ways_read_errors();
    return g_axi[0].u_axi.rd_errors + g_axi[1].u_axi.rd_errors + g_axi[2].u_axi.rd_errors +
           g_axi[3].u_axi.rd_errors;
  endfunction

  function automatic int ways_reads_done();
    return g_axi[0].u_axi.reads_done + g_axi[1].u_axi.reads_done +
           g_axi[2].u_axi.reads_done + g_axi[3].u_axi.reads_done;
  endfunction

  // The dropped line is touched last, so the pLRU tree points away from its
  // way and a choice that skipped the free way would evict a live M line.
  task automatic ways_case(int index);
    int     bank    = index % NumBanks;
    int     set     = WaysSet0 + index;
    int     dropped = WaysDropped[index] % NumWays;
    longint line[NumWays];
    longint fresh   = set_line(bank, set, NumWays);
    int     order[$];
    longint requests;
    longint evicts;
    longint start;
    int     errors;
    int     done;
    string  what    = $sformatf("case %0d (bank %0d, set %0d)", index, bank, set);

    // sixteen M lines
    for (int k = 0; k < NumWays; k++) begin
      line[k] = set_line(bank, set, k);
      write(k % NumPorts, mk(k, line[k] * LineBytes), 1'b0);
    end
    wait_idle();
    for (int k = 0; k < NumWays; k++) begin
      check(u_host.count_op(line[k], D2hRdOwnNoData) == 1,
            $sformatf("%s: write of line 0x%0h did not send one RdOwnNoData", what, line[k]));
      check(ref_line_state(line[k]) == OwnStateM,
            $sformatf("%s: line 0x%0h is in model state %0d after its write, expected M", what,
                      line[k], ref_line_state(line[k])));
    end

    // touches, ending on the line to drop
    for (int k = 0; k < NumWays; k++) if (k != dropped) order.push_back(k);
    order.shuffle();
    while (order.size() > WaysTouches[index] % NumWays) void'(order.pop_back());
    order.push_back(dropped);
    requests = ways_req_count;
    foreach (order[i]) read_line(i % NumPorts, line[order[i]]);
    check(ways_req_count == requests,
          $sformatf("%s: %0d D2H requests during the touches of a full set", what,
                    ways_req_count - requests));
    $display("ways: %s, touches %p, way of line %0d dropped", what, order, dropped);

    // SnpInv takes the dropped line
    errors = ref_error_count();
    start  = cycle;
    snoop_and_check(line[dropped], SnpInv, snoop_expect(SnpInv, MesiM), what);
    check(u_host.snp_data_at.exists(line[dropped]) && u_host.snp_data_at[line[dropped]] > start,
          $sformatf("%s: RspIFwdM for line 0x%0h came without data", what, line[dropped]));
    check(ref_error_count() == errors,
          $sformatf("%s: forwarded line 0x%0h differs from the reference model", what,
                    line[dropped]));
    check(ref_line_state(line[dropped]) == OwnStateI,
          $sformatf("%s: line 0x%0h not I in the model after SnpInv", what, line[dropped]));

    // miss into the set
    requests = ways_req_count;
    evicts = ways_evict_count;
    write(index % NumPorts, mk(5, fresh * LineBytes), 1'b0);
    wait_idle();
    check(ways_evict_count == evicts,
          $sformatf("%s: miss with a free way evicted line 0x%0h", what, ways_evict_line));
    check(ways_req_count == requests + 1 && u_host.count_op(fresh, D2hRdOwnNoData) == 1,
          $sformatf("%s: miss sent %0d D2H requests, expected its RdOwnNoData alone", what,
                    ways_req_count - requests));

    // every live line of the set hits
    requests = ways_req_count;
    done   = ways_reads_done();
    for (int k = 0; k < NumWays; k++)
      if (k != dropped) read(k % NumPorts, mk(k, line[k] * LineBytes));
    read(index % NumPorts, mk(NumWays - 1 - dropped, fresh * LineBytes));
    wait_idle();
    check(ways_reads_done() == done + NumWays,
          $sformatf("%s: %0d of %0d reads back completed", what, ways_reads_done() - done,
                    NumWays));
    check(ways_req_count == requests,
          $sformatf("%s: reading back the set sent %0d D2H requests", what,
                    ways_req_count - requests));
    for (int k = 0; k < NumWays; k++)
      if (k != dropped && u_host.count_op(line[k], D2hRdShared) != 0)
        tb_error($sformatf("%s: line 0x%0h missed on reading back", what, line[k]));
  endtask

  task automatic test_ways_free_first();
    wait_init();
    all_ports_quiet();
    for (int c = 0; c < WaysCases; c++) ways_case(c);
    check(ways_read_errors() == 0, "a read returned SLVERR");
    $display("ways: %0d cases, no eviction with a free way", WaysCases);
  endtask

  // ===========================================================================
  // Fill halves under a stream of hits
  // ===========================================================================

  bit                      stall_hits_on;
  int                      stall_step[StallHitPorts];
  logic [NumDataLanes-1:0] stall_lanes_seen;

  // way-0 lines of the bank, sixteen sets per hit port
  function automatic longint stall_hit_line(int port, int index);
    return set_line(StallBank, port * StallHitSets + index, 0);
  endfunction

  function automatic int stall_queued(int port, bit write);
    case (port)
      0:       return write ? g_axi[0].u_axi.aw_q.size() : g_axi[0].u_axi.ar_q.size();
      1:       return write ? g_axi[1].u_axi.aw_q.size() : g_axi[1].u_axi.ar_q.size();
      default: return write ? g_axi[2].u_axi.aw_q.size() : g_axi[2].u_axi.ar_q.size();
    endcase
  endfunction

  // Each hit port reads the even lines of its sets and writes whole odd
  // lines. Reads alone leave gaps, because a port holds only two landing
  // credits in a bank, and whole-line write hits to M lines fill them.
  task automatic stall_feed();
    while (stall_hits_on) begin
      for (int p = 0; p < StallHitPorts; p++) begin
        int step = stall_step[p];
        if (stall_queued(p, 1'b0) < 2)
          read(p, mk(step % 16, stall_hit_line(p, (2 * step) % StallHitSets) * LineBytes));
        if (stall_queued(p, 1'b1) < 2)
          write(p, mk(step % 16, stall_hit_line(p, (2 * step + 1) % StallHitSets) * LineBytes),
                1'b0);
        stall_step[p]++;
      end
      clocks(1);
    end
  endtask

  // Sends the halves of a read miss in the given order and returns the
  // cycles from the later half to the first R beat, and the hit lines
  // returned per cycle in between.
  task automatic stall_miss(int index, int order, output longint latency, output real rate);
    longint line = set_line(StallBank, StallMissSet0 + index, 0);
    int     cqid;
    int     n    = 0;
    int     last;
    longint beats;
    string  what = $sformatf("miss %0d (line 0x%0h)", index, line);

    u_host.hold(line, 1'b1);
    stall_id        = index % 16;
    stall_rbeat_at  = -1;
    stall_half_at   = '{-1, -1};
    stall_half_lane = '{-1, -1};
    read(StallMissPort, mk(stall_id, line * LineBytes));
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdShared, $sformatf("%s did not send RdShared", what));
    stall_cqid = cqid;
    u_host.script_grant(cqid, MesiS);
    u_host.script_go(cqid);
    clocks(StallGoLead);

    // halves together, or apart by 1 to 6 cycles in either order
    case (order % 3)
      0: begin
        u_host.script_half(cqid, 0);
        u_host.script_half(cqid, 1);
      end
      1: begin
        u_host.script_half(cqid, 0);
        clocks(1 + index % 6);
        u_host.script_half(cqid, 1);
      end
      default: begin
        u_host.script_half(cqid, 1);
        clocks(1 + index % 6);
        u_host.script_half(cqid, 0);
      end
    endcase
    while (stall_half_at[0] < 0 || stall_half_at[1] < 0) begin
      clocks(1);
      if (++n > 200) finish_test($sformatf("%s: halves did not reach the block", what));
    end
    beats = stall_hit_beats;

    while (stall_rbeat_at < 0) begin
      clocks(1);
      if (++n > 5000) finish_test($sformatf("%s: no R beat", what));
    end
    last    = (stall_half_at[1] >= stall_half_at[0]) ? 1 : 0;
    latency = stall_rbeat_at - stall_half_at[last];
    rate    = (latency > 0) ? real'(stall_hit_beats - beats) / 2.0 / real'(latency) : 0.0;
    stall_cqid = -1;
    u_host.hold(line, 1'b0);

    $display("stall: %s, half %0d last on lane %0d%s, first R beat %0d cycles later, %s", what,
             last, stall_half_lane[last],
             (stall_half_at[0] == stall_half_at[1]) ? " with the other half" : "", latency,
             $sformatf("%.2f hit lines per cycle", rate));
    check(latency <= StallLimit,
          $sformatf("%s: first R beat %0d cycles after the last half, limit %0d", what, latency,
                    StallLimit));
    if (stall_half_at[0] == stall_half_at[1]) stall_lanes_seen = 2'b11;
    else stall_lanes_seen[stall_half_lane[last]] = 1'b1;
  endtask


  task automatic test_fill_stall_hits();
    longint latency;
    longint worst    = 0;
    real    rate;
    real    rate_min = 2.0;
    real    warm_rate;
    longint warm;
    int     n        = 0;

    wait_init();
    all_ports_quiet();
    stall_lanes_seen = '0;
    for (int p = 0; p < StallHitPorts; p++)
      for (int i = 0; i < StallHitSets; i++) write(p, mk(i, stall_hit_line(p, i) * LineBytes), 1'b0);
    wait_idle();

    // idle figure
    stall_miss(0, 0, latency, rate);
    $display("stall: idle miss, first R beat %0d cycles after the last half", latency);
    stall_lanes_seen = '0;

    stall_hits_on = 1'b1;
    fork
      stall_feed();
    join_none
    clocks(StallWarmup);
    warm = stall_hit_beats;
    clocks(StallWarmup);
    warm_rate = real'(stall_hit_beats - warm) / 2.0 / real'(StallWarmup);
    $display("stall: %.2f hit lines per cycle with no fill waiting", warm_rate);
    check(warm_rate >= StallMinRate,
          $sformatf("hits ran at %.2f lines per cycle, below the %.2f the test needs",
                    warm_rate, StallMinRate));
    for (int m = 1; m <= StallMisses; m++) begin
      stall_miss(m, m, latency, rate);
      if (latency > worst) worst = latency;
      if (rate < rate_min) rate_min = rate;
      while (!g_axi[StallMissPort].u_axi.idle()) begin
        clocks(1);
        if (++n > 20000) finish_test("miss port did not drain");
      end
      clocks(10);
    end
    stall_hits_on = 1'b0;
    wait_idle();

    $display("stall: worst first R beat %0d cycles after the last half under hits, limit %0d",
             worst, StallLimit);
    $display("stall: at least %.2f hit lines per cycle while a fill waited", rate_min);
    check(stall_lanes_seen == '1,
          $sformatf("last halves came on lanes 0b%02b only, both lanes needed", stall_lanes_seen));
    check(ways_read_errors() == 0, "a read returned SLVERR");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("ways_free_first", test_ways_free_first())
  `HWD_TEST("fill_stall_hits", test_fill_stall_hits())

  localparam string WaysTestNames = " ways_free_first fill_stall_hits ";

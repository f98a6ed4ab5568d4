// =============================================================================
// hwd_tb_tests_race.svh : top-level test programs, races and snoop bound
// =============================================================================

  localparam int RaceSnpBound     = 40;
  localparam int RaceFwdBound     = 8;
  localparam int RaceRoundLines   = 12;
  localparam int RaceParkLines    = 8;
  localparam int RaceReplayDelays = 3;

  // ===========================================================================
  // Read capture
  // ===========================================================================

  // Beats are placed by count, so a capture is only meaningful for one
  // aligned two-beat read at a time on the port.
  line_t race_rd_line[NumPorts];
  int    race_rd_beats[NumPorts];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_r_valid[p] && axi_r_ready[p]) begin
        race_rd_line[p][HalfW*(race_rd_beats[p]%2)+:HalfW] = axi_r[p].data;
        race_rd_beats[p]++;
      end
    end
  end

  task automatic race_read(int port, longint line, logic [3:0] cache = 4'b1111);
    race_rd_beats[port] = 0;
    read_line(port, line, cache);
  endtask

  // ===========================================================================
  // Writes with known data
  // ===========================================================================

  function automatic void race_merge_beat(burst_t b, int beat, logic [AxiDataW-1:0] data,
                                          logic [AxiStrbW-1:0] strb, inout line_t value,
                                          inout longint mask);
    longint beat_mask = beat_line_mask(b, beat, strb);
    line_t  beat_data = beat_line_data(b, beat, data);
    for (int i = 0; i < LineBytes; i++) begin
      if (beat_mask[i]) value[8*i+:8] = beat_data[8*i+:8];
    end
    mask |= beat_mask;
  endfunction

  `define RACE_PEEK(P) \
    begin \
      n = g_axi[P].u_axi.aw_q.size(); \
      b = g_axi[P].u_axi.aw_q[n-1].b; \
      for (int i = 0; i <= b.len; i++) \
        race_merge_beat(b, i, g_axi[P].u_axi.aw_q[n-1].beats[i].data, \
                        g_axi[P].u_axi.aw_q[n-1].beats[i].strb, value, mask); \
    end

  // queues a one-line write and applies its bytes to value
  function automatic void race_write(int port, int id, longint addr, int len, int size,
                                     bit partial, inout line_t value, inout longint mask);
    burst_t b;
    int     n;
    write(port, mk(id, addr, len, size), partial);
    case (port)
      0:       `RACE_PEEK(0)
      1:       `RACE_PEEK(1)
      2:       `RACE_PEEK(2)
      default: `RACE_PEEK(3)
    endcase
  endfunction

  `undef RACE_PEEK

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void race_check_equal(line_t got, line_t want, string what);
    for (int i = 0; i < LineBytes; i++) begin
      if (got[8*i+:8] !== want[8*i+:8]) begin
        tb_error($sformatf("%s: byte %0d is 0x%0h, expected 0x%0h", what, i, got[8*i+:8],
                           want[8*i+:8]));
        return;
      end
    end
  endfunction

  // The host copy must be the latest value once every write to the line is done.
  function automatic void race_host_copy(longint line, string what);
    line_t value = u_host.mem_get(line);
    if (ref_check(line, -1, value, cycle, cycle) != 0)
      tb_error($sformatf("%s: host copy of line 0x%0h is not the latest value", what, line));
  endfunction

  task automatic race_wait_snoop(longint line, string what, int limit = 3000);
    int n = 0;
    while (!u_host.cpu_idle(line)) begin
      clocks(1);
      if (++n > limit) finish_test($sformatf("%s: snoop to line 0x%0h not answered", what, line));
    end
  endtask

  function automatic void race_expect_rsp(longint line, d2h_rsp_op_e want, string what);
    int got = u_host.rsp_last.exists(line) ? u_host.rsp_last[line] : -1;
    if (got != int'(want))
      tb_error($sformatf("%s: line 0x%0h got response %0d, expected %s", what, line, got,
                         want.name()));
  endfunction

  function automatic bit race_answered(longint line);
    return !u_host.cpu_idle(line) && u_host.cpu[line].rsp_seen;
  endfunction

  function automatic void race_bound_report(string what);
    $display("%s: %0d responses, %0d of them timed from a GO or half after the snoop",
             what, u_host.bound_count, u_host.bound_waited);
    $display("%s: worst response %0d cycles from its budget start (line 0x%0h)", what,
             u_host.bound_worst, u_host.bound_worst_line);
    $display("%s: worst response %0d cycles from acceptance", what, u_host.bound_worst_accept);
    $display("%s: worst forwarded data %0d cycles after its response, %0d data lines", what,
             u_host.fwd_worst, u_host.fwd_count);
    check(u_host.bound_count > 0, $sformatf("%s: no snoop response was measured", what));
    check(u_host.fwd_count > 0, $sformatf("%s: no forwarded data was measured", what));
    check(u_host.bound_worst <= RaceSnpBound,
          $sformatf("%s: snoop response after %0d cycles, bound %0d", what, u_host.bound_worst,
                    RaceSnpBound));
    check(u_host.fwd_worst <= RaceFwdBound,
          $sformatf("%s: forwarded data %0d cycles after its response, bound %0d", what,
                    u_host.fwd_worst, RaceFwdBound));
  endfunction

  function automatic int race_requests(longint line);
    return u_host.count_op(line, D2hRdCurr) + u_host.count_op(line, D2hRdShared) +
           u_host.count_op(line, D2hRdOwn) + u_host.count_op(line, D2hRdOwnNoData);
  endfunction

  function automatic int race_evictions(longint line);
    return u_host.count_op(line, D2hCleanEvict) + u_host.count_op(line, D2hDirtyEvict);
  endfunction

  function automatic int race_victims_live();
    int n = 0;
    foreach (u_host.jobs[c])
      if (u_host.jobs[c].op inside {D2hCleanEvict, D2hDirtyEvict}) n++;
    return n;
  endfunction

  function automatic int race_writes_done(int port);
    case (port)
      0:       return g_axi[0].u_axi.writes_done;
      1:       return g_axi[1].u_axi.writes_done;
      2:       return g_axi[2].u_axi.writes_done;
      default: return g_axi[3].u_axi.writes_done;
    endcase
  endfunction

  function automatic int race_errors();
    return g_axi[0].u_axi.rd_errors + g_axi[1].u_axi.rd_errors + g_axi[2].u_axi.rd_errors +
           g_axi[3].u_axi.rd_errors + g_axi[0].u_axi.wr_errors + g_axi[1].u_axi.wr_errors +
           g_axi[2].u_axi.wr_errors + g_axi[3].u_axi.wr_errors;
  endfunction

  task automatic race_wait_writes(int port, int count, int limit = 5000);
    int n = 0;
    while (race_writes_done(port) < count) begin
      clocks(1);
      if (++n > limit) finish_test($sformatf("port %0d: write B did not arrive", port));
    end
  endtask

  task automatic race_wait_jobs(int count, int limit = 5000);
    int n = 0;
    while (u_host.jobs.size() < count) begin
      clocks(1);
      if (++n > limit)
        finish_test($sformatf("%0d device requests seen, expected %0d", u_host.jobs.size(),
                              count));
    end
  endtask

  function automatic d2h_rsp_op_e race_fwd_rsp(h2d_req_op_e op);
    return (op == SnpData) ? RspSFwdM : (op == SnpInv) ? RspIFwdM : RspVFwdV;
  endfunction

  // ===========================================================================
  // Snoop after an exclusive GO, before the halves
  // ===========================================================================

  // order 0 and 1 send one half before the snoop, 2 and 3 send both after it
  task automatic race_park_case(h2d_req_op_e op, int order, int set);
    longint line  = set_line(1, set, 0);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    int     cqid;
    string  what  = $sformatf("%s with half order %0d", op.name(), order);

    u_host.hold(line, 1'b1);
    race_write(0, order, line * LineBytes + 8, 0, 3, 1'b0, value, mask);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, {what, ": partial write did not send RdOwn"});
    u_host.script_grant(cqid, (order % 2 == 0) ? MesiE : MesiM);
    u_host.script_go(cqid);
    clocks(6);
    if (order < 2) begin
      u_host.script_half(cqid, order);
      clocks(4);
    end
    u_host.script_snoop(line, op);
    clocks(40);
    check(!u_host.cpu_idle(line) && !u_host.cpu[line].rsp_seen,
          {what, ": snoop answered before the last half"});

    case (order)
      0: u_host.script_half(cqid, 1);
      1: u_host.script_half(cqid, 0);
      2: begin
        u_host.script_half(cqid, 1);
        clocks(3);
        u_host.script_half(cqid, 0);
      end
      default: begin
        u_host.script_half(cqid, 0);
        clocks(3);
        u_host.script_half(cqid, 1);
      end
    endcase
    race_wait_snoop(line, what);
    race_expect_rsp(line, race_fwd_rsp(op), what);
    check(u_host.snp_rsp_at[line] > u_host.line_msg_at[line],
          {what, ": response came before the last half"});
    u_host.hold(line, 1'b0);
    wait_idle();
    race_check_equal(u_host.mem_get(line), value, {what, ": forwarded line"});
    race_host_copy(line, what);

    // state left behind
    race_read(2, line);
    race_check_equal(race_rd_line[2], value, {what, ": read after the snoop"});
    check(u_host.count_op(line, D2hRdShared) == ((op == SnpInv) ? 1 : 0),
          {what, ": read after the snoop did not find the installed state"});
    if (op == SnpData) snoop_and_check(line, SnpInv, RspIHitSE, {what, ": line left in S"});
    if (op == SnpCur) snoop_and_check(line, SnpInv, RspIFwdM, {what, ": line left in M"});
  endtask

  task automatic test_race_park_go();
    all_ports_quiet();
    for (int op = 0; op < 3; op++)
      for (int order = 0; order < 4; order++)
        race_park_case(h2d_req_op_e'(op), order, 40 + 4 * op + order);
    race_bound_report("park_go");
  endtask

  // ===========================================================================
  // Snoops on a victim entry around its WritePull
  // ===========================================================================

  task automatic race_victim_case(h2d_req_op_e op, int set);
    longint victim;
    int     cqid;
    int     taken;
    int     n;
    string  what = op.name();

    // before the WritePull, the snoop takes the entry
    u_host.hold_pull = 1'b1;
    make_victim(set, 0, victim, cqid);
    snoop_and_check(victim, op, victim_expect(op), {what, " on a victim before WritePull"});
    taken = u_host.evict_be_zero;
    u_host.script_pull(cqid);
    n = 0;
    while (u_host.jobs.exists(cqid)) begin
      clocks(1);
      if (++n > 5000) finish_test({what, ": eviction did not complete"});
    end
    check(u_host.evict_be_zero == taken + ((op == SnpCur) ? 0 : 1),
          {what, ": pull data byte enables do not show whether the snoop took the entry"});
    race_host_copy(victim, what);
    u_host.hold_pull = 1'b0;
    race_read(1, victim);
    check(u_host.count_op(victim, D2hRdShared) == 1, {what, ": read of a taken victim hit"});
    race_check_equal(race_rd_line[1], u_host.mem_get(victim), {what, ": read of a taken victim"});

    // after the WritePull, before and after its data
    u_host.hold_pull = 1'b1;
    u_host.hold_cmp  = 1'b1;
    make_victim(set + 1, 0, victim, cqid);
    taken = u_host.evict_be_zero;
    u_host.script_pull(cqid);
    n = 0;
    while (!u_host.jobs[cqid].pull_sent) begin
      clocks(1);
      if (++n > 5000) finish_test({what, ": WritePull not sent"});
    end
    snoop_and_check(victim, op, RspIHitI, {what, " right after WritePull"});
    snoop_and_check(victim, op, RspIHitI, {what, " after the pull data"});
    u_host.hold_cmp  = 1'b0;
    u_host.hold_pull = 1'b0;
    u_host.script_cmp(cqid);
    wait_idle();
    check(u_host.evict_be_zero == taken,
          {what, ": pull data lost its byte enables to a snoop after the WritePull"});
    race_host_copy(victim, what);
  endtask

  task automatic test_race_victim_snoop();
    all_ports_quiet();
    race_victim_case(SnpInv, 60);
    race_victim_case(SnpData, 62);
    race_victim_case(SnpCur, 64);
    race_bound_report("victim_snoop");
  endtask

  // ===========================================================================
  // GO before, between and after the halves
  // ===========================================================================

  task automatic race_go_halves_round(int round);
    localparam int Count = RaceRoundLines;
    longint line[Count];
    int     cqid[Count];
    bit     is_write[Count];

    for (int k = 0; k < Count; k++) begin
      line[k]     = set_line(k % NumBanks, 60 + Count * round + k, 0);
      is_write[k] = (k % 3) == round;
      u_host.hold(line[k], 1'b1);
      if (is_write[k]) write(k % NumPorts, mk(k, line[k] * LineBytes + 16, 0, 4), 1'b0);
      else read(k % NumPorts, mk(k, line[k] * LineBytes));
    end
    for (int k = 0; k < Count; k++) begin
      wait_head(line[k], cqid[k]);
      u_host.script_grant(cqid[k], is_write[k] ? MesiM : MesiS);
    end

    // step s performs action s of the tracker's sequence
    for (int step = 0; step < 3; step++) begin
      for (int k = 0; k < Count; k++) begin
        int mode  = (k + round) % 3;
        int first = ((k / 3) + round) % 2;
        int halves_before = (step < mode) ? step : step - 1;
        if (step == mode) u_host.script_go(cqid[k]);
        else if (halves_before == 0) u_host.script_half(cqid[k], first);
        else u_host.script_half(cqid[k], 1 - first);
      end
      clocks(6);
    end
    for (int k = 0; k < Count; k++) u_host.hold(line[k], 1'b0);
    wait_idle();
    check(race_errors() == 0, "an access completed with SLVERR");

    for (int k = 0; k < Count; k++) begin
      read_line((k + 1) % NumPorts, line[k]);
      check(u_host.count_op(line[k], D2hRdShared) == (is_write[k] ? 0 : 1),
            $sformatf("line 0x%0h was not installed after its GO and halves", line[k]));
      check(u_host.count_op(line[k], D2hRdOwn) == (is_write[k] ? 1 : 0),
            $sformatf("line 0x%0h sent an unexpected RdOwn", line[k]));
    end
  endtask

  task automatic test_race_go_halves();
    all_ports_quiet();
    for (int round = 0; round < 3; round++) race_go_halves_round(round);
  endtask

  // ===========================================================================
  // RdOwnNoData racing SnpData
  // ===========================================================================

  task automatic race_nodata_case(int set, bit upgrade, h2d_req_op_e op, int delay, bit after_b);
    longint line  = set_line(3, set, 0);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    int     cqid;
    int     b_count;
    string  what = $sformatf("%s %s %s", upgrade ? "upgrade" : "miss", op.name(),
                             (delay < 0) ? "before GO" : after_b ? "after commit"
                             : $sformatf("%0d cycles after GO", delay));

    if (upgrade) read_line(0, line);
    b_count = race_writes_done(1);
    u_host.hold(line, 1'b1);
    race_write(1, 3, line * LineBytes, 1, 5, 1'b0, value, mask);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwnNoData, {what, ": full write did not send RdOwnNoData"});
    if (delay < 0) begin
      snoop_and_check(line, op,
                      !upgrade ? RspIHitI : (op == SnpData) ? RspSHitSE : RspIHitSE,
                      what);
      u_host.script_grant(cqid, MesiE);
      u_host.script_go(cqid);
    end else begin
      u_host.script_grant(cqid, MesiE);
      u_host.script_go(cqid);
      if (after_b) race_wait_writes(1, b_count + 1);
      clocks(delay);
      u_host.script_snoop(line, op);
      race_wait_snoop(line, what);
      race_expect_rsp(line, race_fwd_rsp(op), what);
    end
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, {what, ": access completed with SLVERR"});

    if (delay < 0) begin
      snoop_and_check(line, SnpInv, RspIFwdM, {what, ": line after the commit"});
    end else begin
      read_line(2, line);
      check(u_host.count_op(line, D2hRdShared) == (upgrade ? 1 : 0),
            {what, ": line was not left in S"});
      snoop_and_check(line, SnpInv, RspIHitSE, {what, ": line after the snoop"});
    end
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy"});
    race_host_copy(line, what);
  endtask

  task automatic test_race_nodata_snp();
    all_ports_quiet();
    race_nodata_case(10, 1'b0, SnpData, -1, 1'b0);
    race_nodata_case(11, 1'b1, SnpData, -1, 1'b0);
    race_nodata_case(12, 1'b1, SnpInv, -1, 1'b0);
    for (int d = 0; d < 4; d++) race_nodata_case(13 + d, 1'b0, SnpData, d, 1'b0);
    for (int d = 0; d < 2; d++) race_nodata_case(17 + d, 1'b1, SnpData, d, 1'b0);
    race_nodata_case(19, 1'b0, SnpData, 0, 1'b1);
    race_nodata_case(20, 1'b1, SnpData, 0, 1'b1);
    race_bound_report("nodata_snp");
  endtask

  // ===========================================================================
  // Conflict chains
  // ===========================================================================

  // all ports and several IDs on one line
  task automatic race_chain_ports(longint line);
    u_host.hold(line, 1'b1);
    for (int i = 0; i < 3; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int id = 4 * i + p;
        if ((p + i) % 2 == 1) write(p, mk(id, line * LineBytes + 8 * (id % 8), 0, 3), 1'b1);
        else if (id == 8) read(p, mk(id, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0000));
        else read(p, mk(id, line * LineBytes));
      end
    end
    clocks(100);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, "chain of all ports: access completed with SLVERR");
    snoop_and_check(line, SnpInv, RspIFwdM, "chain of all ports: final line");
    race_host_copy(line, "chain of all ports");
  endtask

  // the head owns the line and is snooped while its successors wait
  task automatic race_chain_head_snooped(longint line);
    int cqid;
    u_host.hold(line, 1'b1);
    write(0, mk(1, line * LineBytes + 8, 0, 3), 1'b0);
    wait_head(line, cqid);
    read(1, mk(2, line * LineBytes));
    write(2, mk(3, line * LineBytes + 40, 0, 3), 1'b0);
    read(3, mk(4, line * LineBytes));
    clocks(60);
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    clocks(5);
    u_host.script_snoop(line, SnpData);
    clocks(30);
    check(!race_answered(line), "chain head snooped: snoop answered before the head's halves");
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    race_wait_snoop(line, "chain head snooped");
    race_expect_rsp(line, RspSFwdM, "chain head snooped");
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, "chain head snooped: access completed with SLVERR");
    snoop_and_check(line, SnpInv,
                    (u_host.count_op(line, D2hRdOwn) > 1) ? RspIFwdM : RspIHitSE,
                    "chain head snooped: final line");
    race_host_copy(line, "chain head snooped");
  endtask

  // requests behind a line that sits in the victim buffer
  task automatic race_chain_victim(int set);
    longint victim;
    int     cqid;
    int     requests_seen;
    u_host.hold_pull = 1'b1;
    make_victim(set, 0, victim, cqid);
    requests_seen = race_requests(victim);
    for (int p = 0; p < NumPorts; p++) begin
      if (p % 2 == 1) read(p, mk(p, victim * LineBytes));
      else write(p, mk(p, victim * LineBytes + 16 * p, 0, 3), 1'b0);
    end
    clocks(300);
    check(race_requests(victim) == requests_seen,
          "chain behind a victim: request sent before the Cmp");
    u_host.hold_pull = 1'b0;
    u_host.script_pull(cqid);
    wait_idle();
    check(race_errors() == 0, "chain behind a victim: access completed with SLVERR");
    snoop_and_check(victim, SnpInv, RspIFwdM, "chain behind a victim: final line");
    race_host_copy(victim, "chain behind a victim");
  endtask

  // a request arriving around the Cmp that frees its line's victim entry
  task automatic race_chain_cmp_release(int set, int delay);
    longint victim;
    int     cqid;
    int     n = 0;
    u_host.hold_pull = 1'b1;
    u_host.hold_cmp  = 1'b1;
    make_victim(set, 0, victim, cqid);
    u_host.script_pull(cqid);
    while (!u_host.jobs[cqid].data_seen) begin
      clocks(1);
      if (++n > 5000) finish_test("Cmp release: no pull data");
    end
    u_host.script_cmp(cqid);
    clocks(delay);
    read(delay % NumPorts, mk(1, victim * LineBytes));
    u_host.hold_pull = 1'b0;
    u_host.hold_cmp  = 1'b0;
    wait_idle();
    check(u_host.count_op(victim, D2hRdShared) == 1,
          $sformatf("Cmp release at distance %0d: read did not send RdShared", delay));
  endtask

  // two writes of one ID to one line keep their AW order
  task automatic race_chain_same_id(longint line, bit partial);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    race_write(0, 5, line * LineBytes, 1, 5, partial, value, mask);
    race_write(0, 5, line * LineBytes, 1, 5, partial, value, mask);
    wait_idle();
    race_write(0, 5, line * LineBytes, 1, 5, partial, value, mask);
    race_write(0, 5, line * LineBytes, 1, 5, partial, value, mask);
    wait_idle();
    check(race_errors() == 0, "same-ID writes: SLVERR");
    race_read(1, line);
    race_check_equal(race_rd_line[1], value, "same-ID writes: read after both");
  endtask

  task automatic test_race_chain();
    all_ports_quiet();
    race_chain_ports(set_line(2, 90, 0));
    race_chain_head_snooped(set_line(2, 91, 0));
    race_chain_victim(150);
    for (int d = 0; d < 4; d++) race_chain_cmp_release(151 + d, d);
    race_chain_same_id(set_line(1, 92, 0), 1'b0);
    race_chain_same_id(set_line(1, 93, 0), 1'b1);
    race_bound_report("chain");
  endtask

  // ===========================================================================
  // Eviction followed at once by a snoop and a read of the victim
  // ===========================================================================

  task automatic test_race_t2_victim();
    longint victim;
    int     cqid;
    int     pick = -1;
    int     evicted = 0;
    all_ports_quiet();

    // the way that the 17th write of a set evicts
    u_host.hold_pull = 1'b1;
    make_victim(160, 0, victim, cqid);
    for (int k = 0; k < NumWays; k++) if (set_line(0, 160, k) == victim) pick = k;
    u_host.hold_pull = 1'b0;
    wait_idle();
    if (pick < 0) finish_test("victim of the probe set not found");

    for (int d = 0; d < 8; d++) begin
      int     set   = 161 + d;
      longint guess = set_line(0, set, pick);
      int     requests_seen;
      int     evicts;
      string  what  = $sformatf("T2 forward at distance %0d", d);
      for (int k = 0; k < NumWays; k++) begin
        write(k % NumPorts, mk(k, set_line(0, set, k) * LineBytes), 1'b1);
        wait_idle();
      end
      u_host.hold_pull = 1'b1;
      requests_seen = race_requests(guess);
      evicts = race_evictions(guess);
      write(0, mk(0, set_line(0, set, NumWays) * LineBytes), 1'b1);
      clocks(d);
      u_host.script_snoop(guess, SnpInv);
      read(1, mk(3, guess * LineBytes));
      race_wait_snoop(guess, what);
      race_expect_rsp(guess, RspIFwdM, what);
      clocks(100);
      if (race_evictions(guess) > evicts) begin
        evicted++;
        check(race_requests(guess) == requests_seen,
              {what, ": read of the victim sent its request before the Cmp"});
      end
      u_host.hold_pull = 1'b0;
      wait_idle();
      check(race_errors() == 0, {what, ": access completed with SLVERR"});
      race_host_copy(guess, what);
    end
    $display("t2_victim: the snooped line was the victim in %0d of 8 cases", evicted);
    check(evicted > 0, "the snooped line was never the victim");
    race_bound_report("t2_victim");
  endtask

  // ===========================================================================
  // Same-set snoop and hit at short distances
  // ===========================================================================

  task automatic test_race_same_set();
    all_ports_quiet();
    for (int d = 0; d < 9; d++) begin
      longint x = set_line(3, 100 + d, 0);
      longint y = set_line(3, 100 + d, 1);
      int     owns;
      int     shares;
      string  what = $sformatf("same-set race at distance %0d", d);
      write_line(0, x, 1'b1);
      write_line(1, y, 1'b1);
      owns   = u_host.count_op(x, D2hRdOwn);
      shares = u_host.count_op(x, D2hRdShared);
      write(0, mk(1, x * LineBytes + 4 * d, 0, 2), 1'b0);
      write(1, mk(2, y * LineBytes, 0, 2), 1'b0);
      read(2, mk(3, x * LineBytes));
      clocks(d);
      u_host.script_snoop(x, SnpInv);
      race_wait_snoop(x, what);
      race_expect_rsp(x, RspIFwdM, what);
      wait_idle();
      check(race_errors() == 0, {what, ": access completed with SLVERR"});
      snoop_and_check(x, SnpInv,
                      (u_host.count_op(x, D2hRdOwn) > owns) ? RspIFwdM
                      : (u_host.count_op(x, D2hRdShared) > shares) ? RspIHitSE : RspIHitI,
                      {what, ": line after RspIFwdM"});
      race_host_copy(x, what);
      snoop_and_check(y, SnpInv, RspIFwdM, {what, ": other line of the set"});
      race_host_copy(y, what);
    end
    race_bound_report("same_set");
  endtask

  // ===========================================================================
  // Eight parked snoops with new snoops behind them
  // ===========================================================================

  task automatic test_race_park8();
    localparam int Count = RaceParkLines;
    longint parked[Count];
    longint dirty[Count];
    longint clean[Count];
    int     cqid[Count];
    all_ports_quiet();

    for (int i = 0; i < Count; i++) begin
      parked[i] = set_line(2, 110 + i, 0);
      dirty[i]  = set_line(2, 120 + i, 0);
      clean[i]  = set_line(2, 130 + i, 0);
      write_line(i % NumPorts, dirty[i], 1'b1);
    end
    for (int i = 0; i < Count; i++) begin
      u_host.hold(parked[i], 1'b1);
      write(i % NumPorts, mk(i, parked[i] * LineBytes + 8, 0, 3), 1'b0);
    end
    for (int i = 0; i < Count; i++) begin
      wait_head(parked[i], cqid[i]);
      u_host.script_grant(cqid[i], MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(20);
    for (int i = 0; i < Count; i++) u_host.script_snoop(parked[i], SnpInv);
    clocks(50);
    for (int i = 0; i < Count; i++)
      check(!race_answered(parked[i]), "parked snoop answered before its halves");

    // new snoops to M and I lines of the same bank
    u_host.bound_clear();
    for (int i = 0; i < Count; i++) begin
      u_host.script_snoop(dirty[i], SnpData);
      u_host.script_snoop(clean[i], SnpInv);
    end
    for (int i = 0; i < Count; i++) begin
      race_wait_snoop(dirty[i], "snoop behind eight parked snoops");
      race_wait_snoop(clean[i], "snoop behind eight parked snoops");
      race_expect_rsp(dirty[i], RspSFwdM, "snoop to M behind parked snoops");
      race_expect_rsp(clean[i], RspIHitI, "snoop to I behind parked snoops");
    end
    for (int i = 0; i < Count; i++)
      check(!race_answered(parked[i]), "parked snoop answered before its halves");
    race_bound_report("new snoops behind eight parked snoops");

    for (int i = 0; i < Count; i++) begin
      u_host.script_half(cqid[i], 0);
      u_host.script_half(cqid[i], 1);
    end
    for (int i = 0; i < Count; i++) begin
      race_wait_snoop(parked[i], "parked snoop");
      race_expect_rsp(parked[i], RspIFwdM, "parked snoop");
      u_host.hold(parked[i], 1'b0);
    end
    wait_idle();
    race_bound_report("park8");
    for (int i = 0; i < Count; i++) begin
      race_host_copy(parked[i], "parked line");
      race_host_copy(dirty[i], "dirty line");
    end
  endtask

  // ===========================================================================
  // GO-I on an upgrade from S
  // ===========================================================================

  task automatic test_race_go_i_upgrade();
    longint line = set_line(0, 140, 0);
    int     cqid;
    all_ports_quiet();
    race_read(0, line);
    race_check_equal(race_rd_line[0], u_host.mem_get(line), "read before the upgrade");
    u_host.hold(line, 1'b1);
    write(1, mk(2, line * LineBytes + 8, 0, 3), 1'b0);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, "write to an S line did not send RdOwn");
    u_host.script_grant(cqid, MesiI);
    u_host.script_go(cqid);
    clocks(3);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(g_axi[1].u_axi.last_wr_err, "write completed by GO-I did not return SLVERR");
    check(race_evictions(line) == 0, "GO-I on an upgrade sent an eviction");

    u_host.script_host_write(line);
    race_read(2, line);
    check(u_host.count_op(line, D2hRdShared) == 2, "read after GO-I on an upgrade hit");
    race_check_equal(race_rd_line[2], u_host.mem_get(line), "read after GO-I on an upgrade");
    check(!g_axi[2].u_axi.last_rd_err, "read after GO-I returned SLVERR");
  endtask

  // ===========================================================================
  // A write waiting for its halves and a parked snoop on another write
  // ===========================================================================

  task automatic test_race_wait_no_block();
    longint slow = set_line(1, 150, 0);
    longint fast = set_line(1, 151, 0);
    int     slow_cqid;
    int     fast_cqid;
    int     done;
    all_ports_quiet();
    u_host.hold(slow, 1'b1);
    u_host.hold(fast, 1'b1);
    write(0, mk(1, slow * LineBytes + 8, 0, 3), 1'b0);
    write(1, mk(2, fast * LineBytes + 8, 0, 3), 1'b0);
    wait_head(slow, slow_cqid);
    wait_head(fast, fast_cqid);
    done = race_writes_done(1);
    u_host.script_grant(slow_cqid, MesiE);
    u_host.script_grant(fast_cqid, MesiE);
    u_host.script_go(slow_cqid);
    u_host.script_go(fast_cqid);
    clocks(10);
    u_host.script_snoop(fast, SnpInv);
    clocks(20);
    u_host.script_half(fast_cqid, 1);
    u_host.script_half(fast_cqid, 0);
    race_wait_snoop(fast, "snoop on the second write", 400);
    race_expect_rsp(fast, RspIFwdM, "snoop on the second write");
    $display("snoop answered %0d cycles after the last half of its write",
             u_host.snp_rsp_at[fast] - u_host.snp_budget_at[fast]);
    check(u_host.snp_budget_at[fast] > u_host.snp_accept_at[fast],
          "snoop on the second write did not wait for its halves");
    check(u_host.snp_rsp_at[fast] - u_host.snp_budget_at[fast] <= RaceSnpBound,
          "parked snoop waited for the halves of another write");
    clocks(60);
    check(race_writes_done(1) == done + 1, "second write waited for the first write's halves");
    clocks(500 - 90);
    u_host.script_half(slow_cqid, 0);
    u_host.script_half(slow_cqid, 1);
    u_host.hold(slow, 1'b0);
    u_host.hold(fast, 1'b0);
    wait_idle();
    check(race_errors() == 0, "write completed with SLVERR");
    race_host_copy(fast, "second write");
    race_bound_report("wait_no_block");
  endtask

  // ===========================================================================
  // Chained write replayed on M, snoop before its commit
  // ===========================================================================

  longint race_b_at[NumPorts];

  always @(posedge clk)
    for (int p = 0; p < NumPorts; p++) if (axi_b_valid[p] && axi_b_ready[p]) race_b_at[p] = cycle;

  // The model's line states I, S, E and M share the MESI encoding, and a
  // higher value means it cannot tell E from M.
  function automatic bit race_model_state(longint line, output mesi_e state);
    int got = ref_line_state(line);
    state = (got <= int'(MesiM)) ? mesi_e'(got) : MesiI;
    return got <= int'(MesiM);
  endfunction

  // The head write on port 0 commits in M and the second write on port 1,
  // chained behind it, replays on the owned line. The snoop is sent a few
  // cycles after the head's B, so after the head's completion, and must be
  // answered from the line the second write's commit leaves.
  task automatic race_replay_case(int index, h2d_req_op_e op, mesi_e go, bit head_full,
                                  bit next_full, int delay, output bit reached,
                                  output bit rsp_after_b);
    longint line      = set_line(2, 160 + index, 0);
    line_t  value     = u_host.mem_get(line);
    line_t  first;
    line_t  fwd;
    longint mask      = 0;
    longint next_mask = 0;
    int     changed   = 0;
    int     stale     = 0;
    int     cqid;
    int     b_head    = race_writes_done(0);
    int     b_next    = race_writes_done(1);
    int     errors    = error_count;
    mesi_e  prior_state;
    mesi_e  left_state;
    longint accept;
    longint next_b;
    string  what      = $sformatf("%s on a replay after GO-%s, %s head, %s second write, delay %0d",
                                  op.name(), (go == MesiM) ? "M" : "E",
                                  head_full ? "full" : "partial",
                                  next_full ? "full" : "partial", delay);

    // head, then the second write chained behind it
    u_host.hold(line, 1'b1);
    if (head_full) race_write(0, 1, line * LineBytes, 1, 5, 1'b0, value, mask);
    else race_write(0, 1, line * LineBytes + 8, 0, 3, 1'b0, value, mask);
    wait_head(line, cqid);
    first = value;
    if (next_full) race_write(1, 2, line * LineBytes, 1, 5, 1'b0, value, next_mask);
    else race_write(1, 2, line * LineBytes + 12, 0, 3, 1'b0, value, next_mask);
    for (int i = 0; i < LineBytes; i++)
      if (next_mask[i] && value[8*i+:8] != first[8*i+:8]) changed++;
    check(changed > 0, {what, ": second write leaves the line unchanged"});
    clocks(40);
    check(race_requests(line) == 1, {what, ": second write sent a request while chained"});

    // head GO and halves, snoop after the head's B
    u_host.script_grant(cqid, go);
    u_host.script_go(cqid);
    if (!head_full) begin
      clocks(4);
      u_host.script_half(cqid, 0);
      u_host.script_half(cqid, 1);
    end
    race_wait_writes(0, b_head + 1);
    clocks(delay);
    check(race_model_state(line, prior_state), {what, ": model state undecided before the snoop"});
    u_host.script_snoop(line, op);
    race_wait_snoop(line, what);
    check(race_model_state(line, left_state), {what, ": model state undecided after the snoop"});
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, {what, ": write completed with SLVERR"});

    // The forwarded line is the line as it stood when the response was
    // decided, so the second write's bytes in it show the response followed
    // that write's commit.
    accept = u_host.snp_accept_at[line];
    next_b = race_b_at[1];
    fwd    = u_host.snp_fwd_data.exists(line) ? u_host.snp_fwd_data[line] : '0;
    rsp_after_b = u_host.snp_rsp_at[line] > next_b;
    $display("%s: accepted %0d after the head B, answered %0d and second B %0d later", what,
             accept - race_b_at[0], u_host.snp_rsp_at[line] - accept, next_b - accept);
    check(race_writes_done(1) == b_next + 1, {what, ": second write did not complete"});
    check(race_requests(line) == 1,
          {what, ": second write sent its own request, so it did not replay on an owned line"});
    check(accept < next_b, {what, ": snoop reached the block after the second write's B"});
    race_expect_rsp(line, snoop_expect(op, prior_state), what);
    check(u_host.snp_fwd_data.exists(line), {what, ": no forwarded data"});
    for (int i = 0; i < LineBytes; i++)
      if (next_mask[i] && value[8*i+:8] != first[8*i+:8] && fwd[8*i+:8] != value[8*i+:8])
        stale++;
    check(stale == 0,
          $sformatf("%s: forwarded data lacks %0d of the %0d bytes the second write changed, %s",
                    what, stale, changed, "so the snoop was answered before its commit"));
    check(ref_check(line, -1, fwd, cycle, cycle) == 0,
          {what, ": forwarded data is not the reference value after both writes"});
    race_check_equal(fwd, value, {what, ": forwarded data"});
    reached = error_count == errors;

    // state the commit and the snoop left, by the model
    snoop_and_check(line, SnpInv, snoop_expect(SnpInv, left_state),
                    {what, ": line after the snoop"});
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy"});
    race_host_copy(line, what);
  endtask

  task automatic test_race_chain_replay_m();
    int reached = 0;
    int cases   = 0;
    int later   = 0;
    bit ok;
    bit after_b;
    all_ports_quiet();
    for (int op = 0; op < 3; op++)
      for (int head = 0; head < 3; head++)
        for (int next_full = 0; next_full < 2; next_full++)
          for (int delay = 0; delay < RaceReplayDelays; delay++) begin
            race_replay_case(cases, h2d_req_op_e'(op), (head == 1) ? MesiM : MesiE, head == 2,
                             next_full[0], delay, ok, after_b);
            cases++;
            if (ok) reached++;
            if (after_b) later++;
          end
    $display("chain_replay_m: response after the second write's B in %0d of %0d cases", later,
             cases);
    $display("chain_replay_m: answered from the replayed write's commit in %0d of %0d cases",
             reached, cases);
    check(reached == cases,
          $sformatf("answered from the replayed write's commit in only %0d of %0d cases",
                    reached, cases));
    race_bound_report("chain_replay_m");
  endtask

  // ===========================================================================
  // Refused write and a younger write of the same ID and line
  // ===========================================================================

  task automatic test_race_refused_same_id();
    localparam int Count = TrkPerBank;
    longint line  = set_line(0, 200, 0);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    longint fill;
    int     n;
    all_ports_quiet();

    // full tracker slice in bank 0
    for (int i = 0; i < Count; i++) begin
      u_host.hold(set_line(0, i, 1), 1'b1);
      read(i % NumPorts, mk(i % 16, set_line(0, i, 1) * LineBytes));
    end
    race_wait_jobs(Count);
    race_write(0, 7, line * LineBytes, 1, 5, 1'b0, value, mask);
    race_write(0, 7, line * LineBytes, 1, 5, 1'b1, value, mask);
    clocks(200);
    check(race_requests(line) == 0, "write sent a request while the tracker slice was full");
    for (int i = 0; i < Count; i++) u_host.hold(set_line(0, i, 1), 1'b0);
    wait_idle();
    check(race_errors() == 0, "full slice: access completed with SLVERR");
    race_read(1, line);
    race_check_equal(race_rd_line[1], value, "full slice: read after the two writes");

    // no victim entry free: one held eviction in each of sixteen sets of bank 1
    for (int set = 0; set < NumVictims; set++)
      for (int k = 0; k < NumWays; k++)
        write((set + k) % NumPorts, mk(k, set_line(1, 210 + set, k) * LineBytes), 1'b1);
    wait_idle();
    u_host.hold_pull = 1'b1;
    for (int set = 0; set < NumVictims; set++)
      write(set % NumPorts, mk(set, set_line(1, 210 + set, NumWays) * LineBytes), 1'b1);
    n = 0;
    while (race_victims_live() < NumVictims) begin
      clocks(1);
      if (++n > 5000)
        finish_test($sformatf("%0d evictions held, expected %0d", race_victims_live(),
                              NumVictims));
    end
    clocks(50);
    fill  = set_line(1, 210, NumWays + 1);
    value = u_host.mem_get(fill);
    mask  = 0;
    race_write(0, 9, fill * LineBytes, 1, 5, 1'b0, value, mask);
    race_write(0, 9, fill * LineBytes, 1, 5, 1'b1, value, mask);
    clocks(200);
    check(race_requests(fill) == 0, "write sent a request with no victim entry free");
    u_host.hold_pull = 1'b0;
    wait_idle();
    check(race_errors() == 0, "no victim entry: access completed with SLVERR");
    race_read(1, fill);
    race_check_equal(race_rd_line[1], value, "no victim entry: read after the two writes");
  endtask

  // Sixteen dirty victims of one set held before their WritePull. Each write
  // needs one entry, so every write must complete while an entry is free.
  task automatic test_race_victim_fill_set();
    int n;
    int done;
    all_ports_quiet();
    for (int k = 0; k < NumWays; k++)
      write(k % NumPorts, mk(k, set_line(1, 220, k) * LineBytes), 1'b1);
    wait_idle();
    u_host.hold_pull = 1'b1;
    for (int k = NumWays; k < NumWays + NumVictims; k++) begin
      done = race_writes_done(k % NumPorts);
      write(k % NumPorts, mk(k % 16, set_line(1, 220, k) * LineBytes), 1'b1);
      n = 0;
      while (race_writes_done(k % NumPorts) == done) begin
        clocks(1);
        if (++n > 3000)
          finish_test($sformatf("write %0d of the set did not complete with %0d evictions held",
                                k - NumWays + 1, race_victims_live()));
      end
    end
    u_host.hold_pull = 1'b0;
    wait_idle();
    check(race_errors() == 0, "access completed with SLVERR");
    for (int k = 0; k < NumWays + NumVictims; k++) read_line(k % NumPorts, set_line(1, 220, k));
  endtask

  // ===========================================================================
  // Snoop bound with completion bubbles
  // ===========================================================================

  task automatic test_race_bound_bubbles();
    localparam int Count = NumSnpSlots;
    longint line[Count];
    int     cqid[Count];
    int     sent = 0;
    all_ports_quiet();
    for (int i = 0; i < Count; i++) begin
      line[i] = set_line(3, 10 + i, 0);
      u_host.hold(line[i], 1'b1);
      write(i % NumPorts, mk(i % 16, line[i] * LineBytes + 8, 0, 3), 1'b0);
    end
    for (int i = 0; i < Count; i++) wait_head(line[i], cqid[i]);
    for (int i = 0; i < Count; i++)
      write((i + 1) % NumPorts, mk(i % 16, line[i] * LineBytes + 24, 0, 3), 1'b1);
    clocks(60);
    for (int i = 0; i < Count; i++) begin
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    clocks(50);
    for (int i = 0; i < Count; i++) u_host.script_snoop(line[i], h2d_req_op_e'(i % 3));
    clocks(40);
    for (int i = 0; i < Count; i++)
      check(!race_answered(line[i]), "snoop answered before the head's halves");
    u_host.bound_clear();
    for (int i = 0; i < Count; i++) begin
      u_host.script_half(cqid[i], 0);
      u_host.script_half(cqid[i], 1);
      u_host.hold(line[i], 1'b0);
    end

    // more snoops to the same lines while the successors complete
    for (int t = 0; t < 3000; t++) begin
      int i = $urandom % Count;
      if (u_host.cpu_idle(line[i]) && !u_host.granting(line[i]) && $urandom % 100 < 30) begin
        u_host.script_snoop(line[i], h2d_req_op_e'($urandom % 3));
        sent++;
      end
      clocks(1);
    end
    wait_idle();
    $display("bound_bubbles: %0d further snoops", sent);
    check(race_errors() == 0, "access completed with SLVERR");
    race_bound_report("bound_bubbles");
  endtask

  // ===========================================================================
  // Stream of chained writes replaying on owned lines, under full load
  // ===========================================================================

  // Write replays of a bank are held while a host half is unwritten and are
  // then granted at least four cycles apart, so the chained writes replay
  // one by one once the heads' last half is in. Each round snoops the k-th
  // chained write its offset plus four times k cycles after that half, which
  // aims the snoop between the write's replay and its completion.
  localparam int RaceStreamRounds                   = 5;
  localparam int RaceStreamOffset[RaceStreamRounds] = '{10, 11, 12, 13, 14};
  localparam int RaceReplaySpacing                  = 4;
  localparam int RaceChainSpacing                   = 8;
  localparam int RaceDrainLimit                     = 2000;

  // B handshake cycles per port and ID, to tell when each write of an ID ended
  longint race_b_times[NumPorts][1 << AxiIdW][$];

  always @(posedge clk)
    for (int p = 0; p < NumPorts; p++)
      if (axi_b_valid[p] && axi_b_ready[p]) race_b_times[p][int'(axi_b[p].id)].push_back(cycle);

  longint race_stream_worst;
  longint race_stream_worst_data;
  longint race_stream_worst_line;
  int     race_stream_worst_round;

  // Bursts stay inside their own line, so that no burst of the load reaches
  // bank 1, whose trackers the stream holds until the heads complete. One
  // burst in ten is a write, because the stream's own writes already take
  // 16 of the 32 write bursts a port holds, and the master stops at a write
  // that AW refuses, so reads must fill the other banks' trackers.
  function automatic void race_port_load(int port, longint pool[$], int bursts);
    case (port)
      0: begin
        g_axi[0].u_axi.pool        = pool;
        g_axi[0].u_axi.max_out     = 96;
        g_axi[0].u_axi.write_pct   = 10;
        g_axi[0].u_axi.rdcurr_pct  = 0;
        g_axi[0].u_axi.one_line    = 1'b1;
        g_axi[0].u_axi.rand_bursts = bursts;
      end
      1: begin
        g_axi[1].u_axi.pool        = pool;
        g_axi[1].u_axi.max_out     = 96;
        g_axi[1].u_axi.write_pct   = 10;
        g_axi[1].u_axi.rdcurr_pct  = 0;
        g_axi[1].u_axi.one_line    = 1'b1;
        g_axi[1].u_axi.rand_bursts = bursts;
      end
      2: begin
        g_axi[2].u_axi.pool        = pool;
        g_axi[2].u_axi.max_out     = 96;
        g_axi[2].u_axi.write_pct   = 10;
        g_axi[2].u_axi.rdcurr_pct  = 0;
        g_axi[2].u_axi.one_line    = 1'b1;
        g_axi[2].u_axi.rand_bursts = bursts;
      end
      default: begin
        g_axi[3].u_axi.pool        = pool;
        g_axi[3].u_axi.max_out     = 96;
        g_axi[3].u_axi.write_pct   = 10;
        g_axi[3].u_axi.rdcurr_pct  = 0;
        g_axi[3].u_axi.one_line    = 1'b1;
        g_axi[3].u_axi.rand_bursts = bursts;
      end
    endcase
  endfunction

  // the n-th write of a port and ID since the base count, -1 before its B
  function automatic longint race_nth_b(int port, int id, int base, int n);
    return (race_b_times[port][id].size() >= base + n) ? race_b_times[port][id][base+n-1] : -1;
  endfunction

  // Every line of the round gets a head write and a chained write behind it
  // in bank 1, which fills the bank's 64 trackers. The ports then fill the
  // other banks while D2H Request is held, the heads complete back to back,
  // and each chained write replays on the E or M line its head left.
  task automatic race_stream_round(int round, int offset, longint pool[$], output int waited);
    localparam int Count = NumSnpSlots;
    longint      line[Count];
    int          cqid[Count];
    line_t       head_value[Count];
    line_t       value[Count];
    longint      written;
    mesi_e       prior_state[Count];
    int          b_base[NumPorts][1 << AxiIdW];
    logic [31:0] occupancy;
    logic [31:0] slots;
    longint      last_half;
    int          trk_max    = 0;
    int          sent_count = 0;
    int          late       = 0;
    int          early      = 0;
    int          worst_line = -1;
    longint      worst      = -1;
    int          n          = 0;
    string       tag        = $sformatf("owned_replay_stream round %0d", round);
    waited = 0;

    // previous round drained
    apb_read(RegOccTrk, occupancy);
    apb_read(RegOccSnpVb, slots);
    while (occupancy[8:0] != 0 || slots[5:0] != 0 || slots[20:16] != 0) begin
      clocks(10);
      n += 10;
      if (n > RaceDrainLimit)
        finish_test($sformatf("%s: %0d trackers, %0d snoop slots and %0d victims still live",
                              tag, occupancy[8:0], slots[5:0], slots[20:16]));
      apb_read(RegOccTrk, occupancy);
      apb_read(RegOccSnpVb, slots);
    end

    for (int p = 0; p < NumPorts; p++)
      for (int id = 0; id < (1 << AxiIdW); id++) b_base[p][id] = race_b_times[p][id].size();

    // heads, then the chained writes in line order
    for (int i = 0; i < Count; i++) begin
      line[i]  = set_line(1, 40 + i, round);
      value[i] = u_host.mem_get(line[i]);
      u_host.hold(line[i], 1'b1);
      race_write(i % NumPorts, i % 16, line[i] * LineBytes + 8, 0, 3, 1'b0, value[i], written);
    end
    for (int i = 0; i < Count; i++) begin
      wait_head(line[i], cqid[i]);
      check(u_host.jobs[cqid[i]].op == D2hRdOwn, {tag, ": head write did not send RdOwn"});
      head_value[i] = value[i];
    end
    for (int i = 0; i < Count; i++) begin
      race_write((i + 1) % NumPorts, i % 16, line[i] * LineBytes + 24, 0, 3, 1'b0, value[i],
                 written);
      clocks(RaceChainSpacing);
    end
    clocks(60);
    for (int i = 0; i < Count; i++)
      check(race_requests(line[i]) == 1, {tag, ": chained write sent a request behind its head"});

    // full load, D2H Request held
    u_host.d2h_hold_until[0] = cycle + 100000;
    for (int p = 0; p < NumPorts; p++) race_port_load(p, pool, 300);
    for (int k = 0; k < 60 && trk_max < int'(NumTrk); k++) begin
      apb_read(RegOccTrk, occupancy);
      if (int'(occupancy[8:0]) > trk_max) trk_max = int'(occupancy[8:0]);
      clocks(50);
    end
    check(trk_max == int'(NumTrk),
          $sformatf("%s: only %0d of %0d trackers became live", tag, trk_max, NumTrk));

    // heads complete back to back
    for (int i = 0; i < Count; i++) begin
      u_host.script_grant(cqid[i], (i % 2) ? MesiM : MesiE);
      u_host.script_go(cqid[i]);
    end
    n = 0;
    for (int i = 0; i < Count; i++) begin
      while (u_host.jobs.exists(cqid[i]) && !u_host.jobs[cqid[i]].go_sent) begin
        clocks(1);
        if (++n > 3000) finish_test({tag, ": head GO was not sent"});
      end
    end
    clocks(10);
    for (int i = 0; i < Count; i++) begin
      u_host.script_half(cqid[i], 0);
      u_host.script_half(cqid[i], 1);
    end
    for (int i = 0; i < Count; i++) begin
      while (u_host.jobs.exists(cqid[i])) begin
        clocks(1);
        if (++n > 3000) finish_test({tag, ": head halves were not sent"});
      end
    end
    last_half = cycle;

    // one snoop per chained write, spaced like the replays
    while (sent_count < Count) begin
      if (cycle >= last_half + offset + RaceReplaySpacing * sent_count) begin
        check(race_model_state(line[sent_count], prior_state[sent_count]),
              {tag, ": model state undecided before the snoop"});
        u_host.script_snoop(line[sent_count], SnpInv);
        sent_count++;
      end else begin
        clocks(1);
      end
    end
    for (int i = 0; i < Count; i++) race_wait_snoop(line[i], tag);

    // drain
    u_host.d2h_hold_until[0] = cycle;
    for (int i = 0; i < Count; i++) u_host.hold(line[i], 1'b0);
    while (g_axi[0].u_axi.rand_bursts + g_axi[1].u_axi.rand_bursts +
           g_axi[2].u_axi.rand_bursts + g_axi[3].u_axi.rand_bursts > 0) clocks(100);
    wait_idle(200000);
    check(race_errors() == 0, {tag, ": access completed with SLVERR"});

    // A snoop that forwards both writes' bytes by the chained write's B was
    // answered by that write's completion, so it waited on the replayed
    // write. One answered later came after the commit, and one answered
    // before the replay forwards the head's line alone and leaves the
    // chained write a request of its own.
    for (int i = 0; i < Count; i++) begin
      longint accept  = u_host.snp_accept_at[line[i]];
      longint rsp_at  = u_host.snp_rsp_at[line[i]];
      longint latency = rsp_at - accept;
      longint data_at = u_host.snp_data_at.exists(line[i]) ?
                        u_host.snp_data_at[line[i]] - rsp_at : -1;
      int     port    = (i + 1) % NumPorts;
      longint chain_b = race_nth_b(port, i % 16, b_base[port][i % 16], (i < 16) ? 1 : 2);
      line_t  fwd     = u_host.snp_fwd_data.exists(line[i]) ? u_host.snp_fwd_data[line[i]] : '0;
      string  what    = $sformatf("%s, line 0x%0h", tag, line[i]);
      race_expect_rsp(line[i], snoop_expect(SnpInv, prior_state[i]), what);
      check(u_host.snp_fwd_data.exists(line[i]), {what, ": no forwarded data"});
      check(chain_b >= 0, {what, ": chained write got no B"});
      check(latency <= RaceSnpBound,
            $sformatf("%s: response %0d cycles after acceptance, bound %0d", what, latency,
                      RaceSnpBound));
      check(data_at >= 0 && data_at <= RaceFwdBound,
            $sformatf("%s: forwarded data %0d cycles after its response, bound %0d", what,
                      data_at, RaceFwdBound));
      if (latency > worst) begin
        worst      = latency;
        worst_line = i;
      end
      if (latency > race_stream_worst) begin
        race_stream_worst       = latency;
        race_stream_worst_data  = data_at;
        race_stream_worst_line  = line[i];
        race_stream_worst_round = round;
      end
      if (fwd == value[i] && race_requests(line[i]) == 1 && rsp_at <= chain_b) begin
        waited++;
      end else if (fwd == value[i] && race_requests(line[i]) == 1) begin
        late++;
      end else if (fwd == head_value[i] && race_requests(line[i]) == 2) begin
        early++;
      end else begin
        tb_error($sformatf("%s: forwarded data matches %s, and the line saw %0d requests",
                           what, (fwd == value[i]) ? "both writes"
                           : (fwd == head_value[i]) ? "the head alone" : "neither write",
                           race_requests(line[i])));
      end
    end
    $display("%s: offset %0d, %0d trackers live", tag, offset, trk_max);
    $display("%s: %0d snoops waited on a replayed write, %0d came after its commit", tag,
             waited, late);
    $display("%s: %0d snoops came before the replay", tag, early);
    $display("%s: worst response %0d cycles after acceptance (line 0x%0h)", tag, worst,
             line[worst_line]);
    check(waited > 0, {tag, ": no snoop waited on a replayed write"});

    // state each line was left in, by the model, and the host copy after it
    for (int i = 0; i < Count; i++) begin
      string what = $sformatf("%s, line 0x%0h", tag, line[i]);
      mesi_e state;
      check(race_model_state(line[i], state), {what, ": model state undecided at the end"});
      snoop_and_check(line[i], SnpInv, snoop_expect(SnpInv, state), {what, ": final snoop"});
      race_host_copy(line[i], what);
    end
  endtask

  task automatic test_race_owned_replay_stream();
    longint pool[$];
    int     waited;
    int     total = 0;
    all_ports_quiet();
    u_host.bound_clear();
    race_stream_worst = -1;

    // each round takes new tags, so that its bursts miss
    for (int round = 0; round < RaceStreamRounds; round++) begin
      pool.delete();
      for (int set = 0; set < NumSets; set++)
        for (int bank = 0; bank < NumBanks; bank++)
          if (bank != 1) pool.push_back(set_line(bank, set, 8 + round));
      race_stream_round(round, RaceStreamOffset[round], pool, waited);
      total += waited;
    end
    $display("owned_replay_stream: %0d of %0d snoops waited on a replayed write", total,
             RaceStreamRounds * NumSnpSlots);
    $display("owned_replay_stream: worst response %0d cycles after acceptance %s",
             race_stream_worst,
             $sformatf("(round %0d, line 0x%0h), its data %0d cycles later",
                       race_stream_worst_round, race_stream_worst_line,
                       race_stream_worst_data));
    race_bound_report("owned_replay_stream");
  endtask

  // ===========================================================================
  // Non-allocating reads of busy lines
  // ===========================================================================

  task automatic test_race_rdcurr_busy();
    longint line = set_line(1, 170, 0);
    longint victim;
    int     cqid;
    int     done;
    all_ports_quiet();

    // committed write, chained write, then RdCurr
    for (int d = 0; d < 4; d++) begin
      line = set_line(1, 170 + d, 0);
      u_host.hold(line, 1'b1);
      done = race_writes_done(0);
      write(0, mk(1, line * LineBytes), 1'b0);
      wait_head(line, cqid);
      write(1, mk(2, line * LineBytes + 8 * d, 0, 3), 1'b0);
      clocks(40);
      u_host.script_grant(cqid, MesiE);
      u_host.script_go(cqid);
      race_wait_writes(0, done + 1);
      clocks(d);
      read(2, mk(3, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0000));
      u_host.hold(line, 1'b0);
      wait_idle();
      check(race_errors() == 0, "committed write then RdCurr: SLVERR");
      check(u_host.count_op(line, D2hRdCurr) == 0,
            "RdCurr of a line the device holds in M was sent to the host");
    end

    // RdCurr of a line held in the victim buffer
    u_host.hold_pull = 1'b1;
    make_victim(180, 0, victim, cqid);
    read(1, mk(1, victim * LineBytes, 1, 5, AxiBurstIncr, 4'b0000));
    clocks(200);
    check(u_host.count_op(victim, D2hRdCurr) == 0,
          "RdCurr of a line in the victim buffer was sent before the eviction's Cmp");
    u_host.hold_pull = 1'b0;
    u_host.script_pull(cqid);
    wait_idle();
    check(race_errors() == 0, "RdCurr behind a victim: SLVERR");
  endtask

  // ===========================================================================
  // Two reads of one line back to back
  // ===========================================================================

  task automatic test_race_reads_in_order();
    longint line = set_line(2, 175, 0);
    longint held_line = set_line(2, 176, 0);
    all_ports_quiet();
    read(0, mk(1, line * LineBytes));
    read(0, mk(2, line * LineBytes));
    read(0, mk(1, line * LineBytes));
    wait_idle();
    u_host.hold(held_line, 1'b1);
    read(1, mk(1, held_line * LineBytes));
    read(1, mk(2, held_line * LineBytes));
    read(2, mk(1, held_line * LineBytes));
    clocks(100);
    u_host.hold(held_line, 1'b0);
    wait_idle();
    check(race_errors() == 0, "back-to-back reads: SLVERR");
    check(u_host.count_op(line, D2hRdShared) == 1, "back-to-back reads sent two RdShared");
    check(u_host.count_op(held_line, D2hRdShared) == 1,
          "chained reads sent two RdShared");

    snoop_and_check(line, SnpInv, RspIHitSE, "back-to-back reads: line in S");
    snoop_and_check(held_line, SnpInv, RspIHitSE, "chained reads: line in S");
    u_host.script_host_write(line);
    u_host.script_host_write(held_line);
    race_read(1, line);
    race_check_equal(race_rd_line[1], u_host.mem_get(line), "read after SnpInv");
    race_read(3, held_line);
    race_check_equal(race_rd_line[3], u_host.mem_get(held_line), "read after SnpInv");
    check(u_host.count_op(line, D2hRdShared) == 2, "read after SnpInv did not miss");
    check(u_host.count_op(held_line, D2hRdShared) == 2, "read after SnpInv did not miss");
  endtask

  // ===========================================================================
  // Full load: trackers saturated, D2H Request credits held, random snoops
  // ===========================================================================

  task automatic test_race_snoop_load();
    longint      pool[$];
    longint      bank_pool[$];
    longint      snoop_pool[$];
    logic [31:0] value;
    int          trk_max = 0;
    int          hold_cycles = 4000;
    longint      release_at;
    for (int set = 0; set < NumSets; set++) begin
      for (int bank = 0; bank < NumBanks; bank++) pool.push_back(set_line(bank, set, 0));
      bank_pool.push_back(set_line(0, set, 1));
      bank_pool.push_back(set_line(0, set, 2));
    end
    snoop_pool = {pool, bank_pool};
    u_host.d2h_hold_until[0] = cycle + hold_cycles;
    release_at = cycle + hold_cycles;
    u_host.cpu_pool          = snoop_pool;
    u_host.cpu_pct           = 40;
    u_host.cpu_max           = 24;
    u_host.cpu_extra_snp_pct = 100;
    u_host.grant_lat_min     = 4;
    u_host.grant_lat_max     = 40;
    u_host.bound_clear();
    g_axi[0].u_axi.pool = pool;
    g_axi[1].u_axi.pool = pool;
    g_axi[2].u_axi.pool = pool;
    g_axi[3].u_axi.pool = pool;
    g_axi[0].u_axi.max_out = 64;
    g_axi[1].u_axi.max_out = 64;
    g_axi[2].u_axi.max_out = 64;
    g_axi[3].u_axi.max_out = 64;
    g_axi[0].u_axi.gap_pct = 0;
    g_axi[1].u_axi.gap_pct = 0;
    g_axi[2].u_axi.gap_pct = 0;
    g_axi[3].u_axi.gap_pct = 0;
    g_axi[0].u_axi.rdcurr_pct = 0;
    g_axi[1].u_axi.rdcurr_pct = 0;
    g_axi[2].u_axi.rdcurr_pct = 0;
    g_axi[3].u_axi.rdcurr_pct = 0;
    g_axi[0].u_axi.rand_bursts = 400;
    g_axi[1].u_axi.rand_bursts = 400;
    g_axi[2].u_axi.rand_bursts = 400;
    g_axi[3].u_axi.rand_bursts = 400;

    while (cycle < release_at) begin
      apb_read(RegOccTrk, value);
      if (int'(value[8:0]) > trk_max) trk_max = int'(value[8:0]);
      clocks(50);
    end
    $display("snoop_load: %0d trackers live at most while D2H Request credits were held",
             trk_max);
    $display("snoop_load: %0d snoops answered during the hold", u_host.bound_count);
    check(trk_max == NumTrk, $sformatf("only %0d of %0d trackers became live", trk_max, NumTrk));

    // fills concentrated on bank 0 from here on
    g_axi[0].u_axi.pool = bank_pool;
    g_axi[1].u_axi.pool = bank_pool;
    g_axi[2].u_axi.pool = bank_pool;
    g_axi[3].u_axi.pool = bank_pool;

    while (g_axi[0].u_axi.rand_bursts + g_axi[1].u_axi.rand_bursts +
           g_axi[2].u_axi.rand_bursts + g_axi[3].u_axi.rand_bursts > 0) clocks(100);
    u_host.cpu_pct = 0;
    wait_idle(200000);
    $display("snoop_load: %0d reads, %0d writes, %0d snoops",
             g_axi[0].u_axi.reads_done + g_axi[1].u_axi.reads_done +
             g_axi[2].u_axi.reads_done + g_axi[3].u_axi.reads_done,
             g_axi[0].u_axi.writes_done + g_axi[1].u_axi.writes_done +
             g_axi[2].u_axi.writes_done + g_axi[3].u_axi.writes_done,
             u_host.snp_sent_count);
    check(u_host.snp_sent_count > 500, "fewer than 500 snoops were sent");
    race_bound_report("snoop_load");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("race_park_go", test_race_park_go())
  `HWD_TEST("race_victim_snoop", test_race_victim_snoop())
  `HWD_TEST("race_go_halves", test_race_go_halves())
  `HWD_TEST("race_nodata_snp", test_race_nodata_snp())
  `HWD_TEST("race_chain", test_race_chain())
  `HWD_TEST("race_t2_victim", test_race_t2_victim())
  `HWD_TEST("race_same_set", test_race_same_set())
  `HWD_TEST("race_park8", test_race_park8())
  `HWD_TEST("race_go_i_upgrade", test_race_go_i_upgrade())
  `HWD_TEST("race_wait_no_block", test_race_wait_no_block())
  `HWD_TEST("race_chain_replay_m", test_race_chain_replay_m())
  `HWD_TEST("race_refused_same_id", test_race_refused_same_id())
  `HWD_TEST("race_bound_bubbles", test_race_bound_bubbles())
  `HWD_TEST("race_rdcurr_busy", test_race_rdcurr_busy())
  `HWD_TEST("race_reads_in_order", test_race_reads_in_order())
  `HWD_TEST("race_snoop_load", test_race_snoop_load())
  `HWD_TEST("race_victim_fill_set", test_race_victim_fill_set())
  `HWD_TEST("race_owned_replay_stream", test_race_owned_replay_stream())

  localparam string RaceTestNames = {
    " race_park_go race_victim_snoop race_go_halves race_nodata_snp race_chain",
    " race_t2_victim race_same_set race_park8 race_go_i_upgrade race_wait_no_block",
    " race_chain_replay_m race_refused_same_id race_bound_bubbles race_rdcurr_busy",
    " race_reads_in_order race_snoop_load race_victim_fill_set race_owned_replay_stream "
  };

// =============================================================================
// hwd_tb_tests_order.svh : top-level test programs, order of requests on a line
// =============================================================================

  localparam int OrderIdOld  = 5;
  localparam int OrderIdNew  = 6;
  localparam int OrderWait   = 200;
  localparam int OrderMisses = 3 * NumWays;

  // ===========================================================================
  // Read capture by ID
  // ===========================================================================

  // Every read of port 0 in these tests is one aligned two-beat line, so a
  // beat is placed by its count within the burst.
  line_t order_rd_part[1 << AxiIdW];
  int    order_rd_beats[1 << AxiIdW];
  bit    order_rd_err[1 << AxiIdW];
  line_t order_rd_line[1 << AxiIdW][$];
  bit    order_rd_fail[1 << AxiIdW][$];

  always @(posedge clk) begin
    if (axi_r_valid[0] && axi_r_ready[0]) begin
      automatic int id = int'(axi_r[0].id);
      order_rd_part[id][HalfW*(order_rd_beats[id]%2)+:HalfW] = axi_r[0].data;
      if (axi_r[0].resp != AxiRespOkay) order_rd_err[id] = 1'b1;
      order_rd_beats[id]++;
      if (axi_r[0].last) begin
        order_rd_line[id].push_back(order_rd_part[id]);
        order_rd_fail[id].push_back(order_rd_err[id]);
        order_rd_beats[id] = 0;
        order_rd_err[id]   = 1'b0;
      end
    end
  end

  function automatic void order_clear();
    for (int id = 0; id < (1 << AxiIdW); id++) begin
      order_rd_line[id].delete();
      order_rd_fail[id].delete();
    end
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int order_reads_done(int port);
    case (port)
      0:       return g_axi[0].u_axi.reads_done;
      1:       return g_axi[1].u_axi.reads_done;
      2:       return g_axi[2].u_axi.reads_done;
      default: return g_axi[3].u_axi.reads_done;
    endcase
  endfunction

  // The block may hold the younger request until the older read completes,
  // so a missing request after the wait is not an error.
  task automatic order_wait_younger(longint line, int older, output int younger);
    younger = -1;
    for (int n = 0; n < OrderWait && younger < 0; n++) begin
      clocks(1);
      foreach (u_host.jobs[c])
        if (c != older && u_host.jobs[c].line == line &&
            !(u_host.jobs[c].op inside {D2hCleanEvict, D2hDirtyEvict}))
          younger = c;
    end
  endtask

  task automatic order_wait_retired(int cqid);
    int n = 0;
    while (u_host.jobs.exists(cqid)) begin
      clocks(1);
      if (++n > 3000) finish_test($sformatf("CQID %0d never completed", cqid));
    end
  endtask

  // the host answers a request at once with the state its opcode allows
  task automatic order_serve_now(int cqid);
    d2h_req_op_e op = u_host.jobs[cqid].op;
    mesi_e state = (op == D2hRdShared) ? MesiS : (op == D2hRdCurr) ? MesiI : MesiE;
    u_host.script_first(cqid);
    u_host.script_grant(cqid, state);
    if (op != D2hRdCurr) u_host.script_go(cqid);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
  endtask

  task automatic order_send_halves(int cqid);
    u_host.script_grant(cqid, MesiI);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
  endtask

  // position of a line value in the list of values the line held, -1 if none
  function automatic int order_version(line_t values[$], line_t got);
    foreach (values[i]) if (values[i] === got) return i;
    return -1;
  endfunction

  function automatic bit order_take(int id, output line_t value);
    if (order_rd_line[id].size() == 0) begin
      tb_error($sformatf("no read data captured on ID %0d", id));
      return 1'b0;
    end
    value = order_rd_line[id].pop_front();
    if (order_rd_fail[id].pop_front()) begin
      tb_error($sformatf("read on ID %0d returned SLVERR", id));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Older RdCurr, younger read of the same port
  // ===========================================================================

  // Port 0 reads the line non-allocating and then reads it again. A host
  // that answers the younger request first, moves the line to a new value
  // and only then sends the older halves must still see the younger read
  // return a value no older than the older read's.
  task automatic order_read_case(longint line, int id_young, logic [3:0] cache_young,
                                 string what);
    int     older;
    int     younger;
    line_t  values[$];
    line_t  got_old;
    line_t  got_young;
    bit     ok;
    order_clear();

    u_host.hold(line, 1'b1);
    read(0, mk(OrderIdOld, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0010));
    wait_head(line, older);
    check(u_host.jobs[older].op == D2hRdCurr, {what, ": non-allocating miss sent no RdCurr"});
    read(0, mk(id_young, line * LineBytes, 1, 5, AxiBurstIncr, cache_young));
    order_wait_younger(line, older, younger);
    values.push_back(u_host.mem_get(line));

    // younger first, then its completion
    if (younger >= 0) begin
      $display("%s: %s CQID %0d sent while RdCurr CQID %0d is open", what,
               u_host.jobs[younger].op.name(), younger, older);
      order_serve_now(younger);
      order_wait_retired(younger);
      clocks(50);
    end

    // new value in memory, then the older halves
    u_host.script_snoop(line, SnpInv);
    race_wait_snoop(line, "snoop before the older halves");
    u_host.script_host_write(line);
    values.push_back(u_host.mem_get(line));
    order_send_halves(older);
    u_host.hold(line, 1'b0);
    wait_idle();

    ok = order_take(OrderIdOld, got_old);
    ok &= order_take(id_young, got_young);
    if (ok) begin
      int v_old   = order_version(values, got_old);
      int v_young = order_version(values, got_young);
      $display("%s: older read returned value %0d, younger read value %0d", what, v_old,
               v_young);
      check(v_old >= 0 && v_young >= 0, {what, ": a read returned a value the line never held"});
      check(v_young >= v_old,
            $sformatf("%s: younger read returned value %0d, older than the older read's %0d",
                      what, v_young, v_old));
    end
  endtask

  task automatic test_order_read_same_id();
    all_ports_quiet();
    order_read_case(set_line(0, 200, 0), OrderIdOld, 4'b1111, "same ID, allocating");
    order_read_case(set_line(1, 201, 0), OrderIdOld, 4'b0010, "same ID, non-allocating");
  endtask

  task automatic test_order_read_two_ids();
    all_ports_quiet();
    order_read_case(set_line(2, 202, 0), OrderIdNew, 4'b1111, "two IDs, allocating");
    order_read_case(set_line(3, 203, 0), OrderIdNew, 4'b0010, "two IDs, non-allocating");
  endtask

  // ===========================================================================
  // Older RdCurr, younger write of the same port
  // ===========================================================================

  // The AW is presented only after the RdCurr is at the host, so the port
  // has issued the read line first and the write must be served after it.
  task automatic order_write_case(longint line, bit partial, string what);
    int     older;
    int     younger;
    int     done = race_writes_done(0);
    line_t  prior;
    line_t  got_old;
    order_clear();

    u_host.hold(line, 1'b1);
    read(0, mk(OrderIdOld, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0010));
    wait_head(line, older);
    check(u_host.jobs[older].op == D2hRdCurr, {what, ": non-allocating miss sent no RdCurr"});
    prior = u_host.mem_get(line);
    write(0, mk(OrderIdOld, line * LineBytes), partial);
    order_wait_younger(line, older, younger);

    if (younger >= 0) begin
      $display("%s: %s CQID %0d sent while RdCurr CQID %0d is open", what,
               u_host.jobs[younger].op.name(), younger, older);
      order_serve_now(younger);
      race_wait_writes(0, done + 1);
      clocks(20);
    end

    u_host.script_snoop(line, SnpInv);
    race_wait_snoop(line, "snoop before the older halves");
    order_send_halves(older);
    u_host.hold(line, 1'b0);
    wait_idle();

    if (order_take(OrderIdOld, got_old))
      race_check_equal(got_old, prior, {what, ": older read against the line before the write"});
    check(race_errors() == 0, {what, ": SLVERR"});
  endtask

  task automatic test_order_write_after_read();
    all_ports_quiet();
    order_write_case(set_line(0, 204, 0), 1'b1, "partial write");
    order_write_case(set_line(1, 205, 0), 1'b0, "full write");
  endtask

  // ===========================================================================
  // RdCurr outstanding while its line is taken and evicted
  // ===========================================================================

  // Port 0 reads line L of a set full of M lines non-allocating and the host
  // holds the halves. Port 1 writes L, and reads of ports 2 and 3 to other
  // lines of the set then miss until L is the victim. The host model flags
  // an eviction of L while the RdCurr is open.
  task automatic test_order_rdcurr_evict();
    int     set  = 206;
    longint line = set_line(3, set, NumWays);
    int     older;
    int     younger;
    int     evicts;
    int     misses = 0;
    int     done   = race_writes_done(1);
    all_ports_quiet();

    for (int k = 0; k < NumWays; k++) begin
      write(k % NumPorts, mk(k % 16, set_line(3, set, k) * LineBytes), 1'b1);
      wait_idle();
    end

    u_host.hold(line, 1'b1);
    read(0, mk(1, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0010));
    wait_head(line, older);
    check(u_host.jobs[older].op == D2hRdCurr, "non-allocating miss sent no RdCurr");
    write(1, mk(2, line * LineBytes), 1'b0);
    order_wait_younger(line, older, younger);
    if (younger >= 0) begin
      $display("rdcurr_evict: %s CQID %0d sent while RdCurr CQID %0d is open",
               u_host.jobs[younger].op.name(), younger, older);
      order_serve_now(younger);
      race_wait_writes(1, done + 1);
    end

    // misses of other lines until the line is the victim
    evicts = race_evictions(line);
    while (misses < OrderMisses && race_evictions(line) == evicts) begin
      int port  = 2 + misses % 2;
      int reads = order_reads_done(port);
      int n     = 0;
      read(port, mk(3, set_line(3, set, NumWays + 1 + misses) * LineBytes));
      while (order_reads_done(port) == reads) begin
        clocks(1);
        if (++n > 5000) finish_test("rdcurr_evict: a miss of the set did not complete");
      end
      misses++;
    end
    $display("rdcurr_evict: %0d misses, line evicted %0b while its RdCurr was open", misses,
             race_evictions(line) > evicts);

    order_send_halves(older);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == 0, "rdcurr_evict: SLVERR");
  endtask

  // ===========================================================================
  // Hot lines under scarce D2H Request credits
  // ===========================================================================

  // Four ports mix non-allocating reads, allocating reads and writes on 16
  // hot lines and 8 more lines of their set, so misses evict hot lines while
  // RdCurr trackers wait for a D2H Request credit. The host model flags any
  // request and eviction of one line that are open together.
  task automatic test_order_evict_random();
    longint pool[$];
    int     rdcurr = 0;
    int     evicts = 0;
    for (int k = 0; k < 24; k++) pool.push_back(set_line(2, 40, k));
    u_host.grant_lat_min = 4;
    u_host.grant_lat_max = 60;
    u_host.pull_lat_max  = 40;
    u_host.cmp_lat_max   = 40;
    g_axi[0].u_axi.pool = pool;
    g_axi[1].u_axi.pool = pool;
    g_axi[2].u_axi.pool = pool;
    g_axi[3].u_axi.pool = pool;
    g_axi[0].u_axi.one_line = 1'b1;
    g_axi[1].u_axi.one_line = 1'b1;
    g_axi[2].u_axi.one_line = 1'b1;
    g_axi[3].u_axi.one_line = 1'b1;
    g_axi[0].u_axi.rdcurr_pct = 40;
    g_axi[1].u_axi.rdcurr_pct = 40;
    g_axi[2].u_axi.rdcurr_pct = 40;
    g_axi[3].u_axi.rdcurr_pct = 40;
    g_axi[0].u_axi.rand_bursts = 150;
    g_axi[1].u_axi.rand_bursts = 150;
    g_axi[2].u_axi.rand_bursts = 150;
    g_axi[3].u_axi.rand_bursts = 150;

    // credit return stopped for stretches of 100 to 500 cycles
    while (g_axi[0].u_axi.rand_bursts + g_axi[1].u_axi.rand_bursts +
           g_axi[2].u_axi.rand_bursts + g_axi[3].u_axi.rand_bursts > 0) begin
      u_host.d2h_hold_until[0] = cycle + 100 + $urandom % 400;
      clocks(200 + $urandom % 600);
    end
    u_host.d2h_hold_until[0] = 0;
    wait_idle(200000);

    foreach (pool[k]) begin
      rdcurr += u_host.count_op(pool[k], D2hRdCurr);
      evicts += race_evictions(pool[k]);
    end
    $display("evict_random: %0d RdCurr and %0d evictions on the pool", rdcurr, evicts);
    check(rdcurr > 0 && evicts > 0, "evict_random: no RdCurr or no eviction on the pool");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("order_read_same_id", test_order_read_same_id())
  `HWD_TEST("order_read_two_ids", test_order_read_two_ids())
  `HWD_TEST("order_write_after_read", test_order_write_after_read())
  `HWD_TEST("order_rdcurr_evict", test_order_rdcurr_evict())
  `HWD_TEST("order_evict_random", test_order_evict_random())

  localparam string OrderTestNames = {
    " order_read_same_id order_read_two_ids order_write_after_read order_rdcurr_evict",
    " order_evict_random "
  };

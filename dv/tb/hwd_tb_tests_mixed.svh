// =============================================================================
// hwd_tb_tests_mixed.svh : page traffic, flush under it, APB through reset
// =============================================================================

  // ===========================================================================
  // Random bursts on two pages
  // ===========================================================================

  localparam int PageLines = 4096 / LineBytes;

  longint mixed_page[2];

  // burst shape and rate, with plusargs to vary them per seed
  int mixed_narrow = 40;
  int mixed_len    = 16;
  int mixed_gap    = 10;
  int mixed_out    = 12;

  function automatic void mixed_port_knobs(int port);
    case (port)
      0: begin
        g_axi[0].u_axi.narrow_pct = mixed_narrow;
        g_axi[0].u_axi.max_len    = mixed_len;
        g_axi[0].u_axi.gap_pct    = mixed_gap;
        g_axi[0].u_axi.max_out    = mixed_out;
      end
      1: begin
        g_axi[1].u_axi.narrow_pct = mixed_narrow;
        g_axi[1].u_axi.max_len    = mixed_len;
        g_axi[1].u_axi.gap_pct    = mixed_gap;
        g_axi[1].u_axi.max_out    = mixed_out;
      end
      2: begin
        g_axi[2].u_axi.narrow_pct = mixed_narrow;
        g_axi[2].u_axi.max_len    = mixed_len;
        g_axi[2].u_axi.gap_pct    = mixed_gap;
        g_axi[2].u_axi.max_out    = mixed_out;
      end
      default: begin
        g_axi[3].u_axi.narrow_pct = mixed_narrow;
        g_axi[3].u_axi.max_len    = mixed_len;
        g_axi[3].u_axi.gap_pct    = mixed_gap;
        g_axi[3].u_axi.max_out    = mixed_out;
      end
    endcase
  endfunction

  // Two distinct pages of 64 lines, every line of both in the pool of every
  // port. INCR bursts are cut at the page end by the agent. Host accesses to
  // the pages (MIX_CPU) snoop lines away, so read misses keep meeting port
  // hits on the same macros after the first pass over the pages.
  function automatic void mixed_start(int bursts);
    longint pool[$];
    int     cpu_pct = 0;
    void'($value$plusargs("MIX_NARROW=%d", mixed_narrow));
    void'($value$plusargs("MIX_LEN=%d", mixed_len));
    void'($value$plusargs("MIX_GAP=%d", mixed_gap));
    void'($value$plusargs("MIX_OUT=%d", mixed_out));
    void'($value$plusargs("MIX_BURSTS=%d", bursts));
    void'($value$plusargs("MIX_CPU=%d", cpu_pct));
    mixed_page[0] = longint'(PageLines) * longint'(32 + $urandom % 64);
    do mixed_page[1] = longint'(PageLines) * longint'(32 + $urandom % 64);
    while (mixed_page[1] == mixed_page[0]);
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < PageLines; k++) pool.push_back(mixed_page[p] + k);
    for (int p = 0; p < NumPorts; p++) mixed_port_knobs(p);
    u_host.grant_lat_min = 2;
    u_host.grant_lat_max = 30;
    u_host.go_order      = seed % 4;
    u_host.cpu_pool      = pool;
    u_host.cpu_pct       = cpu_pct;
    set_pools(pool, bursts);
  endfunction

  // every line of both pages read whole, each beat checked by the agent
  task automatic mixed_read_back();
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < PageLines; k++)
        read(k % NumPorts, mk(k % 16, (mixed_page[p] + k) * LineBytes));
    wait_idle();
  endtask

  task automatic mixed_end(string what);
    int reads  = 0;
    int writes = 0;
    while (bursts_left() > 0) clocks(100);
    u_host.cpu_pct = 0;
    wait_idle(200000);
    for (int p = 0; p < NumPorts; p++) begin
      reads  += (p == 0) ? g_axi[0].u_axi.reads_done : (p == 1) ? g_axi[1].u_axi.reads_done :
                (p == 2) ? g_axi[2].u_axi.reads_done : g_axi[3].u_axi.reads_done;
      writes += (p == 0) ? g_axi[0].u_axi.writes_done : (p == 1) ? g_axi[1].u_axi.writes_done :
                (p == 2) ? g_axi[2].u_axi.writes_done : g_axi[3].u_axi.writes_done;
      check(port_errors(p) == 0, $sformatf("%s: port %0d returned an error response", what, p));
    end
    $display("%s: pages 0x%0h and 0x%0h, %0d reads, %0d writes, %0d device requests", what,
             mixed_page[0] * LineBytes, mixed_page[1] * LineBytes, reads, writes,
             u_host.jobs_done);
    mixed_read_back();
  endtask

  task automatic test_mixed_pages();
    wait_init();
    mixed_start(400);
    mixed_end("page traffic");
  endtask

  // ===========================================================================
  // Flush by range under page traffic
  // ===========================================================================

  // The state of the range is taken on the edge where irq_o rises for the
  // flush. A refused request retried after that cannot be granted before it.
  bit     mixed_armed;
  bit     mixed_irq_prev;
  longint mixed_done_at;
  longint mixed_range[$];
  bit     mixed_owned_done[longint];
  int     mixed_written_done[longint];

  always @(posedge clk) begin
    if (mixed_armed && irq && !mixed_irq_prev) begin
      mixed_armed   = 1'b0;
      mixed_done_at = cycle;
      foreach (mixed_range[i]) begin
        automatic longint line = mixed_range[i];
        mixed_owned_done[line]   = u_host.dir_get(line) == DirEm;
        mixed_written_done[line] = mon_written.exists(line) ? mon_written[line] : 0;
      end
    end
    mixed_irq_prev = irq;
  end

  function automatic int mixed_owning_requests(longint line);
    return u_host.count_op(line, D2hRdOwn) + u_host.count_op(line, D2hRdOwnNoData) +
           u_host.count_op(line, D2hRdShared);
  endfunction

  task automatic test_mixed_pages_flush();
    longint page;
    longint base_byte;
    longint limit_byte;
    bit     dirty[longint];
    int     written_before[longint];
    int     requests_before[longint];
    int     dirty_count = 0;
    int     lost = 0;
    int     twice = 0;
    int     left_owned = 0;
    int     n = 0;

    wait_init();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);
    mixed_start(1500);
    clocks(1000 + int'($urandom % 2000));
    check(bursts_left() > 0, "page traffic ended before the flush");

    // range registers first, so the snapshot is a few cycles from the start
    page       = mixed_page[$urandom % 2];
    base_byte  = page * LineBytes;
    limit_byte = (page + PageLines - 1) * LineBytes;
    reg_write(RegFlushBaseLo, base_byte[31:0]);
    reg_write(RegFlushBaseHi, 32'(base_byte[51:32]));
    reg_write(RegFlushLimLo, limit_byte[31:0]);
    reg_write(RegFlushLimHi, 32'(limit_byte[51:32]));

    // snapshot at the start
    mixed_range.delete();
    for (int k = 0; k < PageLines; k++) begin
      longint line = page + k;
      mixed_range.push_back(line);
      dirty[line] = u_host.dir_get(line) == DirEm && own_line_dirty(line);
      if (dirty[line]) dirty_count++;
      written_before[line]  = mon_written.exists(line) ? mon_written[line] : 0;
      requests_before[line] = mixed_owning_requests(line);
    end
    mixed_armed = 1'b1;
    reg_write(RegFlushCtrl, 32'h1);
    $display("[%0d] flush of page 0x%0h started, %0d dirty lines in it", cycle, base_byte,
             dirty_count);

    while (mixed_armed) begin
      clocks(1);
      if (++n > 40000) finish_test("flush of the page never raised its interrupt");
    end
    flush_wait(20000);
    check(bursts_left() > 0, "page traffic ended before the flush did");

    // Each dirty line is written back once, plus once for every request that
    // could have made it dirty again after the snapshot. A SnpCur forward
    // leaves the line dirty, so with host accesses only a lost line is counted.
    foreach (mixed_range[i]) begin
      longint line  = mixed_range[i];
      int     w     = mixed_written_done[line] - written_before[line];
      int     later = mixed_owning_requests(line) - requests_before[line];
      if (mixed_owned_done[line]) begin
        left_owned++;
        tb_error($sformatf("line 0x%0h in range still owned when the flush completed", line));
      end
      if (dirty[line] && w == 0) begin
        lost++;
        tb_error($sformatf("line 0x%0h dirty at the start was never written back", line));
      end
      if (dirty[line] && u_host.cpu_pct == 0 && w > 1 + later) begin
        twice++;
        tb_error($sformatf("line 0x%0h dirty at the start was written %0d times, %0d requests after the start",
                           line, w, later));
      end
    end
    $display("[%0d] flush done (interrupt in cycle %0d): %0d dirty, %0d lost, %0d written twice, %0d left owned",
             cycle, mixed_done_at, dirty_count, lost, twice, left_owned);
    check(dirty_count > 0, "no line of the flushed page was dirty at the start");
    reg_write(RegFlushStatus, 32'h2);
    reg_write(RegIrqStatus, 32'h1 << IrqFlush);

    mixed_end("page traffic with a flush");
    check(mon_evict_dup == 0, "a line was evicted twice without a request in between");
  endtask

  // ===========================================================================
  // APB through a reset
  // ===========================================================================

  localparam logic [31:0]         ApbIdReset      = 32'h4844_434F;
  localparam logic [31:0]         ApbVersionReset = 32'h0001_0100;
  localparam logic [ApbAddrW-1:0] ApbUnmapped     = 12'h014;

  // The logic leaves reset on the second edge that samples rst_n high, so an
  // access phase may complete only from the edge after that one.
  int          apb_high_edges;
  int          apb_setup_edges;
  bit          apb_watch;
  logic [31:0] apb_model[logic [ApbAddrW-1:0]];
  int          apb_in_reset;
  int          apb_served_out;
  int          apb_first_out;
  int          apb_held_edges;

  function automatic logic [31:0] apb_mask(logic [ApbAddrW-1:0] addr);
    case (addr)
      RegIrqEnable:   return 32'h0000_0003;
      RegFlushBaseLo: return 32'hffff_ffc0;
      RegFlushLimHi:  return 32'h000f_ffff;
      default:        return 32'hffff_ffff;
    endcase
  endfunction

  function automatic void apb_model_reset();
    apb_model[RegIrqEnable]   = '0;
    apb_model[RegFlushBaseLo] = '0;
    apb_model[RegFlushLimHi]  = '0;
  endfunction

  function automatic void apb_expect(string when);
    logic [31:0] mask = apb_mask(apb_paddr);
    bit          mapped = apb_paddr != ApbUnmapped;
    check(apb_pslverr == !mapped,
          $sformatf("%s: %s of 0x%03h completed with pslverr %0b", when,
                    apb_pwrite ? "write" : "read", apb_paddr, apb_pslverr));
    if (!mapped) return;
    if (apb_pwrite) begin
      if (apb_model.exists(apb_paddr)) apb_model[apb_paddr] = apb_pwdata & mask;
    end else if (apb_paddr == RegId) begin
      check(apb_prdata == ApbIdReset,
            $sformatf("%s: ID reads 0x%08h, expected 0x%08h", when, apb_prdata, ApbIdReset));
    end else if (apb_paddr == RegVersion) begin
      check(apb_prdata == ApbVersionReset,
            $sformatf("%s: VERSION reads 0x%08h, expected 0x%08h", when, apb_prdata,
                      ApbVersionReset));
    end else if (apb_model.exists(apb_paddr)) begin
      check((apb_prdata & mask) == apb_model[apb_paddr],
            $sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", when, apb_paddr,
                      apb_prdata, apb_model[apb_paddr]));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_high_edges = 0;
      apb_model_reset();
    end else if (apb_high_edges < 1000) begin
      apb_high_edges++;
    end
    if (apb_watch && apb_psel) begin
      if (!apb_penable) begin
        apb_setup_edges = apb_high_edges;
      end else if (apb_high_edges <= 2) begin
        apb_held_edges++;
        if (apb_pready) begin
          apb_in_reset++;
          tb_error($sformatf("%s of 0x%03h completed in reset, rst_ni sampled high on %0d edges",
                             apb_pwrite ? "write" : "read", apb_paddr, apb_high_edges));
        end
      end else if (!apb_pready) begin
        tb_error($sformatf("%s of 0x%03h waits %0d edges after rst_ni was sampled high",
                           apb_pwrite ? "write" : "read", apb_paddr, apb_high_edges));
      end else begin
        apb_served_out++;
        if (apb_setup_edges == 2 && apb_high_edges == 3) apb_first_out++;
        apb_expect($sformatf("%0d edges after rst_ni was sampled high", apb_high_edges));
      end
    end
  end

  // Back-to-back transfers from the current edge, each setup phase right after
  // the access phase before it. The master is not reset with the block.
  task automatic apb_run(apb_req_t list[$]);
    int n;
    foreach (list[i]) begin
      apb_psel    <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite  <= list[i].write;
      apb_paddr   <= list[i].addr;
      apb_pwdata  <= list[i].data;
      @(posedge clk);
      apb_penable <= 1'b1;
      n = 0;
      do begin
        @(posedge clk);
        if (++n > 1000) finish_test($sformatf("APB transfer to 0x%03h never completed",
                                              list[i].addr));
      end while (!apb_pready);
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  function automatic apb_req_t apb_req(bit write, logic [ApbAddrW-1:0] addr,
                                       logic [31:0] data = '0);
    apb_req_t r;
    r.write = write;
    r.addr  = addr;
    r.data  = data;
    return r;
  endfunction

  function automatic apb_req_t apb_random_req();
    logic [ApbAddrW-1:0] addrs[6] = '{RegId, RegVersion, RegIrqEnable, RegFlushBaseLo,
                                      RegFlushLimHi, ApbUnmapped};
    logic [ApbAddrW-1:0] addr = addrs[$urandom % 6];
    bit                  write = (addr != RegId && addr != RegVersion) && ($urandom % 2);
    logic [31:0]         data = (addr == RegIrqEnable) ? 32'($urandom % 3 + 1) : $urandom;
    return apb_req(write, addr, data);
  endfunction

  // every register of the model read back once the port is quiet
  task automatic apb_read_back(string what);
    foreach (apb_model[addr]) begin
      logic [31:0] value;
      reg_read(addr, value);
      check((value & apb_mask(addr)) == apb_model[addr],
            $sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value,
                      apb_model[addr]));
    end
  endtask

  task automatic apb_set_registers();
    reg_write(RegIrqEnable, 32'h2);
    reg_write(RegFlushBaseLo, 32'h1357_9bc0);
    reg_write(RegFlushLimHi, 32'h000a_5a5a);
    apb_model[RegIrqEnable]   = 32'h2;
    apb_model[RegFlushBaseLo] = 32'h1357_9bc0;
    apb_model[RegFlushLimHi]  = 32'h000a_5a5a;
  endtask

  task automatic test_reset_apb_stream();
    apb_req_t list[$];
    int       served;
    int       held;

    wait_init();
    apb_model_reset();
    apb_watch = 1'b1;

    // Stream through the reset, started 2 to 7 edges before rst_ni falls, so
    // the fall lands in setup and access phases at several points of a cycle.
    for (int round = 0; round < 12; round++) begin
      apb_set_registers();
      list.delete();
      list.push_back(apb_req(1'b1, RegIrqEnable, 32'h3));
      for (int k = 0; k < 23; k++) list.push_back(apb_random_req());
      list.push_back(apb_req(1'b0, RegIrqEnable));
      served = apb_served_out;
      held   = apb_held_edges;
      @(posedge clk);
      fork
        apb_run(list);
        begin
          clocks(2 + round % 6);
          reset_block(4, 1 + 4 * (round % 3));
        end
      join
      check(apb_held_edges > held, $sformatf("stream %0d: no access phase met the reset", round));
      check(apb_served_out > served, $sformatf("stream %0d: no transfer served after the reset",
                                               round));
      clocks(4);
      apb_read_back($sformatf("after stream %0d", round));
    end

    // A quiet port through the reset, then back-to-back transfers whose first
    // setup phase starts from 3 edges before the release to 3 after it.
    for (int start = -3; start <= 3; start++) begin
      for (int first = 0; first < 3; first++) begin
        apb_set_registers();
        list.delete();
        case (first)
          0: list.push_back(apb_req(1'b0, RegId));
          1: list.push_back(apb_req(1'b1, RegIrqEnable, 32'h3));
          default: list.push_back(apb_req(1'b0, RegVersion));
        endcase
        list.push_back(apb_req(1'b0, RegIrqEnable));
        list.push_back(apb_req(1'b1, RegFlushBaseLo, $urandom));
        list.push_back(apb_req(1'b0, RegId));
        list.push_back(apb_req(1'b0, RegFlushBaseLo));
        list.push_back(apb_req(1'b0, ApbUnmapped));
        @(posedge clk);
        fork
          reset_block(4, 3);
          begin
            clocks(4 + start);
            apb_run(list);
          end
        join
        clocks(4);
        apb_read_back($sformatf("after a first transfer %0d edges from the release", start));
      end
    end

    $display("APB through reset: %0d transfers served out of reset, %0d completed in reset, %0d set up in the last synchronizer cycle",
             apb_served_out, apb_in_reset, apb_first_out);
    check(apb_first_out >= 3, $sformatf("%0d transfers set up in the last synchronizer cycle, expected 3",
                                        apb_first_out));
    apb_watch = 1'b0;
    wait_init();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("mixed_pages", test_mixed_pages())
  `HWD_TEST("mixed_pages_flush", test_mixed_pages_flush())
  `HWD_TEST("reset_apb_stream", test_reset_apb_stream())

  localparam string MixedTestNames = " mixed_pages mixed_pages_flush reset_apb_stream ";

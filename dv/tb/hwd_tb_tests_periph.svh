// =============================================================================
// hwd_tb_tests_periph.svh : top-level test programs, control, flush, errors and use cases
// =============================================================================

  // ===========================================================================
  // Link and port monitors
  // ===========================================================================

  localparam longint Forever = 64'h7fff_ffff_ffff_ffff;

  longint mon_d2h_count;
  longint mon_evicts[longint];
  int     mon_evict_dup;
  longint mon_victim_line[int];
  longint mon_uqid_line[int];
  longint mon_rsp_at[int];
  longint mon_cmp_at[longint];
  int     mon_written[longint];
  longint mon_req_first[longint];
  longint mon_irq_rise;
  bit     mon_irq_prev;
  int     mon_irq_in_init;
  longint mon_credit_first;
  longint mon_ready_first;
  longint mon_accept_first;
  bit     mon_half_on;
  longint mon_half_at[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_credit_first = Forever;
      mon_ready_first  = Forever;
      mon_accept_first = Forever;
      mon_evicts.delete();
    end else begin
      if (mon_credit_first == Forever && (h2d_req_credit || h2d_rsp_credit || |h2d_data_credit))
        mon_credit_first = cycle;
      if (mon_ready_first == Forever && (|axi_ar_ready || |axi_aw_ready || |axi_w_ready))
        mon_ready_first = cycle;
      if (mon_accept_first == Forever && (|(axi_ar_valid & axi_ar_ready) ||
                                          |(axi_aw_valid & axi_aw_ready) ||
                                          |(axi_w_valid & axi_w_ready)))
        mon_accept_first = cycle;
    end
    if (irq && (!rst_n || mon_credit_first == Forever)) mon_irq_in_init++;
    if (irq && !mon_irq_prev) mon_irq_rise = cycle;
    mon_irq_prev = irq;

    // device requests and evictions
    if (d2h_req_valid || d2h_rsp_valid || d2h_data_valid) mon_d2h_count++;
    if (d2h_req_valid) begin
      automatic longint line = longint'(d2h_req.addr);
      if (d2h_req.opcode inside {D2hCleanEvict, D2hDirtyEvict}) begin
        mon_victim_line[int'(d2h_req.cqid)] = line;
        mon_evicts[line] = mon_evicts.exists(line) ? mon_evicts[line] + 1 : 1;
        if (mon_evicts[line] > 1) begin
          mon_evict_dup++;
          $display("[%0d] line 0x%0h evicted again without a request in between", cycle, line);
        end
      end else if (d2h_req.opcode != D2hRdCurr) begin
        mon_evicts[line] = 0;
        if (!mon_req_first.exists(line)) mon_req_first[line] = cycle;
      end
    end

    // identifiers of snoops and pulls
    if (h2d_req_valid) mon_uqid_line[int'(h2d_req.uqid)] = longint'(h2d_req.addr);
    if (h2d_rsp_valid && mon_victim_line.exists(int'(h2d_rsp.cqid))) begin
      if (h2d_rsp.opcode == H2dWritePull)
        mon_uqid_line[int'(h2d_rsp.uqid)] = mon_victim_line[int'(h2d_rsp.cqid)];
      if (h2d_rsp.opcode == H2dCmp) mon_cmp_at[mon_victim_line[int'(h2d_rsp.cqid)]] = cycle;
    end
    if (d2h_rsp_valid) mon_rsp_at[int'(d2h_rsp.uqid)] = cycle;
    if (d2h_data_valid && d2h_data.be != '0 && mon_uqid_line.exists(int'(d2h_data.uqid))) begin
      automatic longint line = mon_uqid_line[int'(d2h_data.uqid)];
      mon_written[line] = mon_written.exists(line) ? mon_written[line] + 1 : 1;
    end

    // H2D Data halves for the streaming figure
    if (mon_half_on)
      for (int l = 0; l < NumDataLanes; l++) if (h2d_data_valid[l]) mon_half_at.push_back(cycle);
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  // One process drives APB for every test. Test code queues its accesses and
  // waits for them, which keeps the bus timing out of each test's coroutine.
  typedef struct {
    bit                  write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0]         data;
  } apb_req_t;

  apb_req_t    apb_queue[$];
  logic [31:0] apb_result[int];
  logic        apb_error[int];
  int          apb_issued;
  int          apb_served;

  initial begin
    forever begin
      apb_req_t    req;
      logic [31:0] data;
      logic        slverr;
      wait (apb_queue.size() > 0);
      req = apb_queue.pop_front();
      apb_access(req.write, req.addr, req.data, data, slverr);
      apb_result[apb_served] = data;
      apb_error[apb_served]  = slverr;
      apb_served++;
    end
  end

  task automatic reg_access(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    int       ticket = apb_issued;
    apb_req_t req;
    req.write = write;
    req.addr  = addr;
    req.data  = wdata;
    apb_issued++;
    apb_queue.push_back(req);
    wait (apb_served > ticket);
    rdata  = apb_result[ticket];
    slverr = apb_error[ticket];
  endtask

  task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic slverr;
    reg_access(1'b0, addr, '0, data, slverr);
    check(!slverr, $sformatf("pslverr on a read of register 0x%03h", addr));
  endtask

  task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic        slverr;
    reg_access(1'b1, addr, data, unused, slverr);
    check(!slverr, $sformatf("pslverr on a write of register 0x%03h", addr));
  endtask

  task automatic reg_expect(logic [ApbAddrW-1:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data == value, $sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what,
                                   addr, data, value));
  endtask

  task automatic wait_init();
    logic [31:0] value;
    int          n = 0;
    do begin
      reg_read(RegStatus, value);
      if (++n > 1000) finish_test("STATUS.init_done never set");
    end while (!value[0]);
  endtask

  function automatic logic [31:0] occ_value(int snoops, int victims);
    return (32'(victims) << 16) | 32'(snoops);
  endfunction

  // ===========================================================================
  // Link credit and traffic helpers
  // ===========================================================================

  // Withholds D2H Response credits and spends the ones the block holds on
  // snoops to idle lines, so later snoops keep their slots.
  task automatic spend_rsp_credits(int set);
    int n = 0;
    u_host.d2h_hold_until[1] = Forever;
    while (u_host.d2h_given[1] > 0) begin
      snoop_and_check(set_line(3, set, 40 + n), SnpCur, RspIHitI, "credit spending snoop");
      n++;
    end
  endtask

  // Withholds D2H Request credits and spends the ones the block holds on read misses.
  task automatic spend_req_credits(int set);
    int n = 0;
    u_host.d2h_hold_until[0] = Forever;
    while (u_host.d2h_given[0] > 0) begin
      read_line(n % NumPorts, set_line(3, set, 40 + n));
      n++;
    end
  endtask

  task automatic wait_jobs(int count, int limit);
    int n = 0;
    while (u_host.jobs.size() < count) begin
      clocks(1);
      if (++n > limit)
        finish_test($sformatf("host saw %0d requests, expected %0d", u_host.jobs.size(), count));
    end
  endtask

  task automatic wait_snoops_sent(int count, int limit);
    int n = 0;
    while (u_host.snp_sent_count < count) begin
      clocks(1);
      if (++n > limit) finish_test("snoops were not sent");
    end
  endtask

  function automatic int port_done(int port);
    case (port)
      0: return g_axi[0].u_axi.reads_done + g_axi[0].u_axi.writes_done;
      1: return g_axi[1].u_axi.reads_done + g_axi[1].u_axi.writes_done;
      2: return g_axi[2].u_axi.reads_done + g_axi[2].u_axi.writes_done;
      default: return g_axi[3].u_axi.reads_done + g_axi[3].u_axi.writes_done;
    endcase
  endfunction

  function automatic int port_errors(int port);
    case (port)
      0: return g_axi[0].u_axi.rd_errors + g_axi[0].u_axi.wr_errors;
      1: return g_axi[1].u_axi.rd_errors + g_axi[1].u_axi.wr_errors;
      2: return g_axi[2].u_axi.rd_errors + g_axi[2].u_axi.wr_errors;
      default: return g_axi[3].u_axi.rd_errors + g_axi[3].u_axi.wr_errors;
    endcase
  endfunction

  function automatic longint port_latency(int port);
    case (port)
      0: return g_axi[0].u_axi.last_rd_latency;
      1: return g_axi[1].u_axi.last_rd_latency;
      2: return g_axi[2].u_axi.last_rd_latency;
      default: return g_axi[3].u_axi.last_rd_latency;
    endcase
  endfunction

  function automatic void set_pools(longint pool[$], int bursts);
    g_axi[0].u_axi.pool = pool;
    g_axi[1].u_axi.pool = pool;
    g_axi[2].u_axi.pool = pool;
    g_axi[3].u_axi.pool = pool;
    g_axi[0].u_axi.rand_bursts = bursts;
    g_axi[1].u_axi.rand_bursts = bursts;
    g_axi[2].u_axi.rand_bursts = bursts;
    g_axi[3].u_axi.rand_bursts = bursts;
  endfunction

  function automatic int bursts_left();
    return g_axi[0].u_axi.rand_bursts + g_axi[1].u_axi.rand_bursts +
           g_axi[2].u_axi.rand_bursts + g_axi[3].u_axi.rand_bursts;
  endfunction

  // normal traffic on every port after an error, then a clean error log
  task automatic traffic_after_error(int set);
    logic [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      read(p, mk(1, set_line(p, set, 0) * LineBytes));
      write(p, mk(2, set_line(p, set, 1) * LineBytes), 1'b1);
    end
    wait_idle();
    for (int p = 0; p < NumPorts; p++) read(p, mk(3, set_line(p, set, 1) * LineBytes));
    u_host.script_snoop(set_line(0, set, 1), SnpData);
    wait_idle();
    for (int p = 0; p < NumPorts; p++)
      check(port_errors(p) == 0, $sformatf("port %0d returned an error response", p));
    reg_expect(RegErrStatus, 0, "error log after normal traffic");
    reg_expect(RegErrCount, 0, "error count after normal traffic");
    check(u_host.h2d_cred[0] == H2dReqDepth && u_host.h2d_cred[1] == H2dRspDepth &&
          u_host.h2d_cred[2] == H2dLaneDepth && u_host.h2d_cred[3] == H2dLaneDepth,
          $sformatf("host holds H2D credits %0d %0d %0d %0d after traffic, expected full depth",
                    u_host.h2d_cred[0], u_host.h2d_cred[1], u_host.h2d_cred[2],
                    u_host.h2d_cred[3]));
  endtask

  // ===========================================================================
  // Error log checks
  // ===========================================================================

  function automatic h2d_rsp_t rsp_msg(h2d_rsp_op_e op, mesi_e state, int cqid, int uqid);
    h2d_rsp_t m;
    m.opcode = op;
    m.state  = state;
    m.cqid   = cqid_t'(cqid);
    m.uqid   = uqid_t'(uqid);
    return m;
  endfunction

  function automatic h2d_data_t half_msg(int cqid, int half);
    h2d_data_t m;
    m.cqid = cqid_t'(cqid);
    m.half = half[0];
    for (int k = 0; k < HalfW / 32; k++) m.data[32*k+:32] = $urandom;
    return m;
  endfunction

  function automatic h2d_req_t snoop_msg(h2d_req_op_e op, longint line, int uqid);
    h2d_req_t m;
    m.opcode = op;
    m.uqid   = uqid_t'(uqid);
    m.addr   = line_addr_t'(line);
    return m;
  endfunction

  task automatic error_setup();
    wait_init();
    clocks(50);
    reg_write(RegIrqEnable, 32'h1);
    reg_expect(RegErrStatus, 0, "error log before the test");
  endtask

  // checks the log after the errors of a test, then clears it
  task automatic error_expect(err_class_e cls, int count, int cqid, int uqid);
    logic [31:0] value;
    clocks(20);
    reg_expect(RegErrStatus, 32'h1 << cls, $sformatf("ERR_STATUS after %s", cls.name()));
    reg_expect(RegErrFirst, {1'b1, 27'b0, cls}, $sformatf("ERR_FIRST after %s", cls.name()));
    reg_expect(RegErrFirstId, (32'(uqid) << 16) | 32'(cqid),
               $sformatf("ERR_FIRST_ID after %s", cls.name()));
    reg_expect(RegErrCount, count, $sformatf("ERR_COUNT after %s", cls.name()));
    reg_read(RegStatus, value);
    check(value[2], "STATUS.error is clear with an error logged");
    reg_read(RegIrqStatus, value);
    check(value[IrqErr], "IRQ_STATUS.error is clear with an error logged");
    check(irq, "irq_o is low with the error interrupt pending and enabled");

    reg_write(RegErrStatus, 32'h0);
    reg_expect(RegErrStatus, 32'h1 << cls, "ERR_STATUS after writing 0");
    reg_write(RegErrStatus, 32'h1 << cls);
    reg_expect(RegErrStatus, 0, "ERR_STATUS after its bit was cleared");
    reg_expect(RegErrFirst, 0, "ERR_FIRST after ERR_STATUS became clear");
    reg_expect(RegErrFirstId, 0, "ERR_FIRST_ID after ERR_STATUS became clear");
    reg_write(RegErrCount, 32'h5a5a_0001);
    reg_expect(RegErrCount, 0, "ERR_COUNT after a write");
    reg_write(RegIrqStatus, 32'h1 << IrqErr);
    clocks(2);
    check(!irq, "irq_o stayed high after IRQ_STATUS was cleared");
    reg_read(RegStatus, value);
    check(!value[2], "STATUS.error still set with ERR_STATUS clear");
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================

  function automatic bit is_mapped(logic [ApbAddrW-1:0] addr, logic [ApbAddrW-1:0] mapped[$]);
    foreach (mapped[i]) if (mapped[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_reg_map();
    logic [ApbAddrW-1:0] mapped[$] = '{RegId, RegVersion, RegStatus, RegOccTrk, RegOccSnpVb,
                                       RegFlushBaseLo, RegFlushBaseHi, RegFlushLimLo,
                                       RegFlushLimHi, RegFlushCtrl, RegFlushStatus,
                                       RegErrStatus, RegErrFirst, RegErrFirstId, RegErrCount,
                                       RegIrqEnable, RegIrqStatus, RegPortCtrl};
    logic [31:0]         reset_value[$] = '{IdValue, VersionValue, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                                            0, 0, 0, 0, 0, 0, 0};
    logic [ApbAddrW-1:0] unmapped[$] = '{12'h014, 12'h018, 12'h01C, 12'h038, 12'h03C,
                                         12'h058, 12'h05C, 12'h064, 12'h100, 12'h400,
                                         12'h800, 12'hFFC};
    logic [31:0]         snapshot[$];
    logic [31:0]         value;
    logic [31:0]         data;
    logic                slverr;
    longint              start = cycle;
    longint              init_at;
    longint              zero_last = cycle;
    int                  n;

    // reset values, read while the arrays initialize
    foreach (mapped[i]) begin
      reg_read(mapped[i], value);
      if (mapped[i] == RegStatus) begin
        check(value == 0, $sformatf("STATUS reads 0x%08h during initialization", value));
        zero_last = cycle;
      end else begin
        check(value == reset_value[i], $sformatf("register 0x%03h resets to 0x%08h, expected 0x%08h",
                                                 mapped[i], value, reset_value[i]));
      end
    end

    // initialization time
    n = 0;
    do begin
      reg_read(RegStatus, value);
      if (!value[0]) zero_last = cycle;
      if (++n > 1000) finish_test("STATUS.init_done never set");
    end while (!value[0]);
    init_at = cycle;
    $display("init_done read 1 %0d cycles after the internal reset release", init_at - start);
    check(init_at - start >= 250 && init_at - start <= 300,
          $sformatf("initialization took %0d cycles, expected about 256", init_at - start));
    check(value == 32'h1, $sformatf("STATUS reads 0x%08h after initialization", value));
    check(mon_ready_first > zero_last,
          $sformatf("an AXI ready was high in cycle %0d, STATUS.init_done read 0 in cycle %0d",
                    mon_ready_first, zero_last));
    check(mon_credit_first > zero_last,
          $sformatf("first H2D credit in cycle %0d, STATUS.init_done read 0 in cycle %0d",
                    mon_credit_first, zero_last));

    // read-only registers ignore writes
    foreach (mapped[i]) begin
      if (mapped[i] inside {RegId, RegVersion, RegStatus, RegOccTrk, RegOccSnpVb, RegErrFirst,
                            RegErrFirstId}) begin
        reg_write(mapped[i], 32'hffff_ffff);
        reg_expect(mapped[i], (mapped[i] == RegStatus) ? 32'h1 : reset_value[i],
                   "read-only register after a write");
      end
    end

    // flush range registers
    foreach (mapped[i]) begin
      if (mapped[i] inside {RegFlushBaseLo, RegFlushBaseHi, RegFlushLimLo, RegFlushLimHi}) begin
        for (int k = 0; k < 3; k++) begin
          logic [31:0] pattern = (k == 0) ? 32'hffff_ffff : (k == 1) ? 32'ha5a5_5a5a : $urandom;
          logic [31:0] mask = (mapped[i] inside {RegFlushBaseLo, RegFlushLimLo}) ? 32'hffff_ffc0
                                                                                 : 32'h000f_ffff;
          reg_write(mapped[i], pattern);
          reg_read(mapped[i], value);
          check((value & mask) == (pattern & mask),
                $sformatf("register 0x%03h reads 0x%08h after writing 0x%08h", mapped[i], value,
                          pattern));
          // bits 5:0 of a low word are ignored, so either reading is accepted
          if (mask == 32'h000f_ffff)
            check((value & ~mask) == 0,
                  $sformatf("reserved bits of register 0x%03h read 0x%08h", mapped[i], value));
          else
            check((value[5:0] == 0) || (value[5:0] == pattern[5:0]),
                  $sformatf("ignored bits of register 0x%03h read 0x%02h", mapped[i], value[5:0]));
        end
      end
    end

    // FLUSH_CTRL without start, then an empty range
    reg_write(RegFlushCtrl, 32'h2);
    reg_expect(RegFlushCtrl, 0, "FLUSH_CTRL");
    clocks(20);
    reg_expect(RegFlushStatus, 0, "FLUSH_STATUS after a write without start");
    reg_write(RegFlushBaseLo, 32'h0000_2000);
    reg_write(RegFlushBaseHi, 32'h0);
    reg_write(RegFlushLimLo, 32'h0000_1000);
    reg_write(RegFlushLimHi, 32'h0);
    reg_write(RegFlushCtrl, 32'h1);
    reg_expect(RegFlushCtrl, 0, "FLUSH_CTRL after a start");
    n = 0;
    do begin
      reg_read(RegFlushStatus, value);
      n++;
    end while (value != 32'h2 && n < 200);
    $display("empty-range flush: FLUSH_STATUS 0x%08h after %0d register reads", value, n);
    check(value == 32'h2, "empty-range flush never completed");
    reg_expect(RegStatus, 32'h1, "STATUS after the empty flush");
    reg_expect(RegIrqStatus, 32'h1 << IrqFlush, "IRQ_STATUS after a flush");
    check(!irq, "irq_o high with every interrupt disabled");
    reg_write(RegIrqEnable, 32'hffff_ffff);
    reg_expect(RegIrqEnable, 32'h3, "IRQ_ENABLE after writing all ones");
    clocks(2);
    check(irq, "irq_o low with the flush interrupt pending and enabled");
    reg_write(RegIrqEnable, 32'h1);
    clocks(2);
    check(!irq, "irq_o high with the flush interrupt disabled");
    reg_write(RegIrqEnable, 32'h2);
    reg_write(RegFlushStatus, 32'h1);
    reg_expect(RegFlushStatus, 32'h2, "FLUSH_STATUS after writing 1 to busy");
    reg_write(RegFlushStatus, 32'h2);
    reg_expect(RegFlushStatus, 32'h0, "FLUSH_STATUS after clearing done");
    reg_expect(RegIrqStatus, 32'h1 << IrqFlush, "IRQ_STATUS after clearing FLUSH_STATUS.done");
    reg_write(RegIrqStatus, 32'h1);
    reg_expect(RegIrqStatus, 32'h1 << IrqFlush, "IRQ_STATUS after writing 1 to the other bit");
    reg_write(RegIrqStatus, 32'h2);
    reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS after clearing the flush bit");
    clocks(2);
    check(!irq, "irq_o high after IRQ_STATUS was cleared");

    // error log: W1C status, first error, count cleared on write
    reg_write(RegIrqEnable, 32'h1);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, 7, 12'h4a5));
    clocks(30);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dWritePull, MesiI, 100, 12'h0b1));
    clocks(30);
    reg_expect(RegErrStatus, 32'h1, "ERR_STATUS after two response CQID errors");
    reg_expect(RegErrFirst, 32'h8000_0000, "ERR_FIRST");
    reg_expect(RegErrFirstId, 32'h04a5_0007, "ERR_FIRST_ID");
    reg_expect(RegErrCount, 2, "ERR_COUNT");
    reg_expect(RegStatus, 32'h5, "STATUS with an error logged");
    check(irq, "irq_o low with the error interrupt pending and enabled");
    reg_write(RegErrCount, 32'h0);
    reg_expect(RegErrCount, 0, "ERR_COUNT after writing 0");
    reg_expect(RegErrStatus, 32'h1, "ERR_STATUS after clearing the count");
    reg_write(RegErrStatus, 32'hffff_f000);
    reg_expect(RegErrStatus, 32'h1, "ERR_STATUS after writing only reserved bits");
    reg_write(RegErrStatus, 32'h1);
    reg_expect(RegErrStatus, 0, "ERR_STATUS after W1C");
    reg_expect(RegErrFirst, 0, "ERR_FIRST after the status cleared");
    reg_expect(RegErrFirstId, 0, "ERR_FIRST_ID after the status cleared");
    u_host.inject_rsp_q.push_back(rsp_msg(H2dCmp, MesiI, 33, 12'h0c3));
    clocks(30);
    reg_expect(RegErrFirst, 32'h8000_0000, "ERR_FIRST of a new first error");
    reg_expect(RegErrFirstId, 32'h00c3_0021, "ERR_FIRST_ID of a new first error");
    reg_expect(RegErrCount, 1, "ERR_COUNT of a new first error");
    reg_write(RegErrStatus, 32'h1);
    reg_write(RegErrCount, 32'h0);
    reg_write(RegIrqStatus, 32'h3);

    // unmapped offsets and the ignored low address bits
    foreach (mapped[i]) begin
      reg_read(mapped[i], value);
      snapshot.push_back(value);
    end
    for (int k = 0; k < 8; k++) begin
      logic [ApbAddrW-1:0] addr;
      do addr = ApbAddrW'($urandom) & ~12'h3;
      while (is_mapped(addr, mapped));
      unmapped.push_back(addr);
    end
    foreach (unmapped[i]) begin
      reg_access(1'b0, unmapped[i], '0, data, slverr);
      check(slverr && data == 0, $sformatf("read of unmapped 0x%03h: pslverr %0b data 0x%08h",
                                           unmapped[i], slverr, data));
      reg_access(1'b1, unmapped[i], 32'hffff_ffff, data, slverr);
      check(slverr, $sformatf("write of unmapped 0x%03h completed without pslverr",
                              unmapped[i]));
    end
    foreach (mapped[i])
      reg_expect(mapped[i], snapshot[i], "mapped register after unmapped writes");
    reg_access(1'b0, RegId | 12'h3, '0, data, slverr);
    check(!slverr && data == IdValue, $sformatf("ID at offset 0x003 read 0x%08h", data));
    reg_access(1'b0, RegVersion | 12'h2, '0, data, slverr);
    check(!slverr && data == VersionValue, $sformatf("VERSION at offset 0x006 read 0x%08h", data));
    check(irq == 1'b0, "irq_o high with nothing pending");
  endtask

  // occupancy under a known load
  task automatic test_reg_occupancy();
    longint victim;
    int     vcqid;
    int     held = 0;
    int     base_jobs;
    int     sent;
    wait_init();
    all_ports_quiet();
    reg_expect(RegOccTrk, 0, "OCC_TRK idle");
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB idle");

    // one victim entry whose WritePull is withheld
    u_host.hold_pull = 1'b1;
    make_victim(140, 0, victim, vcqid);
    reg_expect(RegOccSnpVb, occ_value(0, 1), "OCC_SNP_VB with one victim waiting");

    // the write that made the victim may still be open at the host
    while (!(g_axi[0].u_axi.idle() && g_axi[1].u_axi.idle() && g_axi[2].u_axi.idle() &&
             g_axi[3].u_axi.idle())) begin
      clocks(1);
    end
    clocks(20);
    base_jobs = u_host.jobs.size();

    // trackers of held reads and writes in every bank
    for (int k = 0; k < 13; k++) begin
      longint line = set_line(k % NumBanks, 141 + k, 0);
      u_host.hold(line, 1'b1);
      if (k < 10) read(k % NumPorts, mk(k, line * LineBytes));
      else write(k % NumPorts, mk(k, line * LineBytes), k[0]);
      held++;
    end
    wait_jobs(base_jobs + held, 3000);
    clocks(20);
    reg_expect(RegOccTrk, held, "OCC_TRK with held requests");

    // snoop slots held by withheld D2H Response credits
    spend_rsp_credits(160);
    sent = u_host.snp_sent_count;
    for (int k = 0; k < 5; k++) u_host.script_snoop(set_line(k % NumBanks, 161, 20 + k), SnpInv);
    wait_snoops_sent(sent + 5, 2000);
    clocks(60);
    reg_expect(RegOccSnpVb, occ_value(5, 1), "OCC_SNP_VB with five snoops and one victim");
    reg_expect(RegOccTrk, held, "OCC_TRK with snoops waiting");

    // release everything
    u_host.d2h_hold_until[1] = 0;
    u_host.hold_pull = 1'b0;
    for (int k = 0; k < 13; k++) u_host.hold(set_line(k % NumBanks, 141 + k, 0), 1'b0);
    wait_idle();
    reg_expect(RegOccTrk, 0, "OCC_TRK after the load drained");
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB after the load drained");
  endtask

  // ===========================================================================
  // Flush
  // ===========================================================================

  // the tests' range: every line whose tag is 1 to 16 (set_line k from 0 to 15)
  localparam longint RangeBase  = longint'(1) << (BankW + SetW);
  localparam longint RangeLimit = (longint'(17) << (BankW + SetW)) - 1;

  localparam int     RangeTags  = 16;

  function automatic bit in_range(longint line);
    return line >= RangeBase && line <= RangeLimit;
  endfunction

  // A set past the configured count takes a later tag of the range instead
  // of a tag above it, so the line stays inside the range in a small build.
  function automatic longint range_line(int bank, int set);
    return set_line(bank, set % NumSets, (set / NumSets) % RangeTags);
  endfunction

  task automatic flush_start(bit all, longint base, longint limit);
    longint base_byte  = base * LineBytes;
    longint limit_byte = limit * LineBytes;
    reg_write(RegFlushBaseLo, base_byte[31:0]);
    reg_write(RegFlushBaseHi, 32'(base_byte[51:32]));
    reg_write(RegFlushLimLo, limit_byte[31:0]);
    reg_write(RegFlushLimHi, 32'(limit_byte[51:32]));
    reg_write(RegFlushCtrl, {30'b0, all, 1'b1});
  endtask

  task automatic flush_expect_busy(string what);
    logic [31:0] value;
    reg_read(RegFlushStatus, value);
    check(value == 32'h1, $sformatf("%s: FLUSH_STATUS reads 0x%08h, expected busy", what, value));
    reg_read(RegStatus, value);
    check(value[1], $sformatf("%s: STATUS.flush_busy is clear", what));
  endtask

  task automatic flush_wait(int limit);
    logic [31:0] value;
    int          n = 0;
    logic [31:0] later;
    do begin
      reg_read(RegFlushStatus, value);
      if (++n > limit) finish_test($sformatf("flush never completed, FLUSH_STATUS 0x%08h", value));
    end while (value[0]);
    clocks(4);
    reg_read(RegFlushStatus, later);
    $display("[%0d] flush ended: FLUSH_STATUS 0x%08h when busy fell, 0x%08h after 4 cycles",
             cycle, value, later);
    check(value == 32'h2, $sformatf("FLUSH_STATUS reads 0x%08h when busy falls", value));
    check(later == 32'h2, $sformatf("FLUSH_STATUS reads 0x%08h after the flush", later));
  endtask

  function automatic int release_cmps(longint keep);
    int n = 0;
    foreach (u_host.jobs[c]) begin
      if (u_host.is_evict(u_host.jobs[c].op) && u_host.jobs[c].data_seen &&
          u_host.jobs[c].line != keep && u_host.jobs[c].cmp_at == Forever) begin
        u_host.script_cmp(c);
        if (u_host.trace) $display("[%0d] Cmp released for CQID %0d", cycle, c);
        n++;
      end
    end
    return n;
  endfunction

  function automatic int job_of(longint line);
    foreach (u_host.jobs[c]) if (u_host.jobs[c].line == line) return c;
    return -1;
  endfunction

  function automatic bit only_pulled_evictions();
    foreach (u_host.jobs[c])
      if (!u_host.is_evict(u_host.jobs[c].op) || !u_host.jobs[c].data_seen) return 1'b0;
    return 1'b1;
  endfunction

  // Releases the held Cmps in rounds, keeping one back, until no eviction has
  // appeared for longer than two walks of the sets, and checks that the flush
  // stays busy while that Cmp is missing. The rest of the flush then runs with
  // Cmps answered at once, because the walk may wait for the held eviction.
  task automatic flush_finish_cmps(longint keep_hint);
    longint keep = keep_hint;
    longint last_cmp = -1;
    int     released;
    int     total = 0;
    int     quiet = 0;
    int     rounds = 0;
    int     c;
    while (quiet < 700) begin
      clocks(50);
      if (job_of(keep) < 0)
        foreach (u_host.jobs[j])
          if (in_range(u_host.jobs[j].line) && u_host.is_evict(u_host.jobs[j].op))
            keep = u_host.jobs[j].line;
      released = release_cmps(keep);
      total += released;
      quiet = (released > 0 || !only_pulled_evictions()) ? 0 : quiet + 50;
      if (++rounds > 1000) finish_test("evictions of the flush never settled");
    end
    c = job_of(keep);
    $display("[%0d] %0d Cmps released in %0d rounds, the Cmp of line 0x%0h held back", cycle,
             total, rounds, keep);
    check(c >= 0, "no in-range eviction was left waiting for its Cmp");
    flush_expect_busy("Cmp of an in-range eviction withheld");
    u_host.hold_cmp = 1'b0;
    void'(release_cmps(-1));
    flush_wait(5000);
    foreach (mon_cmp_at[line])
      if (in_range(line) && mon_cmp_at[line] > last_cmp) last_cmp = mon_cmp_at[line];
    check(mon_cmp_at.exists(keep) && mon_irq_rise > last_cmp,
          $sformatf("flush interrupt in cycle %0d, last in-range Cmp in cycle %0d", mon_irq_rise,
                    last_cmp));
  endtask

  task automatic flush_after_checks(longint dirty[$], longint clean[$], int dirty_before[$]);
    logic [31:0] value;
    longint      now = cycle;
    foreach (dirty[i]) begin
      int evicts = u_host.count_op(dirty[i], D2hDirtyEvict) - dirty_before[i];
      check(evicts == 1, $sformatf("dirty line 0x%0h in range left by %0d DirtyEvicts",
                                   dirty[i], evicts));
      check(u_host.dir_get(dirty[i]) != DirEm,
            $sformatf("line 0x%0h in range still owned after the flush", dirty[i]));
      check(ref_check(dirty[i], -1, u_host.mem_get(dirty[i]), now, now) == 0,
            $sformatf("memory of line 0x%0h does not hold its latest value", dirty[i]));
    end
    foreach (clean[i]) begin
      check(u_host.count_op(clean[i], D2hDirtyEvict) + u_host.count_op(clean[i], D2hCleanEvict)
            == 0, $sformatf("S line 0x%0h sent an eviction", clean[i]));
      check(u_host.dir_get(clean[i]) != DirEm,
            $sformatf("line 0x%0h in range still owned after the flush", clean[i]));
    end
    reg_expect(RegFlushStatus, 32'h2, "FLUSH_STATUS after the flush");
    reg_read(RegIrqStatus, value);
    check(value[IrqFlush], "IRQ_STATUS.flush clear after the flush");
    check(irq, "irq_o low after a flush with its interrupt enabled");
    foreach (dirty[i]) snoop_and_check(dirty[i], SnpInv, RspIHitI, "flushed dirty line");
    foreach (clean[i]) snoop_and_check(clean[i], SnpInv, RspIHitI, "flushed S line");
    reg_write(RegFlushStatus, 32'h2);
    reg_write(RegIrqStatus, 32'h1 << IrqFlush);
    clocks(2);
    check(!irq, "irq_o high after the flush interrupt was cleared");
    reg_expect(RegFlushStatus, 0, "FLUSH_STATUS after clearing done");
  endtask

  task automatic test_flush_range();
    longint dirty[$];
    longint clean[$];
    longint outside[$];
    longint fresh[$];
    longint held[$];
    int     dirty_before[$];
    int     outside_before[$];
    int     port3_before;
    int     port01_before;
    wait_init();
    all_ports_quiet();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);

    // M and S lines in range, M lines outside it
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 4; k++) begin
        dirty.push_back(set_line(b, 20 + b, k));
        write((b + k) % NumPorts, mk(k, set_line(b, 20 + b, k) * LineBytes), k[0]);
        clean.push_back(set_line(b, 30 + b, k));
        read((b + k + 1) % NumPorts, mk(4 + k, set_line(b, 30 + b, k) * LineBytes));
      end
      for (int k = 0; k < 2; k++) begin
        outside.push_back(set_line(b, 40 + b, 16 + k));
        write((b + k + 2) % NumPorts, mk(8 + k, set_line(b, 40 + b, 16 + k) * LineBytes), 1'b1);
      end
    end
    wait_idle();

    // in-range misses whose GO is delayed, one of them with a chained write
    for (int b = 0; b < NumBanks; b++) begin
      held.push_back(set_line(b, 50 + b, 0));
      held.push_back(set_line(b, 51 + b, 0));
      u_host.hold(set_line(b, 50 + b, 0), 1'b1);
      u_host.hold(set_line(b, 51 + b, 0), 1'b1);
      read(b, mk(10, set_line(b, 50 + b, 0) * LineBytes));
      write(b, mk(11, set_line(b, 51 + b, 0) * LineBytes), 1'b1);
    end
    wait_jobs(8, 3000);
    write(2, mk(12, set_line(1, 52, 0) * LineBytes), 1'b1);
    clocks(30);
    for (int b = 0; b < NumBanks; b++) dirty.push_back(set_line(b, 51 + b, 0));
    foreach (dirty[i]) dirty_before.push_back(u_host.count_op(dirty[i], D2hDirtyEvict));
    foreach (outside[i]) outside_before.push_back(u_host.count_op(outside[i], D2hDirtyEvict));

    // start, then requests inside the range (refused) and outside it (served)
    u_host.hold_cmp = 1'b1;
    flush_start(1'b0, RangeBase, RangeLimit);
    port3_before  = port_done(3);
    port01_before = port_done(0) + port_done(1);
    for (int b = 0; b < NumBanks; b++) begin
      fresh.push_back(set_line(b, 60 + b, 0));
      fresh.push_back(set_line(b, 61 + b, 0));
      read(3, mk(b, set_line(b, 60 + b, 0) * LineBytes));
      write(3, mk(4 + b, set_line(b, 61 + b, 0) * LineBytes), 1'b1);
      read(0, mk(b, set_line(b, 70 + b, 16) * LineBytes));
      write(1, mk(b, set_line(b, 71 + b, 16) * LineBytes), 1'b1);
    end
    u_host.script_snoop(outside[0], SnpData);
    begin
      int n = 0;
      while (port_done(0) + port_done(1) < port01_before + 2 * NumBanks ||
             !u_host.cpu_idle(outside[0])) begin
        clocks(1);
        if (++n > 5000)
          finish_test("requests and a snoop outside the range were not served during the flush");
      end
    end
    flush_expect_busy("misses in range held");
    check(port_done(3) == port3_before, "a request inside the range completed during the flush");
    check(u_host.cpu_idle(outside[0]), "snoop outside the range not answered during the flush");

    // release the held misses, then the Cmps
    foreach (held[i]) u_host.hold(held[i], 1'b0);
    flush_finish_cmps(dirty[seed % 16]);
    foreach (outside[i])
      check(u_host.count_op(outside[i], D2hDirtyEvict) == outside_before[i],
            $sformatf("line 0x%0h outside the range was evicted", outside[i]));
    for (int b = 0; b < NumBanks; b++) clean.push_back(set_line(b, 50 + b, 0));
    flush_after_checks(dirty, clean, dirty_before);
    wait_idle();
    foreach (fresh[i])
      check(mon_req_first.exists(fresh[i]) && mon_req_first[fresh[i]] >= mon_irq_rise - 1,
            $sformatf("request for line 0x%0h in range sent in cycle %0d, flush done in %0d",
                      fresh[i], mon_req_first.exists(fresh[i]) ? mon_req_first[fresh[i]] : -1,
                      mon_irq_rise - 1));
    // port 3 also carries one held read and one held write from before the start
    check(port_done(3) == port3_before + 2 * NumBanks + 2,
          $sformatf("port 3 completed %0d transfers after the start, expected %0d",
                    port_done(3) - port3_before, 2 * NumBanks + 2));
    check(mon_evict_dup == 0, "a line was evicted twice");
  endtask

  task automatic test_flush_all();
    longint dirty[$];
    longint clean[$];
    longint fresh[$];
    int     dirty_before[$];
    int     fresh_before;
    longint held_r = set_line(1, 88, 30);
    longint held_w = set_line(2, 89, 30);
    wait_init();
    all_ports_quiet();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 3; k++) begin
        dirty.push_back(set_line(b, 80 + b, 16 + k));
        write(k, mk(b, set_line(b, 80 + b, 16 + k) * LineBytes), k[0]);
      end
      clean.push_back(set_line(b, 84 + b, 20));
      read(3, mk(b, set_line(b, 84 + b, 20) * LineBytes));
    end
    wait_idle();
    u_host.hold(held_r, 1'b1);
    u_host.hold(held_w, 1'b1);
    read(0, mk(5, held_r * LineBytes));
    write(1, mk(5, held_w * LineBytes), 1'b1);
    wait_jobs(2, 2000);
    dirty.push_back(held_w);
    clean.push_back(held_r);
    foreach (dirty[i]) dirty_before.push_back(u_host.count_op(dirty[i], D2hDirtyEvict));

    flush_start(1'b1, 0, 0);
    fresh_before = port_done(2) + port_done(3);
    for (int b = 0; b < NumBanks; b++) begin
      fresh.push_back(set_line(b, 90 + b, 40));
      fresh.push_back(set_line(b, 94 + b, 40));
      read(2, mk(b, set_line(b, 90 + b, 40) * LineBytes));
      write(3, mk(b, set_line(b, 94 + b, 40) * LineBytes), 1'b0);
    end
    clocks(300);
    flush_expect_busy("flush-all with held misses");
    // a second start while busy is ignored
    reg_write(RegFlushCtrl, 32'h1);
    check(port_done(2) + port_done(3) == fresh_before, "a request completed during a flush-all");
    u_host.hold(held_r, 1'b0);
    u_host.hold(held_w, 1'b0);
    flush_wait(5000);
    check(mon_irq_rise > 0, "no flush interrupt");
    clocks(200);
    reg_expect(RegFlushStatus, 32'h2, "FLUSH_STATUS 200 cycles after the end of a flush-all");
    flush_after_checks(dirty, clean, dirty_before);
    wait_idle();
    foreach (fresh[i])
      check(mon_req_first.exists(fresh[i]) && mon_req_first[fresh[i]] >= mon_irq_rise - 1,
            $sformatf("request for line 0x%0h sent in cycle %0d, flush done in %0d", fresh[i],
                      mon_req_first.exists(fresh[i]) ? mon_req_first[fresh[i]] : -1,
                      mon_irq_rise - 1));
    check(mon_evict_dup == 0, "a line was evicted twice");
  endtask

  // a dirty line in range already in the victim buffer, its DirtyEvict held
  // back by withheld D2H Request credits, when the flush starts
  task automatic test_flush_victim_credit();
    longint early = set_line(2, 90, 0);
    longint dirty[$];
    longint clean[$];
    int     dirty_before[$];
    logic [31:0] value;
    int     n;
    wait_init();
    all_ports_quiet();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);

    // one M line in range among 15 S lines outside it, and other M lines in range
    write_line(0, early, 1'b1);
    for (int k = 0; k < NumWays - 1; k++) read(k % NumPorts, mk(k, set_line(2, 90, 16 + k) * LineBytes));
    for (int b = 0; b < NumBanks; b++)
      for (int k = 0; k < 2; k++) begin
        dirty.push_back(set_line(b, 91 + b, k));
        write(b, mk(k, set_line(b, 91 + b, k) * LineBytes), 1'b1);
      end
    wait_idle();
    dirty.push_back(early);
    foreach (dirty[i]) dirty_before.push_back(u_host.count_op(dirty[i], D2hDirtyEvict));

    // misses into the set until the M line sits in a victim entry without a credit
    spend_req_credits(96);
    n = 0;
    do begin
      read(n % NumPorts, mk(8, set_line(2, 90, 40 + n) * LineBytes));
      clocks(40);
      reg_read(RegOccSnpVb, value);
      n++;
    end while (value[20:16] == 0 && n < NumWays);
    check(value[20:16] == 1, $sformatf("OCC_SNP_VB reads 0x%08h, expected one victim", value));
    check(u_host.count_op(early, D2hDirtyEvict) == dirty_before[dirty.size() - 1],
          "DirtyEvict sent without a credit");

    u_host.hold_cmp = 1'b1;
    flush_start(1'b0, RangeBase, RangeLimit);
    clocks(300);
    flush_expect_busy("D2H Request credits withheld");
    u_host.d2h_hold_until[0] = 0;
    flush_finish_cmps(early);
    flush_after_checks(dirty, clean, dirty_before);
    check(mon_evict_dup == 0, "a line was evicted twice");
  endtask

  // Line address by the specification's field positions (bank 1:0, set 9:2,
  // tag 45:10), independent of the package widths.
  function automatic longint spec_line(int bank, int set, longint tag);
    return (tag << 10) | (longint'(set) << 2) | longint'(bank & 3);
  endfunction

  // The probe is a two-beat hit. Its first R beat may come later than the
  // idle figure by the lookups that the flush walk and the retries take in
  // round robin, so an allowance is added to the 8-cycle target.
  localparam int IdleHitLimit  = 8;
  localparam int HitAllowance  = 4;
  localparam int ProbeTimeout  = 400;

  // outside-range hit from the port that holds the refused requests
  task automatic retry_room_probe(int port, longint line, int id, string what,
                                  inout longint worst);
    longint start = cycle;
    longint latency;
    logic [31:0] value;
    int     prior = port_done(port);
    read(port, mk(id, line * LineBytes));
    while (port_done(port) == prior && cycle - start < ProbeTimeout) clocks(1);
    if (port_done(port) == prior) begin
      tb_error($sformatf("%s: hit outside the range on port %0d not served in %0d cycles",
                         what, port, ProbeTimeout));
      return;
    end
    latency = port_latency(port);
    if (latency > worst) worst = latency;
    $display("[%0d] %s: first R beat %0d cycles after AR acceptance, %0d cycles from the request to the last beat",
             cycle, what, latency, cycle - start);
    check(latency <= IdleHitLimit + HitAllowance,
          $sformatf("%s: hit took %0d cycles, limit %0d", what, latency,
                    IdleHitLimit + HitAllowance));
    reg_read(RegFlushStatus, value);
    check(value[0], $sformatf("%s: the flush ended before the hit was checked", what));
  endtask

  function automatic bit listed(longint line, longint lines[$]);
    foreach (lines[i]) if (lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // three refused reads in one port's retry list for one bank leave room for
  // a fourth request to that bank
  task automatic test_flush_retry_room();
    int     port = seed % NumPorts;
    int     bank = (seed + 1) % 4;
    longint base = spec_line(0, 0, 1);
    longint limit = spec_line(3, 255, 16);
    longint hit = spec_line(bank, 120, 40);
    longint dirty[$];
    longint refused[$];
    longint spare[$];
    int     rd_before[$];
    int     done_before;
    int     errors_before;
    int     pulled;
    int     released;
    int     n;
    longint worst = 0;
    wait_init();
    all_ports_quiet();

    // M lines in range and an S line outside it, all in one bank
    for (int k = 0; k < 6; k++) begin
      dirty.push_back(spec_line(bank, 100 + k, 1 + k));
      write(k % NumPorts, mk(k, dirty[k] * LineBytes), k[0]);
    end
    for (int k = 0; k < 3; k++) refused.push_back(dirty[k]);
    for (int k = 3; k < 6; k++) spare.push_back(dirty[k]);
    read(port, mk(7, hit * LineBytes));
    wait_idle();

    // flush with every Cmp held, busy once all six lines are pulled
    u_host.hold_cmp = 1'b1;
    flush_start(1'b0, base, limit);
    n = 0;
    do begin
      clocks(10);
      pulled = 0;
      foreach (u_host.jobs[c])
        if (u_host.is_evict(u_host.jobs[c].op) && u_host.jobs[c].data_seen &&
            listed(u_host.jobs[c].line, dirty)) pulled++;
      if (++n > 500) finish_test($sformatf("%0d of 6 dirty lines pulled by the flush", pulled));
    end while (pulled < 6);
    flush_expect_busy("Cmps of the flush held");

    // three in-range reads of one port and bank, refused for the flush
    done_before   = port_done(port);
    errors_before = port_errors(port);
    foreach (refused[i]) begin
      rd_before.push_back(u_host.count_op(refused[i], D2hRdShared));
      read(port, mk(8 + i, refused[i] * LineBytes));
    end
    clocks(60);
    check(port_done(port) == done_before, "a read inside the range completed during the flush");
    retry_room_probe(port, hit, 12, "three refused reads waiting", worst);

    // A tracker retire and a victim entry release each retry the waiting reads,
    // which are refused again. Each is followed by a probe, because a retry must
    // not leave the list looking fuller than it is.
    for (int r = 0; r < 2; r++) begin
      longint miss = spec_line(bank, 130 + r, 50);
      int     cqid;
      int     prior = port_done(port);
      read(port, mk(13, miss * LineBytes));
      n = 0;
      while (port_done(port) == prior && n < ProbeTimeout) begin
        cqid = job_of(miss);
        if (cqid >= 0 && cqid < NumTrk)
          check(cqid[7:6] == bank, $sformatf("miss to line 0x%0h of bank %0d sent with CQID %0d",
                                             miss, bank, cqid));
        clocks(1);
        n++;
      end
      check(port_done(port) == prior + 1,
            $sformatf("miss outside the range on port %0d not served during the flush", port));
      retry_room_probe(port, hit, 12, $sformatf("after tracker retire %0d", r + 1), worst);

      released = 0;
      foreach (u_host.jobs[c])
        if (released == 0 && u_host.is_evict(u_host.jobs[c].op) && u_host.jobs[c].data_seen &&
            u_host.jobs[c].cmp_at == Forever && listed(u_host.jobs[c].line, spare)) begin
          u_host.script_cmp(c);
          released = 1;
        end
      check(released == 1, "no held Cmp left to release");
      clocks(30);
      retry_room_probe(port, hit, 12, $sformatf("after victim release %0d", r + 1), worst);
    end

    // still refused while the flush is busy
    flush_expect_busy("Cmps of the flush held after the probes");
    check(port_done(port) == done_before + 7,
          $sformatf("port %0d completed %0d transfers during the flush, expected 7", port,
                    port_done(port) - done_before));
    foreach (refused[i])
      check(u_host.count_op(refused[i], D2hRdShared) == rd_before[i],
            $sformatf("read of line 0x%0h in range sent during the flush", refused[i]));
    $display("flush retry room: port %0d, bank %0d, worst probe hit %0d cycles (limit %0d + %0d)",
             port, bank, worst, IdleHitLimit, HitAllowance);

    // flush end, then the refused reads complete with the written-back data
    u_host.hold_cmp = 1'b0;
    void'(release_cmps(-1));
    flush_wait(5000);
    wait_idle();
    check(port_done(port) == done_before + 10,
          $sformatf("port %0d completed %0d transfers, expected 10", port,
                    port_done(port) - done_before));
    check(port_errors(port) == errors_before, "a read on the probed port returned SLVERR");
    foreach (refused[i])
      check(u_host.count_op(refused[i], D2hRdShared) == rd_before[i] + 1,
            $sformatf("read of line 0x%0h in range sent %0d RdShared after the flush", refused[i],
                      u_host.count_op(refused[i], D2hRdShared) - rd_before[i]));
  endtask

  // ===========================================================================
  // Error log, one test per class
  // ===========================================================================

  task automatic test_err_rsp_idle();
    longint line = set_line(1, 170, 0);
    int     cqid;
    error_setup();
    u_host.hold(line, 1'b1);
    read(0, mk(1, line * LineBytes, 1, 5, AxiBurstIncr, 4'b0000));
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdCurr, "non-allocating read did not send RdCurr");
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, cqid, 12'h321));
    clocks(20);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiE, 260, 12'h322));
    u_host.inject_rsp_q.push_back(rsp_msg(H2dCmp, MesiI, 100, 12'h323));
    u_host.inject_rsp_q.push_back(rsp_msg(h2d_rsp_op_e'(2'd3), MesiI, 5, 12'h324));
    u_host.inject_rsp_q.push_back(rsp_msg(H2dWritePull, MesiI, 290, 12'h325));
    clocks(40);
    error_expect(ErrRspCqid, 5, cqid, 12'h321);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(port_errors(0) == 0, "RdCurr read failed after a GO for its tracker");
    traffic_after_error(171);
  endtask

  task automatic test_err_data_cqid();
    error_setup();
    u_host.inject_lane = 0;
    u_host.inject_data_q.push_back(half_msg(9, 0));
    clocks(20);
    u_host.inject_lane = 1;
    u_host.inject_data_q.push_back(half_msg(300, 1));
    clocks(20);
    error_expect(ErrDataCqid, 2, 9, 0);
    traffic_after_error(172);
  endtask

  task automatic test_err_dup_go();
    longint line = set_line(2, 173, 0);
    int     cqid;
    error_setup();
    u_host.hold(line, 1'b1);
    read(1, mk(1, line * LineBytes));
    wait_head(line, cqid);
    u_host.script_grant(cqid, MesiS);
    u_host.script_go(cqid);
    clocks(20);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiI, cqid, 12'h02d));
    clocks(20);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(port_errors(1) == 0, "read failed after a duplicate GO-I, the first GO-S must stand");
    error_expect(ErrDupGo, 1, cqid, 12'h02d);
    read_line(2, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "line not installed in S after a duplicate GO");
    traffic_after_error(174);
  endtask

  task automatic test_err_dup_half();
    longint line = set_line(3, 175, 0);
    int     cqid;
    error_setup();
    u_host.hold(line, 1'b1);
    read(2, mk(1, line * LineBytes));
    wait_head(line, cqid);
    u_host.script_grant(cqid, MesiS);
    u_host.script_half(cqid, 0);
    clocks(20);
    u_host.inject_lane = 1;
    u_host.inject_data_q.push_back(half_msg(cqid, 0));
    clocks(20);
    u_host.script_go(cqid);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(port_errors(2) == 0, "read failed after a duplicate half");
    error_expect(ErrDupHalf, 1, cqid, 0);
    read_line(3, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "line not installed after a duplicate half");
    traffic_after_error(176);
  endtask

  task automatic test_err_data_none();
    longint line = set_line(0, 177, 0);
    int     cqid;
    error_setup();
    u_host.hold(line, 1'b1);
    write(3, mk(1, line * LineBytes), 1'b0);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwnNoData, "full write did not send RdOwnNoData");
    u_host.inject_lane = 0;
    u_host.inject_data_q.push_back(half_msg(cqid, 1));
    clocks(30);
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(port_errors(3) == 0, "write failed after a half for RdOwnNoData");
    error_expect(ErrDataNone, 1, cqid, 0);
    read_line(0, line);
    traffic_after_error(178);
  endtask

  // The host model is told the GO was I, and the illegal state goes on the link
  // instead, because the block completes such a request as GO-I.
  task automatic illegal_go(longint line, int cqid, mesi_e state, int uqid);
    u_host.script_grant(cqid, MesiI);
    u_host.jobs[cqid].go_sent = 1'b1;
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, state, cqid, uqid));
    clocks(20);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
  endtask

  task automatic test_err_go_state();
    longint line_r = set_line(1, 179, 0);
    longint line_w = set_line(2, 179, 0);
    int     cqid_r;
    int     cqid_w;
    error_setup();
    u_host.hold(line_r, 1'b1);
    read(0, mk(1, line_r * LineBytes));
    wait_head(line_r, cqid_r);
    illegal_go(line_r, cqid_r, MesiE, 12'h05e);
    wait_idle();
    check(g_axi[0].u_axi.last_rd_err, "read with GO-E for RdShared did not return SLVERR");
    u_host.hold(line_w, 1'b1);
    write(1, mk(2, line_w * LineBytes), 1'b0);
    wait_head(line_w, cqid_w);
    check(u_host.jobs[cqid_w].op == D2hRdOwnNoData, "full write did not send RdOwnNoData");
    illegal_go(line_w, cqid_w, MesiM, 12'h05f);
    wait_idle();
    check(g_axi[1].u_axi.last_wr_err, "write with GO-M for RdOwnNoData did not return SLVERR");
    error_expect(ErrGoState, 2, cqid_r, 12'h05e);
    read_line(2, line_r);
    read_line(3, line_w);
    check(u_host.count_op(line_r, D2hRdShared) == 2, "illegal GO state installed the read line");
    check(u_host.count_op(line_w, D2hRdShared) == 1, "illegal GO state installed the write line");
    check(port_errors(2) + port_errors(3) == 0, "reads after the illegal GO state failed");
    g_axi[0].u_axi.rd_errors = 0;
    g_axi[1].u_axi.wr_errors = 0;
    traffic_after_error(180);
  endtask

  task automatic test_err_pull_order();
    longint victim;
    int     vcqid;
    int     n = 0;
    error_setup();
    u_host.inject_rsp_q.push_back(rsp_msg(H2dWritePull, MesiI, VicCqidBase + 15, 12'h111));
    clocks(20);
    u_host.hold_cmp = 1'b1;
    make_victim(181, 0, victim, vcqid);
    while (!u_host.jobs[vcqid].data_seen) begin
      clocks(1);
      if (++n > 5000) finish_test("no pull data");
    end
    u_host.inject_rsp_q.push_back(rsp_msg(H2dWritePull, MesiI, vcqid, 12'h222));
    clocks(40);
    error_expect(ErrPullOrder, 2, VicCqidBase + 15, 12'h111);
    u_host.hold_cmp = 1'b0;
    u_host.script_cmp(vcqid);
    wait_idle();
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB after the Cmp");
    read_line(1, victim);
    traffic_after_error(182);
  endtask

  task automatic test_err_cmp_order();
    longint victim;
    int     vcqid;
    error_setup();
    u_host.inject_rsp_q.push_back(rsp_msg(H2dCmp, MesiI, VicCqidBase + 3, 12'h0ab));
    clocks(20);
    u_host.hold_pull = 1'b1;
    make_victim(183, 0, victim, vcqid);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dCmp, MesiI, vcqid, 12'h0ac));
    clocks(40);
    error_expect(ErrCmpOrder, 2, VicCqidBase + 3, 12'h0ab);
    reg_expect(RegOccSnpVb, occ_value(0, 1), "OCC_SNP_VB after a Cmp before the pull");
    u_host.hold_pull = 1'b0;
    u_host.script_pull(vcqid);
    wait_idle();
    reg_expect(RegOccSnpVb, 0, "OCC_SNP_VB after the eviction");
    read_line(2, victim);
    traffic_after_error(184);
  endtask

  task automatic test_err_snp_dup();
    longint line = set_line(0, 185, 0);
    int     first_uqid;
    int     n = 0;
    error_setup();
    spend_rsp_credits(186);
    u_host.script_snoop(line, SnpCur);
    wait_snoops_sent(u_host.snp_sent_count + 1, 1000);
    first_uqid = u_host.cpu[line].uqid;
    clocks(30);
    u_host.inject_uqid[4000] = 0;
    u_host.inject_req_q.push_back(snoop_msg(SnpData, line, 4000));
    clocks(40);
    u_host.d2h_hold_until[1] = 0;
    while (u_host.inject_uqid[4000] == 0) begin
      clocks(1);
      if (++n > 2000) finish_test("second snoop to a line was not answered");
    end
    wait_idle();
    check(mon_rsp_at.exists(first_uqid) && mon_rsp_at[first_uqid] < mon_rsp_at[4000],
          "snoops to one line not answered in arrival order");
    check(u_host.rsp_last[line] == int'(RspIHitI), "first snoop to an idle line not RspIHitI");
    check(u_host.inject_rsp[4000] == int'(RspIHitI), "second snoop to an idle line not RspIHitI");
    error_expect(ErrSnpDup, 1, 0, 4000);
    traffic_after_error(187);
  endtask

  task automatic test_err_req_credit();
    logic [31:0] value;
    int          n = 0;
    error_setup();
    spend_rsp_credits(188);
    for (int k = 0; k < H2dReqDepth; k++) u_host.script_snoop(set_line(k % NumBanks, 189, 20 + k), SnpCur);
    while (u_host.h2d_cred[0] > 0) begin
      clocks(1);
      if (++n > 3000) finish_test("host did not spend its H2D Request credits");
    end
    clocks(40);
    reg_expect(RegOccSnpVb, occ_value(NumSnpSlots, 0), "OCC_SNP_VB with every slot held");
    u_host.inject_uqid[4001] = 0;
    u_host.inject_force = 1'b1;
    u_host.inject_req_q.push_back(snoop_msg(SnpInv, set_line(1, 190, 0), 4001));
    clocks(5);
    u_host.inject_force = 1'b0;
    clocks(40);
    u_host.d2h_hold_until[1] = 0;
    wait_idle();
    clocks(100);
    check(u_host.inject_uqid[4001] == 0, "snoop sent without a credit was answered");
    check(u_host.h2d_cred[0] == H2dReqDepth,
          $sformatf("host holds %0d H2D Request credits, expected %0d", u_host.h2d_cred[0],
                    H2dReqDepth));
    error_expect(ErrReqCredit, 1, 0, 4001);
    traffic_after_error(191);
  endtask

  // Before initialization ends the host holds no credit, so any message is a
  // credit error; these are sent just after the internal reset release.
  task automatic test_err_rsp_credit();
    clocks(5);
    u_host.inject_force = 1'b1;
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, 12, 12'h0c0));
    clocks(3);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dWritePull, MesiI, VicCqidBase, 12'h0c1));
    clocks(3);
    u_host.inject_force = 1'b0;
    wait_init();
    clocks(100);
    check(u_host.h2d_cred[1] == H2dRspDepth,
          $sformatf("host holds %0d H2D Response credits, expected %0d", u_host.h2d_cred[1],
                    H2dRspDepth));
    reg_write(RegIrqEnable, 32'h1);
    error_expect(ErrRspCredit, 2, 12, 12'h0c0);
    traffic_after_error(192);
  endtask

  task automatic test_err_data_credit();
    clocks(5);
    u_host.inject_force = 1'b1;
    u_host.inject_lane = 0;
    u_host.inject_data_q.push_back(half_msg(20, 0));
    clocks(3);
    u_host.inject_lane = 1;
    u_host.inject_data_q.push_back(half_msg(21, 1));
    clocks(3);
    u_host.inject_force = 1'b0;
    wait_init();
    clocks(100);
    check(u_host.h2d_cred[2] == H2dLaneDepth && u_host.h2d_cred[3] == H2dLaneDepth,
          $sformatf("host holds %0d and %0d H2D Data credits, expected %0d each",
                    u_host.h2d_cred[2], u_host.h2d_cred[3], H2dLaneDepth));
    reg_write(RegIrqEnable, 32'h1);
    error_expect(ErrDataCredit, 2, 20, 0);
    traffic_after_error(193);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic reset_expect_registers(string what);
    reg_expect(RegStatus, 32'h1, what);
    reg_expect(RegOccTrk, 0, what);
    reg_expect(RegOccSnpVb, 0, what);
    reg_expect(RegFlushStatus, 0, what);
    reg_expect(RegErrStatus, 0, what);
    reg_expect(RegErrFirst, 0, what);
    reg_expect(RegErrFirstId, 0, what);
    reg_expect(RegErrCount, 0, what);
    reg_expect(RegIrqEnable, 0, what);
    reg_expect(RegIrqStatus, 0, what);
    reg_expect(RegFlushBaseLo, 0, what);
    reg_expect(RegFlushLimHi, 0, what);
  endtask

  // access checks shared by the reset tests, from the release of rst_ni
  task automatic reset_release_checks(longint released);
    logic [31:0] value;
    logic        slverr;
    apb_access(1'b0, RegStatus, '0, value, slverr);
    check(apb_pready === 1'b1 && !slverr && value == 0,
          $sformatf("STATUS in the first cycle after reset reads 0x%08h, pslverr %0b", value,
                    slverr));
    wait_init();
    clocks(5);
    $display("reset released in cycle %0d, first H2D credit %0d, first AXI ready %0d, first AXI transfer %0d",
             released, mon_credit_first, mon_ready_first, mon_accept_first);
    check(mon_credit_first != Forever && mon_credit_first - released >= 256,
          $sformatf("credit return started %0d cycles after the reset release",
                    mon_credit_first - released));
    check(mon_ready_first >= mon_credit_first,
          $sformatf("AXI ready in cycle %0d, before initialization ended in cycle %0d",
                    mon_ready_first, mon_credit_first));
    check(mon_accept_first >= mon_credit_first,
          $sformatf("AXI transfer in cycle %0d, before initialization ended in cycle %0d",
                    mon_accept_first, mon_credit_first));
    check(mon_irq_in_init == 0, "irq_o high during reset or initialization");
  endtask

  task automatic test_reset_all_trackers();
    longint victim;
    int     vcqid;
    longint base = longint'(40) << (BankW + SetW);
    longint released;
    longint d2h_before;
    logic [31:0] value;
    wait_init();
    all_ports_quiet();

    // a victim entry waiting for its WritePull, snoops waiting for response credits
    u_host.hold_pull = 1'b1;
    make_victim(200, 0, victim, vcqid);
    spend_rsp_credits(201);
    for (int k = 0; k < 4; k++) u_host.script_snoop(set_line(k, 202, 20), SnpData);

    // every tracker live: 64 lines per port, 16 in each bank
    for (int n = 0; n < NumTrk; n++) u_host.hold(base + n, 1'b1);
    for (int p = 0; p < NumPorts; p++)
      for (int b = 0; b < 8; b++)
        read(p, mk(b, (base + 64 * p + 8 * b) * LineBytes, 15));
    wait_jobs(NumTrk + 1, 20000);
    clocks(50);
    reg_expect(RegOccTrk, NumTrk, "OCC_TRK with every tracker live");
    reg_expect(RegOccSnpVb, occ_value(4, 1), "OCC_SNP_VB before the reset");
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiS, 300, 12'h0aa));
    reg_write(RegIrqEnable, 32'h3);
    flush_start(1'b1, 0, 0);
    clocks(30);
    flush_expect_busy("flush before the reset");
    check(irq, "irq_o low with an error logged before the reset");

    // reset, then nothing from the old session
    for (int n = 0; n < NumTrk; n++) u_host.hold(base + n, 1'b0);
    u_host.hold_pull = 1'b0;
    u_host.d2h_hold_until[1] = 0;
    mon_irq_in_init = 0;
    reset_block(5, 3);
    released = cycle;
    d2h_before = mon_d2h_count;
    reset_release_checks(released);
    clocks(300);
    check(mon_d2h_count == d2h_before,
          $sformatf("%0d D2H messages after the reset with no new traffic",
                    mon_d2h_count - d2h_before));
    check(u_host.h2d_cred[0] == H2dReqDepth && u_host.h2d_cred[1] == H2dRspDepth &&
          u_host.h2d_cred[2] == H2dLaneDepth && u_host.h2d_cred[3] == H2dLaneDepth,
          $sformatf("H2D credits after the reset %0d %0d %0d %0d, expected full depth",
                    u_host.h2d_cred[0], u_host.h2d_cred[1], u_host.h2d_cred[2],
                    u_host.h2d_cred[3]));
    reset_expect_registers("register after the reset");

    // the same lines again: memory keeps what the host had
    for (int p = 0; p < NumPorts; p++)
      for (int b = 0; b < 8; b++)
        read((p + 1) % NumPorts, mk(b, (base + 64 * p + 8 * b) * LineBytes, 15));
    read(0, mk(9, victim * LineBytes));
    for (int k = 0; k < 4; k++) u_host.script_snoop(set_line(k, 202, 20), SnpInv);
    wait_idle();
    check(u_host.count_op(victim, D2hDirtyEvict) == 1, "victim dropped by the reset was evicted");
    for (int p = 0; p < NumPorts; p++)
      check(port_errors(p) == 0, $sformatf("port %0d returned an error after the reset", p));
    write(1, mk(3, victim * LineBytes), 1'b1);
    wait_idle();
    read_line(2, victim);
  endtask

  task automatic test_reset_mid_traffic();
    longint pool[$];
    longint released;
    longint first_line = set_line(1, 3 * 1 + 1, 0);
    int     run_cycles;
    for (int k = 0; k < 24; k++) pool.push_back(set_line(k % NumBanks, 3 * k + 1, 0));
    for (int k = 0; k < 16; k++) pool.push_back(set_line(3, 210, k));
    wait_init();
    u_host.cpu_pool      = pool;
    u_host.cpu_pct       = 4;
    u_host.grant_lat_min = 4;
    u_host.grant_lat_max = 60;
    set_pools(pool, 300);

    // The reset also comes early once a quarter of the bursts is left, so a
    // fast block is still busy when it arrives.
    run_cycles = 1500 + int'($urandom % 500);
    while (run_cycles > 0 && bursts_left() > NumPorts * 300 / 4) begin
      clocks(1);
      run_cycles--;
    end

    // reset in the middle of the traffic, new accesses waiting at the release
    mon_irq_in_init = 0;
    reset_block(3 + int'($urandom % 5), 1 + int'($urandom % 8));
    released = cycle;
    // queued after the agents' reset branch of this edge, presented from the next
    @(negedge clk);
    read(0, mk(3, first_line * LineBytes));
    write(1, mk(4, pool[5] * LineBytes + 16, 0, 4), 1'b1);
    u_host.script_snoop(pool[2], SnpData);
    check(bursts_left() > 0, "random traffic ended before the reset");
    reset_release_checks(released);
    while (bursts_left() > 0) clocks(100);
    u_host.cpu_pct = 0;
    wait_idle(200000);
    check(mon_accept_first != Forever, "no AXI transfer after the reset");
    foreach (pool[i]) read(i % NumPorts, mk(i % 16, pool[i] * LineBytes));
    wait_idle();
    reset_expect_registers("register after the traffic");
  endtask

  // ===========================================================================
  // Use cases
  // ===========================================================================

  task automatic test_uc3_hit_latency();
    longint hit_line  = set_line(1, 220, 0);
    longint hit_same  = set_line(2, 222, 0);
    longint miss_line = set_line(2, 221, 0);
    longint worst = 0;
    longint latency;
    int     n;
    wait_init();
    all_ports_quiet();

    // idle block
    read_line(0, hit_line);
    read_line(1, hit_same);
    for (int p = 0; p < NumPorts; p++) begin
      read_line(p, hit_line);
      latency = port_latency(p);
      if (latency > worst) worst = latency;
    end
    $display("idle read hit: first R beat %0d cycles after AR acceptance (limit 8)", worst);
    check(worst <= 8, $sformatf("idle read hit took %0d cycles, limit 8", worst));

    // behind a pending miss of the same port
    u_host.hold(miss_line, 1'b1);
    read(0, mk(2, miss_line * LineBytes));
    wait_jobs(1, 2000);
    clocks(20);
    n = g_axi[0].u_axi.reads_done;
    read(0, mk(3, hit_line * LineBytes));
    clocks(40);
    latency = port_latency(0);
    $display("read hit behind a pending miss: %0d cycles", latency);
    check(g_axi[0].u_axi.reads_done == n + 1, "hit waited behind a miss to another line");
    check(latency <= 8, $sformatf("hit behind a miss took %0d cycles, limit 8", latency));

    // the miss's tracker slice full, one more miss of the port refused, then the hit
    for (int k = 0; k < TrkPerBank - 1; k++) begin
      longint line = set_line(2, k, 1);
      u_host.hold(line, 1'b1);
      read(1 + k % 3, mk(k % 8, line * LineBytes));
    end
    wait_jobs(TrkPerBank, 5000);
    clocks(30);
    reg_expect(RegOccTrk, TrkPerBank, "OCC_TRK with one slice full");
    u_host.hold(set_line(2, 230, 2), 1'b1);
    read(0, mk(4, set_line(2, 230, 2) * LineBytes));
    clocks(40);
    n = g_axi[0].u_axi.reads_done;
    read(0, mk(5, hit_line * LineBytes));
    clocks(40);
    latency = port_latency(0);
    $display("read hit, other bank, with the miss's slice full: %0d cycles", latency);
    check(g_axi[0].u_axi.reads_done == n + 1, "hit waited behind a refused miss");
    check(latency <= 8, $sformatf("hit with a full slice took %0d cycles, limit 8", latency));
    read(0, mk(6, hit_same * LineBytes));
    clocks(40);
    latency = port_latency(0);
    $display("read hit, same bank, with the miss's slice full: %0d cycles", latency);
    check(g_axi[0].u_axi.reads_done == n + 2, "hit in the full slice's bank waited");
    check(latency <= 8, $sformatf("hit in the full slice's bank took %0d cycles, limit 8", latency));

    u_host.hold(miss_line, 1'b0);
    u_host.hold(set_line(2, 230, 2), 1'b0);
    for (int k = 0; k < TrkPerBank - 1; k++) u_host.hold(set_line(2, k, 1), 1'b0);
    wait_idle();
  endtask

  task automatic test_uc4_stream();
    localparam int LinesPerPort = 512;
    longint base = longint'(50) << (BankW + SetW);
    longint first;
    longint last;
    longint low;
    longint high;
    int     halves;
    real    rate_all;
    real    rate_mid;
    wait_init();
    all_ports_quiet();
    u_host.grant_lat_min = 190;
    u_host.grant_lat_max = 190;
    u_host.go_lat_max    = 2;
    u_host.data_lat_max  = 2;
    mon_half_at.delete();
    mon_half_on = 1'b1;
    for (int b = 0; b < LinesPerPort / 8; b++)
      for (int p = 0; p < NumPorts; p++)
        read(p, mk(b % 16, (base + p * LinesPerPort + 8 * b) * LineBytes, 15));
    wait_idle(50000);
    mon_half_on = 1'b0;
    halves = mon_half_at.size();
    check(halves == 2 * NumPorts * LinesPerPort,
          $sformatf("%0d halves for %0d lines", halves, NumPorts * LinesPerPort));
    first    = mon_half_at[0];
    last     = mon_half_at[halves - 1];
    low      = mon_half_at[halves / 10];
    high     = mon_half_at[halves - 1 - halves / 10];
    rate_all = (halves / 2.0) / real'(last - first + 1);
    rate_mid = ((halves - 2 * (halves / 10)) / 2.0) / real'(high - low + 1);
    $display("streaming reads: host round trip 192 cycles (grant 190, GO and data 0 to 2 more)");
    $display("link credit loop: 8 D2H credits per channel, each returned the cycle after its message");
    $display("H2D Data: %0d lines in %0d cycles, %.3f lines per cycle overall, %.3f in the middle 80%%",
             halves / 2, last - first + 1, rate_all, rate_mid);
    check(rate_mid >= 0.9, $sformatf("H2D Data rate %.3f lines per cycle, target 0.9", rate_mid));
  endtask

  task automatic test_uc5_flush_traffic();
    longint pool[$];
    longint in_pool[$];
    longint held[$];
    bit     owned[longint];
    bit     dirty[longint];
    int     owned_count = 0;
    int     dirty_count = 0;
    int     written_count = 0;
    int     left_owned = 0;
    int     lost = 0;
    int     evicted = 0;
    int     in_flight = 0;
    int     written_before[longint];
    int     evicts_before[longint];
    for (int k = 0; k < 24; k++) begin
      pool.push_back(range_line(k % NumBanks, 5 * k + 2));
      in_pool.push_back(range_line(k % NumBanks, 5 * k + 2));
    end
    for (int k = 0; k < 24; k++) pool.push_back(set_line(k % NumBanks, 5 * k + 3, 16));
    wait_init();
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);
    u_host.cpu_pool      = pool;
    u_host.cpu_pct       = 3;
    u_host.grant_lat_min = 4;
    u_host.grant_lat_max = 40;
    set_pools(pool, 150);
    clocks(1500);

    // misses in range held across the start
    for (int b = 0; b < NumBanks; b++) begin
      held.push_back(range_line(b, 240 + b));
      u_host.hold(range_line(b, 240 + b), 1'b1);
    end
    read(0, mk(15, held[0] * LineBytes));
    write(1, mk(15, held[1] * LineBytes), 1'b1);
    read(2, mk(15, held[2] * LineBytes));
    write(3, mk(15, held[3] * LineBytes), 1'b0);
    begin
      int n = 0;
      while (job_of(held[0]) < 0 || job_of(held[1]) < 0 || job_of(held[2]) < 0 ||
             job_of(held[3]) < 0) begin
        clocks(1);
        if (++n > 5000) finish_test("held misses in range did not reach the host");
      end
    end
    foreach (held[i]) in_pool.push_back(held[i]);

    // snapshot at the start
    foreach (in_pool[i]) begin
      longint line = in_pool[i];
      owned[line] = u_host.dir_get(line) == DirEm;
      if (owned[line]) owned_count++;
      // an E copy matches memory, so only a line known to be in M must be written back
      dirty[line] = owned[line] && own_line_dirty(line);
      if (dirty[line]) dirty_count++;
      written_before[line] = mon_written.exists(line) ? mon_written[line] : 0;
      evicts_before[line] = u_host.count_op(line, D2hDirtyEvict) +
                            u_host.count_op(line, D2hCleanEvict);
    end
    foreach (u_host.jobs[c])
      if (!u_host.is_evict(u_host.jobs[c].op) && in_range(u_host.jobs[c].line)) in_flight++;
    // grants slower than the register poll, so a retried request cannot own a line before the check
    u_host.grant_lat_min = 30;
    u_host.grant_lat_max = 60;
    flush_start(1'b0, RangeBase, RangeLimit);
    clocks(200);
    flush_expect_busy("misses in range held");
    foreach (held[i]) u_host.hold(held[i], 1'b0);
    flush_wait(20000);

    // counts at the end of the flush
    foreach (in_pool[i]) begin
      longint line = in_pool[i];
      int     w = (mon_written.exists(line) ? mon_written[line] : 0) - written_before[line];
      evicted += u_host.count_op(line, D2hDirtyEvict) + u_host.count_op(line, D2hCleanEvict) -
                 evicts_before[line];
      if (u_host.dir_get(line) == DirEm) begin
        left_owned++;
        tb_error($sformatf("line 0x%0h in range still owned at the end of the flush", line));
      end
      if (dirty[line] && w == 0) begin
        lost++;
        tb_error($sformatf("line 0x%0h dirty at the start was never written back", line));
      end
      if (dirty[line] && w > 0) written_count++;
    end
    $display("flush under traffic: %0d lines in range, %0d owned at the start (%0d dirty), %0d misses in flight",
             in_pool.size(), owned_count, dirty_count, in_flight);
    $display("flush under traffic: %0d written back or forwarded, %0d evictions, %0d lost, %0d left owned, %0d duplicate evictions",
             written_count, evicted, lost, left_owned, mon_evict_dup);
    check(in_flight > 0, "no miss in range was in flight at the start");
    check(mon_evict_dup == 0, "a line was evicted twice without a request in between");
    reg_write(RegFlushStatus, 32'h2);
    reg_write(RegIrqStatus, 32'h2);

    while (bursts_left() > 0) clocks(100);
    u_host.cpu_pct = 0;
    wait_idle(200000);
    foreach (pool[i]) read(i % NumPorts, mk(i % 16, pool[i] * LineBytes));
    wait_idle();
    check(mon_evict_dup == 0, "a line was evicted twice without a request in between");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("reg_map", test_reg_map())
  `HWD_TEST("reg_occupancy", test_reg_occupancy())
  `HWD_TEST("flush_range", test_flush_range())
  `HWD_TEST("flush_all", test_flush_all())
  `HWD_TEST("flush_victim_credit", test_flush_victim_credit())
  `HWD_TEST("flush_retry_room", test_flush_retry_room())
  `HWD_TEST("err_rsp_idle", test_err_rsp_idle())
  `HWD_TEST("err_data_cqid", test_err_data_cqid())
  `HWD_TEST("err_dup_go", test_err_dup_go())
  `HWD_TEST("err_dup_half", test_err_dup_half())
  `HWD_TEST("err_data_none", test_err_data_none())
  `HWD_TEST("err_go_state", test_err_go_state())
  `HWD_TEST("err_pull_order", test_err_pull_order())
  `HWD_TEST("err_cmp_order", test_err_cmp_order())
  `HWD_TEST("err_snp_dup", test_err_snp_dup())
  `HWD_TEST("err_req_credit", test_err_req_credit())
  `HWD_TEST("err_rsp_credit", test_err_rsp_credit())
  `HWD_TEST("err_data_credit", test_err_data_credit())
  `HWD_TEST("reset_all_trackers", test_reset_all_trackers())
  `HWD_TEST("reset_mid_traffic", test_reset_mid_traffic())
  `HWD_TEST("uc3_hit_latency", test_uc3_hit_latency())
  `HWD_TEST("uc4_stream", test_uc4_stream())
  `HWD_TEST("uc5_flush_traffic", test_uc5_flush_traffic())

  localparam string PeriphTestNames = {
    " reg_map reg_occupancy flush_range flush_all flush_victim_credit flush_retry_room",
    " err_rsp_idle err_data_cqid err_dup_go err_dup_half err_data_none err_go_state",
    " err_pull_order err_cmp_order err_snp_dup err_req_credit err_rsp_credit err_data_credit",
    " reset_all_trackers reset_mid_traffic uc3_hit_latency uc4_stream uc5_flush_traffic "
  };

// =============================================================================
// hwd_tb_tests_queue_order.svh : read and write of a line queued at a full bank
// =============================================================================

  localparam int QueueOrderBank    = 1;
  localparam int QueueOrderSet     = 320;
  localparam int QueueOrderRetry   = 4;
  localparam int QueueOrderIdFill  = 1;
  localparam int QueueOrderIdRead  = 9;
  localparam int QueueOrderIdWrite = 10;
  localparam int QueueOrderSettle  = 12;
  localparam int QueueOrderHold    = 150;
  localparam int QueueOrderLimit   = 5000;

  // Fill levels of the port's bank queue ahead of the pair. Each queue takes
  // four lines, so with the pair no level sends a line to a bank wait list.
  localparam int         QueueOrderLevels = 5;
  localparam int         QueueOrderMore[QueueOrderLevels]  = '{1, 3, 3, 2, 3};
  localparam int         QueueOrderFewer[QueueOrderLevels] = '{0, 0, 1, 2, 0};
  localparam logic [3:0] QueueOrderCache[QueueOrderLevels] = '{4'b1111, 4'b1111, 4'b1111,
                                                               4'b1111, 4'b0010};

  // ===========================================================================
  // Monitor
  // ===========================================================================

  longint      queue_order_line;
  longint      queue_order_read_at;
  longint      queue_order_req_at;
  d2h_req_op_e queue_order_req_op;

  always @(posedge clk) begin
    if (axi_r_valid[0] && axi_r_ready[0] && axi_r[0].last &&
        int'(axi_r[0].id) == QueueOrderIdRead)
      queue_order_read_at = cycle;
    if (d2h_req_valid && longint'(d2h_req.addr) == queue_order_line &&
        queue_order_req_at < 0) begin
      queue_order_req_at = cycle;
      queue_order_req_op = d2h_req.opcode;
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  int queue_order_next;

  function automatic longint queue_order_fresh();
    return set_line(QueueOrderBank, QueueOrderSet + queue_order_next++, 0);
  endfunction

  function automatic int queue_order_requests(longint line);
    return u_host.count_op(line, D2hRdCurr) + u_host.count_op(line, D2hRdShared) +
           u_host.count_op(line, D2hRdOwn) + u_host.count_op(line, D2hRdOwnNoData);
  endfunction

  // Returns once port 0 has taken every queued AR, AW and W, plus a few cycles
  // for the split, so the lines given so far are issued.
  task automatic queue_order_settle(string what);
    int n = 0;
    while (g_axi[0].u_axi.ar_q.size() != 0 || g_axi[0].u_axi.aw_q.size() != 0 ||
           g_axi[0].u_axi.w_q.size() != 0 || axi_ar_valid[0] || axi_aw_valid[0] ||
           axi_w_valid[0]) begin
      clocks(1);
      if (++n > QueueOrderLimit) finish_test({what, ": port 0 did not take its requests"});
    end
    clocks(QueueOrderSettle);
  endtask

  // a full-line write of port 0, returning the line it writes
  function automatic line_t queue_order_write(int id, longint line);
    int last;
    write(0, mk(id, line * LineBytes), 1'b0);
    last = g_axi[0].u_axi.aw_q.size() - 1;
    return {g_axi[0].u_axi.aw_q[last].beats[1].data, g_axi[0].u_axi.aw_q[last].beats[0].data};
  endfunction

  // ===========================================================================
  // One case
  // ===========================================================================

  // The other ports hold every tracker of the bank with misses the host does
  // not grant, and two reads and two writes of port 0 fill its retry list for
  // the bank. The older request of the pair is settled before the younger one
  // is given, so the port has issued them in that order.
  task automatic queue_order_case(bit read_first, int reads, int writes, logic [3:0] cache);
    longint held[TrkPerBank];
    longint waiting[$];
    longint line      = queue_order_fresh();
    int     rd_before = g_axi[0].u_axi.reads_done;
    int     wr_before = g_axi[0].u_axi.writes_done;
    int     rd_count  = 0;
    int     wr_count  = 0;
    int     n         = 0;
    line_t  prior     = u_host.mem_get(line);
    line_t  written;
    line_t  want;
    line_t  got;
    string  older     = "write";
    string  expected  = "the written line";
    string  what;

    if (read_first) begin
      older    = "read";
      expected = "the line before the write";
    end
    what = $sformatf("%s first, %0d reads and %0d writes ahead, read cache 0x%0h", older, reads,
                     writes, cache);
    order_clear();
    queue_order_line    = line;
    queue_order_read_at = -1;
    queue_order_req_at  = -1;

    // every tracker of the bank held
    for (int k = 0; k < TrkPerBank; k++) begin
      held[k] = queue_order_fresh();
      u_host.hold(held[k], 1'b1);
      read(1 + k % 3, mk(k % 16, held[k] * LineBytes));
    end
    for (int k = 0; k < TrkPerBank; k++) begin
      int cqid;
      wait_head(held[k], cqid);
    end
    while (u_host.jobs.size() != TrkPerBank) begin
      clocks(1);
      if (++n > QueueOrderLimit) finish_test({what, ": evictions did not drain"});
    end
    reg_expect(RegOccTrk, TrkPerBank, {what, ": OCC_TRK with the bank's trackers held"});

    // retry list filled
    for (int k = 0; k < QueueOrderRetry; k++) begin
      longint other = queue_order_fresh();
      waiting.push_back(other);
      if (k % 2) begin
        void'(queue_order_write(QueueOrderIdFill, other));
        wr_count++;
      end else begin
        read(0, mk(QueueOrderIdFill, other * LineBytes));
        rd_count++;
      end
    end
    queue_order_settle(what);
    clocks(QueueOrderHold);

    // lines ahead in the bank queue
    for (int k = 0; k < reads; k++) begin
      longint other = queue_order_fresh();
      waiting.push_back(other);
      read(0, mk(QueueOrderIdFill + 1, other * LineBytes));
      rd_count++;
    end
    for (int k = 0; k < writes; k++) begin
      longint other = queue_order_fresh();
      waiting.push_back(other);
      void'(queue_order_write(QueueOrderIdFill + 2, other));
      wr_count++;
    end
    queue_order_settle(what);

    // the pair, older one first
    if (read_first) begin
      read(0, mk(QueueOrderIdRead, line * LineBytes, 1, 5, AxiBurstIncr, cache));
      queue_order_settle(what);
      written = queue_order_write(QueueOrderIdWrite, line);
      want    = prior;
    end else begin
      written = queue_order_write(QueueOrderIdWrite, line);
      queue_order_settle(what);
      read(0, mk(QueueOrderIdRead, line * LineBytes, 1, 5, AxiBurstIncr, cache));
      want    = written;
    end
    waiting.push_back(line);
    queue_order_settle(what);
    clocks(QueueOrderHold);

    // nothing of port 0 reached the host while the bank was full
    foreach (waiting[i])
      check(queue_order_requests(waiting[i]) == 0,
            $sformatf("%s: line 0x%0h of port 0 sent a request while the bank was full", what,
                      waiting[i]));
    check(g_axi[0].u_axi.reads_done == rd_before && g_axi[0].u_axi.writes_done == wr_before,
          {what, ": port 0 completed an access while the bank was full"});

    // bank released
    for (int k = 0; k < TrkPerBank; k++) u_host.hold(held[k], 1'b0);
    wait_idle();
    check(g_axi[0].u_axi.reads_done == rd_before + rd_count + 1 &&
          g_axi[0].u_axi.writes_done == wr_before + wr_count + 1,
          $sformatf("%s: port 0 completed %0d reads and %0d writes, expected %0d and %0d", what,
                    g_axi[0].u_axi.reads_done - rd_before, g_axi[0].u_axi.writes_done - wr_before,
                    rd_count + 1, wr_count + 1));
    check(race_errors() == 0, {what, ": an access completed with an error response"});

    if (order_take(QueueOrderIdRead, got)) begin
      string seen = "a line that is neither";
      if (got === prior) seen = "the line before the write";
      else if (got === written) seen = "the written line";
      $display("queue_order: %s: read of line 0x%0h returned %s (R last at cycle %0d), %s",
               what, line, seen, queue_order_read_at,
               $sformatf("first request of the line %s at cycle %0d", queue_order_req_op.name(),
                         queue_order_req_at));
      check(got === want,
            $sformatf("%s: read of line 0x%0h returned %s, expected %s", what, line, seen,
                      expected));
    end

    // the write is the latest value
    read_line(2, line);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_queue_order_read_write();
    wait_init();
    all_ports_quiet();
    queue_order_next = 0;
    for (int i = 0; i < QueueOrderLevels; i++)
      queue_order_case(1'b1, QueueOrderMore[i], QueueOrderFewer[i], QueueOrderCache[i]);
  endtask

  task automatic test_queue_order_write_read();
    wait_init();
    all_ports_quiet();
    queue_order_next = 0;
    for (int i = 0; i < QueueOrderLevels; i++)
      queue_order_case(1'b0, QueueOrderFewer[i], QueueOrderMore[i], QueueOrderCache[i]);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("queue_order_read_write", test_queue_order_read_write())
  `HWD_TEST("queue_order_write_read", test_queue_order_write_read())

  localparam string QueueOrderTestNames = " queue_order_read_write queue_order_write_read ";

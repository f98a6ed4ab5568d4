// =============================================================================
// hwd_tb_tests_stream.svh : top-level test programs, snoop streams on one bank
// =============================================================================

  localparam int StreamBank      = 2;
  localparam int StreamPort      = 0;
  localparam int StreamOtherBank = 0;
  localparam int StreamOtherPort = 1;
  localparam int StreamCycles    = 3000;
  localparam int StreamWarmup    = 200;
  localparam int StreamAhead     = 4;
  localparam int StreamRatePct   = 90;
  localparam int StreamRspLimit  = 40;
  localparam int StreamFwdLimit  = 8;
  localparam int StreamIdleLimit = 8;
  localparam int StreamIdleReads = 4;
  localparam int StreamGiveUp    = 2000;

  // The limits are those of the turn for device requests after 48 snoop
  // grants, which the design review weighed for row Q10 and did not take.
  // The bank keeps strict snoop priority, so these tests fail while row Q10
  // stands and report how long the stream held the bank's requests back.
  //
  // Under the turn a waiting port request, replay or flush op is granted
  // after at most 48 snoop grants. The 58 cycles that hold 48 grants can also
  // hold 10 fill stalls (2 x floor(58 / 12) + min(2, 58 mod 12)), and a tag
  // write or merge bubble granted just before the run adds one. A read hit
  // therefore waits at most 59 cycles at A on top of its 7-cycle idle path.
  localparam int StreamTurnGrants = 48;
  localparam int StreamTurnStalls = 10;
  localparam int StreamTurnWait   = StreamTurnGrants + StreamTurnStalls + 1;
  localparam int StreamReadLimit  = 7 + StreamTurnWait;

  // The plan gives no cycle table for a write hit. Its line is issued once
  // the last W beat is in and its done pulse leaves at D2 like a read's line,
  // so the read table's 7 cycles are taken with 2 more for the port's write
  // buffer and B registers.
  localparam int StreamWriteIdle  = 7 + 2;
  localparam int StreamWriteLimit = StreamWriteIdle + StreamTurnWait;

  // Once the bank's snoop queue is empty its requests wait as on an idle bank
  // (microarchitecture, arbitration). An access held by the stream is granted
  // in the cycle after the last snoop's grant, and that snoop's response
  // leaves 4 cycles after the grant at the earliest, so the access is answered
  // within its idle figure of that response.
  localparam int StreamReadRelease  = StreamIdleLimit;
  localparam int StreamWriteRelease = StreamWriteIdle;

  // Every set of the bank takes one flush op, and each in-range line it holds
  // at most one more. Each op waits at most one turn and takes its own grant,
  // 60 cycles in all. The last eviction then needs the host's grant,
  // WritePull and Cmp (at most 20, 10 and 6 cycles in the host agent) and
  // its messages, which 100 cycles cover.
  localparam int StreamFlushLines = 24;
  localparam int StreamFlushOp    = StreamTurnWait + 1;
  localparam int StreamFlushLimit = (NumSets + StreamFlushLines) * StreamFlushOp + 100;

  // ===========================================================================
  // Lines of the stream bank
  // ===========================================================================

  localparam int StreamHitLines   = 16;
  localparam int StreamSnoopS     = 16;
  localparam int StreamSnoopE     = 16;
  localparam int StreamSnoopI     = 64;
  localparam int StreamSnoopM     = 48;
  localparam int StreamReadSet0   = 0;
  localparam int StreamWriteSet0  = 16;
  localparam int StreamSSet0      = 32;
  localparam int StreamESet0      = 48;
  localparam int StreamISet0      = 64;
  localparam int StreamMSet0      = 128;

  // Flush lines take their own tag, so each range holds only them. The first
  // range is flushed with the bank idle, the second under the stream.
  localparam int StreamIdleFlushK = 9;
  localparam int StreamFlushK     = 8;

  localparam int StreamKindS = 0;
  localparam int StreamKindE = 1;
  localparam int StreamKindM = 2;

  function automatic longint stream_line(int set, int k = 0);
    return set_line(StreamBank, set, k);
  endfunction

  function automatic longint stream_range_base(int k);
    return longint'(k + 1) << (BankW + SetW);
  endfunction

  function automatic longint stream_range_limit(int k);
    return (longint'(k + 2) << (BankW + SetW)) - 1;
  endfunction

  // S by read misses on port 1, E by ownership reads on port 3, M by
  // whole-line writes on port 2
  task automatic stream_install(longint line, int kind, int id);
    case (kind)
      StreamKindS: read(1, mk(id % 16, line * LineBytes));
      StreamKindE: read(3, mk(id % 16, line * LineBytes));
      default:     write(2, mk(id % 16, line * LineBytes), 1'b0);
    endcase
  endtask

  function automatic mesi_e stream_state(longint line);
    case (ref_line_state(line))
      OwnStateI: return MesiI;
      OwnStateS: return MesiS;
      OwnStateE: return MesiE;
      OwnStateM: return MesiM;
      default: begin
        tb_error($sformatf("the model holds line 0x%0h as E or M without knowing which", line));
        return MesiM;
      end
    endcase
  endfunction

  // Resident lines of the snoop pool keep their state through the stream,
  // so S and E lines take SnpData and SnpCur (E may fall to S) and M lines
  // take SnpCur. Lines the device does not hold take any snoop.
  function automatic h2d_req_op_e stream_pick(mesi_e state);
    case (state)
      MesiI:   return h2d_req_op_e'($urandom % 3);
      MesiM:   return SnpCur;
      default: return ($urandom % 2) ? SnpData : SnpCur;
    endcase
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  task automatic stream_setup(bit with_m);
    wait_init();
    all_ports_quiet();
    u_host.go_m_pct = 0;
    reg_write(RegPortCtrl, 32'h8);
    for (int i = 0; i < StreamHitLines; i++) begin
      stream_install(stream_line(StreamReadSet0 + i), StreamKindS, i);
      stream_install(set_line(StreamOtherBank, StreamReadSet0 + i, 0), StreamKindS, i);
      stream_install(stream_line(StreamWriteSet0 + i), StreamKindM, i);
    end
    for (int i = 0; i < StreamSnoopS; i++)
      stream_install(stream_line(StreamSSet0 + i), StreamKindS, i);
    for (int i = 0; i < StreamSnoopE; i++)
      stream_install(stream_line(StreamESet0 + i), StreamKindE, i);
    if (with_m)
      for (int i = 0; i < StreamSnoopM; i++)
        stream_install(stream_line(StreamMSet0 + i), StreamKindM, i);
    wait_idle();
    reg_write(RegPortCtrl, 32'h0);
    check(race_errors() == 0, "setup accesses completed with SLVERR");
    for (int i = 0; i < StreamSnoopS; i++)
      check(stream_state(stream_line(StreamSSet0 + i)) == MesiS,
            $sformatf("setup left line 0x%0h out of S", stream_line(StreamSSet0 + i)));
    for (int i = 0; i < StreamSnoopE; i++)
      check(stream_state(stream_line(StreamESet0 + i)) == MesiE,
            $sformatf("setup left line 0x%0h out of E", stream_line(StreamESet0 + i)));
    if (with_m)
      for (int i = 0; i < StreamSnoopM; i++)
        check(stream_state(stream_line(StreamMSet0 + i)) == MesiM,
              $sformatf("setup left line 0x%0h out of M", stream_line(StreamMSet0 + i)));
  endtask

  function automatic void stream_pool_plain(output longint pool[$]);
    pool.delete();
    for (int i = 0; i < StreamSnoopI; i++) pool.push_back(stream_line(StreamISet0 + i, 20));
    for (int i = 0; i < StreamSnoopS; i++) pool.push_back(stream_line(StreamSSet0 + i));
    for (int i = 0; i < StreamSnoopE; i++) pool.push_back(stream_line(StreamESet0 + i));
  endfunction

  // ===========================================================================
  // Snoop stream
  // ===========================================================================

  bit          stream_on;
  longint      stream_free[$];
  longint      stream_busy[$];
  h2d_req_op_e stream_op[longint];
  d2h_rsp_op_e stream_want[longint];
  longint      stream_rsp_worst;
  string       stream_rsp_what;
  longint      stream_fwd_worst;
  int          stream_fwd_count;
  int          stream_snoops;
  int          stream_sent_base;
  longint      stream_from;
  int          stream_rate_pct;
  longint      stream_last_rsp;

  function automatic void stream_measure(longint line);
    longint      accept  = u_host.snp_accept_at[line];
    longint      latency = u_host.snp_rsp_at[line] - accept;
    d2h_rsp_op_e got     = d2h_rsp_op_e'(u_host.rsp_last[line]);
    string       name    = $sformatf("%s to line 0x%0h", stream_op[line].name(), line);
    stream_snoops++;
    if (u_host.snp_rsp_at[line] > stream_last_rsp) stream_last_rsp = u_host.snp_rsp_at[line];
    check(got == stream_want[line], $sformatf("%s got %s, expected %s", name, got.name(),
                                              stream_want[line].name()));
    if (latency > StreamRspLimit)
      tb_error($sformatf("%s answered %0d cycles after acceptance, limit %0d", name, latency,
                         StreamRspLimit));
    if (latency > stream_rsp_worst) begin
      stream_rsp_worst = latency;
      stream_rsp_what  = name;
    end
    if (got inside {RspSFwdM, RspIFwdM, RspVFwdV}) begin
      longint gap = u_host.snp_data_at.exists(line)
                    ? u_host.snp_data_at[line] - u_host.snp_rsp_at[line] : -1;
      check(u_host.snp_data_at.exists(line) && u_host.snp_data_at[line] >= accept,
            $sformatf("%s sent %s without data", name, got.name()));
      check(gap >= 0 && gap <= StreamFwdLimit,
            $sformatf("%s sent its data %0d cycles after %s, limit %0d", name, gap, got.name(),
                      StreamFwdLimit));
      if (gap > stream_fwd_worst) stream_fwd_worst = gap;
      stream_fwd_count++;
    end
  endfunction

  function automatic void stream_harvest();
    longint keep[$];
    foreach (stream_busy[i]) begin
      if (u_host.cpu_idle(stream_busy[i])) begin
        stream_measure(stream_busy[i]);
        stream_free.push_back(stream_busy[i]);
      end else begin
        keep.push_back(stream_busy[i]);
      end
    end
    stream_busy = keep;
  endfunction

  function automatic int stream_unsent();
    int n = 0;
    foreach (u_host.cpu[line]) if (!u_host.cpu[line].snp_sent) n++;
    return n;
  endfunction

  // A few snoops always wait at the host, so it sends one in every cycle in
  // which it holds a credit.
  function automatic void stream_top_up();
    int n = stream_unsent();
    while (n < StreamAhead && stream_free.size() > 0) begin
      longint      line  = stream_free.pop_front();
      mesi_e       state = stream_state(line);
      h2d_req_op_e op    = stream_pick(state);
      stream_op[line]   = op;
      stream_want[line] = snoop_expect(op, state);
      u_host.script_snoop(line, op);
      stream_busy.push_back(line);
      n++;
    end
  endfunction

  task automatic stream_run();
    while (stream_on) begin
      stream_harvest();
      stream_top_up();
      clocks(1);
    end
  endtask

  task automatic stream_start(longint pool[$]);
    stream_free      = pool;
    stream_busy.delete();
    stream_rsp_worst = 0;
    stream_rsp_what  = "none";
    stream_fwd_worst = 0;
    stream_fwd_count = 0;
    stream_snoops    = 0;
    stream_last_rsp  = 0;
    stream_on        = 1'b1;
    fork
      stream_run();
    join_none
    clocks(StreamWarmup);
    stream_sent_base = u_host.snp_sent_count;
    stream_from      = cycle;
  endtask

  task automatic stream_stop(string name);
    longint span = cycle - stream_from;
    int     sent = u_host.snp_sent_count - stream_sent_base;
    int     n    = 0;
    stream_on = 1'b0;
    clocks(1);
    while (stream_busy.size() > 0) begin
      clocks(1);
      stream_harvest();
      if (++n > StreamGiveUp) finish_test($sformatf("%s: snoops of the stream not answered", name));
    end
    stream_rate_pct = (span > 0) ? int'(longint'(sent) * 100 / span) : 0;
    check(stream_rate_pct >= StreamRatePct,
          $sformatf("%s: %0d snoops in %0d cycles, below %0d per 100 cycles", name, sent, span,
                    StreamRatePct));
    check(stream_snoops > 0, $sformatf("%s: no snoop was measured", name));
  endtask

  // ===========================================================================
  // Port under test
  // ===========================================================================

  // One access is open on the port at a time, so each answer belongs to the
  // last AR or W burst.
  longint stream_ar_at;
  longint stream_w_at;
  bit     stream_r_first;
  longint stream_port_wait;
  longint stream_port_at;
  int     stream_port_done;

  always @(posedge clk) begin
    if (axi_ar_valid[StreamPort] && axi_ar_ready[StreamPort]) begin
      stream_ar_at   = cycle;
      stream_r_first = 1'b1;
    end
    if (axi_r_valid[StreamPort] && axi_r_ready[StreamPort] && stream_r_first) begin
      stream_r_first   = 1'b0;
      stream_port_wait = cycle - stream_ar_at;
      stream_port_at   = cycle;
      stream_port_done++;
    end
    if (axi_w_valid[StreamPort] && axi_w_ready[StreamPort] && axi_w[StreamPort].last)
      stream_w_at = cycle;
    if (axi_b_valid[StreamPort] && axi_b_ready[StreamPort]) begin
      stream_port_wait = cycle - stream_w_at;
      stream_port_at   = cycle;
      stream_port_done++;
    end
  end

  longint stream_open_line;
  bit     stream_open_write;
  int     stream_open_done;

  function automatic void stream_issue(bit is_write, longint line, int id, bit partial);
    stream_open_line  = line;
    stream_open_write = is_write;
    stream_open_done  = stream_port_done;
    if (is_write) write(StreamPort, mk(id, line * LineBytes), partial);
    else read(StreamPort, mk(id, line * LineBytes));
  endfunction

  function automatic bit stream_answered();
    return stream_port_done != stream_open_done;
  endfunction

  // A conditional on string literals pads the shorter one, so names are
  // picked by if.
  function automatic string stream_access(bit is_write);
    if (is_write) return "write";
    return "read";
  endfunction

  function automatic string stream_measured(bit is_write);
    if (is_write) return "its last W beat";
    return "AR acceptance";
  endfunction

  function automatic void stream_account(string name, int limit, inout int count,
                                         inout longint worst);
    if (stream_port_wait > limit)
      tb_error($sformatf("%s: %s of line 0x%0h answered %0d cycles after %s, limit %0d", name,
                         stream_access(stream_open_write), stream_open_line,
                         stream_port_wait,
                         stream_measured(stream_open_write), limit));
    if (stream_port_wait > worst) worst = stream_port_wait;
    count++;
  endfunction

  task automatic stream_wait_answer(string name, longint give_up);
    longint from = cycle;
    while (!stream_answered()) begin
      clocks(1);
      if (cycle - from > give_up)
        finish_test($sformatf("%s: %s of line 0x%0h not answered %0d cycles after it was issued",
                              name, stream_access(stream_open_write), stream_open_line,
                              cycle - from));
    end
    while (!g_axi[StreamPort].u_axi.idle()) clocks(1);
  endtask

  task automatic stream_idle_reads(string name);
    int     count = 0;
    longint worst = 0;
    for (int i = 0; i < StreamIdleReads; i++) begin
      stream_issue(1'b0, stream_line(StreamReadSet0 + i), i, 1'b0);
      stream_wait_answer(name, StreamGiveUp);
      stream_account({name, ", idle bank"}, StreamIdleLimit, count, worst);
      clocks(4);
    end
    $display("%s: idle read hit, first R beat %0d cycles after AR acceptance, limit %0d", name,
             worst, StreamIdleLimit);
  endtask

  // Reads or writes of the bank's hit lines, one at a time with short gaps,
  // for the length of the stream. Writes alternate whole and partial lines.
  // An access still open when the stream ends is left open.
  task automatic stream_port_run(bit is_write, string name, int limit, output int count,
                                 output longint worst, output bit open);
    longint stop = cycle + StreamCycles;
    int     set0 = is_write ? StreamWriteSet0 : StreamReadSet0;
    count = 0;
    worst = 0;
    open  = 1'b0;
    while (cycle < stop) begin
      stream_issue(is_write, stream_line(set0 + int'($urandom % StreamHitLines)), count % 16,
                   count[0]);
      while (!stream_answered() && cycle < stop) clocks(1);
      if (!stream_answered()) begin
        open = 1'b1;
        return;
      end
      stream_account(name, limit, count, worst);
      while (!g_axi[StreamPort].u_axi.idle()) clocks(1);
      clocks(int'($urandom % 4));
    end
  endtask

  // Read hits of another bank on another port go on beside the stream.
  bit     stream_other_on;
  int     stream_other_count;
  longint stream_other_worst;

  task automatic stream_other_run();
    int     id = 0;
    longint latency;
    stream_other_count = 0;
    stream_other_worst = 0;
    while (stream_other_on) begin
      read(StreamOtherPort, mk(id, set_line(StreamOtherBank, StreamReadSet0 + id, 0) * LineBytes));
      while (!g_axi[StreamOtherPort].u_axi.idle()) clocks(1);
      latency = g_axi[StreamOtherPort].u_axi.last_rd_latency;
      if (latency > StreamIdleLimit)
        tb_error($sformatf("read of bank %0d on port %0d answered %0d cycles after AR %s %0d",
                           StreamOtherBank, StreamOtherPort, latency, "acceptance, limit",
                           StreamIdleLimit));
      if (latency > stream_other_worst) stream_other_worst = latency;
      stream_other_count++;
      id = (id + 1) % StreamHitLines;
      clocks(2);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic stream_port_test(string name, bit is_write, bit forward);
    longint pool[$];
    longint worst;
    longint after = 0;
    int     count;
    bit     open;
    int     limit = is_write ? StreamWriteLimit : StreamReadLimit;
    int     held_limit = is_write ? StreamWriteRelease : StreamReadRelease;
    stream_setup(forward);
    stream_idle_reads(name);
    if (forward) begin
      for (int i = 0; i < StreamSnoopM; i++) pool.push_back(stream_line(StreamMSet0 + i));
    end else begin
      stream_pool_plain(pool);
    end
    stream_start(pool);
    stream_other_on = 1'b1;
    fork
      stream_other_run();
    join_none
    stream_port_run(is_write, name, limit, count, worst, open);
    stream_other_on = 1'b0;
    stream_stop(name);

    // an access held for the whole stream
    if (open) begin
      stream_wait_answer(name, StreamGiveUp);
      stream_account(name, limit, count, worst);
      after = stream_port_at - stream_last_rsp;
      $display("%s: the %s open at the end of the stream was answered %0d cycles after %s",
               name, stream_access(is_write), after, "the last snoop response");
      check(after <= held_limit,
            $sformatf("%s: held %s answered %0d cycles after the last snoop response, limit %0d",
                      name, stream_access(is_write), after, held_limit));
    end
    wait_idle();
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", name));

    $display("%s: %0d %ss, worst answer %0d cycles after %s (limit %0d), %0d snoops at %0d %s",
             name, count, stream_access(is_write), worst, stream_measured(is_write), limit,
             stream_snoops, stream_rate_pct,
             $sformatf("per 100 cycles, worst response %0d cycles after acceptance %s, %s",
                       stream_rsp_worst,
                       $sformatf("(limit %0d, %s)", StreamRspLimit, stream_rsp_what),
                       $sformatf("%0d forwarded, worst data %0d cycles after its response",
                                 stream_fwd_count, stream_fwd_worst)));
    $display("%s: %0d reads of bank %0d on port %0d beside the stream, worst %0d cycles %s %0d)",
             name, stream_other_count, StreamOtherBank, StreamOtherPort, stream_other_worst,
             "after AR acceptance (limit", StreamIdleLimit);
    check(count > 0, $sformatf("%s: no access of the port was measured", name));
    check(stream_other_count > 0,
          $sformatf("%s: no read of bank %0d was measured", name, StreamOtherBank));
    if (forward)
      check(stream_fwd_count == stream_snoops,
            $sformatf("%s: %0d of %0d snoops forwarded data", name, stream_fwd_count,
                      stream_snoops));
  endtask

  // Flush lines of one tag in the stream bank, a third each in S, E and M.
  task automatic stream_flush_lines(int k, output longint dirty[$], output longint clean[$],
                                    output longint exclusive[$]);
    dirty.delete();
    clean.delete();
    exclusive.delete();
    reg_write(RegPortCtrl, 32'h8);
    for (int i = 0; i < StreamFlushLines; i++) begin
      longint line = stream_line(i, k);
      case (i % 3)
        StreamKindS: clean.push_back(line);
        StreamKindE: exclusive.push_back(line);
        default:     dirty.push_back(line);
      endcase
      stream_install(line, i % 3, i);
    end
    wait_idle();
    reg_write(RegPortCtrl, 32'h0);
  endtask

  // Waits for the flush interrupt up to cycle `deadline`, and returns -1
  // when it has not risen by then.
  task automatic stream_flush_wait(longint start, longint deadline, output longint took);
    while (!irq && cycle < deadline) clocks(1);
    took = irq ? cycle - start : -1;
  endtask

  task automatic test_stream_snoop_flush();
    string  name = "stream_snoop_flush";
    longint pool[$];
    longint dirty[$];
    longint clean[$];
    longint exclusive[$];
    longint idle_dirty[$];
    longint idle_clean[$];
    longint idle_exclusive[$];
    int     dirty_before[$];
    longint start;
    longint took;
    longint idle_took;

    stream_setup(1'b0);
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);
    stream_flush_lines(StreamIdleFlushK, idle_dirty, idle_clean, idle_exclusive);
    stream_flush_lines(StreamFlushK, dirty, clean, exclusive);
    foreach (dirty[i]) dirty_before.push_back(u_host.count_op(dirty[i], D2hDirtyEvict));

    // reference run of the same size with the bank idle
    flush_start(1'b0, stream_range_base(StreamIdleFlushK), stream_range_limit(StreamIdleFlushK));
    start = cycle;
    stream_flush_wait(start, start + StreamFlushLimit, idle_took);
    if (idle_took < 0) finish_test($sformatf("%s: flush of the idle bank not done in %0d cycles",
                                             name, StreamFlushLimit));
    $display("%s: flush of %0d lines with the bank idle done %0d cycles after its start", name,
             StreamFlushLines, idle_took);
    wait_idle();
    reg_write(RegFlushStatus, 32'h2);
    reg_write(RegIrqStatus, 32'h1 << IrqFlush);
    clocks(4);

    // The stream runs until the flush is done or its limit has passed.
    stream_pool_plain(pool);
    stream_start(pool);
    flush_start(1'b0, stream_range_base(StreamFlushK), stream_range_limit(StreamFlushK));
    start = cycle;
    stream_flush_wait(start, start + StreamFlushLimit + 1, took);
    clocks(100);
    stream_stop(name);
    if (took < 0) begin
      stream_flush_wait(start, cycle + StreamGiveUp, took);
      if (took < 0) finish_test($sformatf("%s: flush not done %0d cycles after the stream ended",
                                          name, StreamGiveUp));
      $display("%s: the flush was done %0d cycles after the last snoop response", name,
               start + took - stream_last_rsp);
    end
    wait_idle();

    $display("%s: flush of %0d lines done %0d cycles after its start (limit %0d), %s",
             name, StreamFlushLines, took, StreamFlushLimit,
             $sformatf("%0d snoops at %0d per 100 cycles, worst response %0d cycles %s (%s)",
                       stream_snoops, stream_rate_pct, stream_rsp_worst,
                       $sformatf("after acceptance (limit %0d)", StreamRspLimit),
                       stream_rsp_what));
    check(took <= StreamFlushLimit,
          $sformatf("%s: flush took %0d cycles, limit %0d", name, took, StreamFlushLimit));

    // nothing left in range, every dirty line written back once
    foreach (exclusive[i]) begin
      check(u_host.count_op(exclusive[i], D2hCleanEvict) == 1 &&
            u_host.count_op(exclusive[i], D2hDirtyEvict) == 0,
            $sformatf("%s: E line 0x%0h left by %0d CleanEvicts", name, exclusive[i],
                      u_host.count_op(exclusive[i], D2hCleanEvict)));
      check(u_host.dir_get(exclusive[i]) != DirEm,
            $sformatf("%s: line 0x%0h in range still owned after the flush", name,
                      exclusive[i]));
    end
    foreach (dirty[i])
      check(stream_state(dirty[i]) == MesiI,
            $sformatf("%s: line 0x%0h in range still held after the flush", name, dirty[i]));
    foreach (exclusive[i])
      check(stream_state(exclusive[i]) == MesiI,
            $sformatf("%s: line 0x%0h in range still held after the flush", name, exclusive[i]));
    flush_after_checks(dirty, clean, dirty_before);
    foreach (exclusive[i]) snoop_and_check(exclusive[i], SnpInv, RspIHitI, "flushed E line");
    check(race_errors() == 0, $sformatf("%s: an access completed with SLVERR", name));
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("stream_snoop_read", stream_port_test("stream_snoop_read", 1'b0, 1'b0))
  `HWD_TEST("stream_snoop_write", stream_port_test("stream_snoop_write", 1'b1, 1'b0))
  `HWD_TEST("stream_snoop_fwd", stream_port_test("stream_snoop_fwd", 1'b0, 1'b1))
  `HWD_TEST("stream_snoop_flush", test_stream_snoop_flush())

  localparam string StreamTestNames = {
    " stream_snoop_read stream_snoop_write stream_snoop_fwd stream_snoop_flush "
  };

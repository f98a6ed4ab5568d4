// =============================================================================
// hwd_tb_tests_axi.svh : top-level test programs, AXI port limits
// =============================================================================

  localparam int          LockSet      = 40;
  localparam logic [15:0] LockIds      = 16'hFF00;

  localparam longint      LongPage0    = 16;
  localparam longint      PageBytes    = 4096;

  localparam int          WbufLines    = WrBufLines;
  localparam int          WbufBurstCap = 32;

  // A port holds 32 write bursts, and a smaller write buffer holds fewer,
  // because every burst keeps at least one of its lines.
  localparam int          WbufBursts   = (WbufLines < WbufBurstCap) ? WbufLines : WbufBurstCap;
  localparam int          WbufLinesPer = 4;
  localparam int          WbufLong     = 20;
  localparam int          WbufShort    = 40;
  localparam longint      WbufLine0    = 'h40000;
  localparam int          WbufQuiet    = 400;

  localparam int          BusySet0     = 200;
  localparam int          BusyWindow   = 400;
  localparam int          BusyPassSet  = 220;

  // ===========================================================================
  // Port monitor
  // ===========================================================================

  longint axi_r_resp[NumPorts][4];
  longint axi_b_resp[NumPorts][4];
  longint axi_r_locked[NumPorts][4];
  longint axi_b_locked[NumPorts][4];
  longint axi_ar_lock_count[NumPorts];
  longint axi_aw_lock_count[NumPorts];
  longint axi_w_beats[NumPorts];
  longint axi_w_last_at[NumPorts];
  longint axi_aw_count[NumPorts];
  longint axi_aw_last_at[NumPorts];
  longint axi_aw_at[NumPorts][$];
  longint axi_long_ar[3];
  longint axi_long_aw[3];
  longint axi_narrow_long[2];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_r_valid[p] && axi_r_ready[p]) begin
        axi_r_resp[p][int'(axi_r[p].resp)]++;
        if (LockIds[axi_r[p].id]) axi_r_locked[p][int'(axi_r[p].resp)]++;
      end
      if (axi_b_valid[p] && axi_b_ready[p]) begin
        axi_b_resp[p][int'(axi_b[p].resp)]++;
        if (LockIds[axi_b[p].id]) axi_b_locked[p][int'(axi_b[p].resp)]++;
      end

      if (axi_ar_valid[p] && axi_ar_ready[p]) begin
        if (axi_ar[p].lock) axi_ar_lock_count[p]++;
        if (axi_ar[p].len >= 16 && axi_ar[p].burst != AxiBurstWrap) begin
          axi_long_ar[int'(axi_ar[p].burst)]++;
          if (axi_ar[p].size < 5) axi_narrow_long[0]++;
        end
      end
      if (axi_aw_valid[p] && axi_aw_ready[p]) begin
        axi_aw_count[p]++;
        axi_aw_last_at[p] = cycle;
        axi_aw_at[p].push_back(cycle);
        if (axi_aw[p].lock) axi_aw_lock_count[p]++;
        if (axi_aw[p].len >= 16 && axi_aw[p].burst != AxiBurstWrap) begin
          axi_long_aw[int'(axi_aw[p].burst)]++;
          if (axi_aw[p].size < 5) axi_narrow_long[1]++;
        end
      end
      if (axi_w_valid[p] && axi_w_ready[p]) begin
        axi_w_beats[p]++;
        axi_w_last_at[p] = cycle;
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int axi_done(int port, bit write);
    case (port)
      0:       return write ? g_axi[0].u_axi.writes_done : g_axi[0].u_axi.reads_done;
      1:       return write ? g_axi[1].u_axi.writes_done : g_axi[1].u_axi.reads_done;
      2:       return write ? g_axi[2].u_axi.writes_done : g_axi[2].u_axi.reads_done;
      default: return write ? g_axi[3].u_axi.writes_done : g_axi[3].u_axi.reads_done;
    endcase
  endfunction

  function automatic void axi_set_lock(logic [15:0] ids);
    g_axi[0].u_axi.lock_ids = ids;
    g_axi[1].u_axi.lock_ids = ids;
    g_axi[2].u_axi.lock_ids = ids;
    g_axi[3].u_axi.lock_ids = ids;
  endfunction

  function automatic int axi_requests(longint line);
    return u_host.count_op(line, D2hRdCurr) + u_host.count_op(line, D2hRdShared) +
           u_host.count_op(line, D2hRdOwn) + u_host.count_op(line, D2hRdOwnNoData);
  endfunction

  function automatic void axi_expect_op(longint line, d2h_req_op_e op, int count, string what);
    int total = axi_requests(line);
    check(u_host.count_op(line, op) == count && total == count,
          $sformatf("%s: line 0x%0h sent %0d %s and %0d device requests in all, expected %0d",
                    what, line, u_host.count_op(line, op), op.name(), total, count));
  endfunction

  function automatic void axi_expect_clean_responses();
    for (int p = 0; p < NumPorts; p++) begin
      check(axi_r_resp[p][AxiRespExOkay] == 0 && axi_b_resp[p][AxiRespExOkay] == 0,
            $sformatf("port %0d returned EXOKAY on %0d R beats and %0d B", p,
                      axi_r_resp[p][AxiRespExOkay], axi_b_resp[p][AxiRespExOkay]));
      check(port_errors(p) == 0, $sformatf("port %0d returned a response other than OKAY", p));
    end
  endfunction

  // waits until the port has held a W beat or AW for `quiet` cycles without taking it
  task automatic axi_wait_stop(int port, bit on_aw, int quiet, string what);
    longint since = cycle;
    int     n     = 0;
    forever begin
      longint last = on_aw ? axi_aw_last_at[port] : axi_w_last_at[port];
      bit     held = on_aw ? axi_aw_valid[port] : axi_w_valid[port];
      if (last < since) last = since;
      if (held && cycle - last >= quiet) break;
      clocks(1);
      if (++n > 20000) finish_test($sformatf("%s: port %0d never stopped taking %s", what, port,
                                             on_aw ? "AW" : "W"));
    end
  endtask

  task automatic axi_wait_writes(int port, int count, string what);
    int n = 0;
    while (axi_done(port, 1'b1) < count) begin
      clocks(1);
      if (++n > 20000) finish_test($sformatf("%s: port %0d wrote %0d bursts, expected %0d", what,
                                             port, axi_done(port, 1'b1), count));
    end
  endtask

  // ===========================================================================
  // Exclusive access
  // ===========================================================================

  task automatic test_axi_lock();
    longint line_a[NumPorts];
    longint line_b[NumPorts];
    longint line_c[NumPorts];
    longint line_d[NumPorts];
    int     reads0[NumPorts];
    int     writes0[NumPorts];
    longint beats;

    wait_init();
    all_ports_quiet();
    axi_set_lock(LockIds);
    for (int p = 0; p < NumPorts; p++) begin
      line_a[p]  = set_line(p, LockSet, p);
      line_b[p]  = set_line((p + 1) % NumBanks, LockSet + 1, p);
      line_c[p]  = set_line((p + 2) % NumBanks, LockSet + 2, p);
      line_d[p]  = set_line((p + 3) % NumBanks, LockSet + 3, p);
      reads0[p]  = axi_done(p, 1'b0);
      writes0[p] = axi_done(p, 1'b1);
    end

    // read misses, allocating and not
    for (int p = 0; p < NumPorts; p++) begin
      read(p, mk(9, line_a[p] * LineBytes));
      read(p, mk(8, line_d[p] * LineBytes, 1, 5, AxiBurstIncr, 4'b0000));
    end
    wait_idle();
    for (int p = 0; p < NumPorts; p++) begin
      axi_expect_op(line_a[p], D2hRdShared, 1, $sformatf("port %0d exclusive read miss", p));
      axi_expect_op(line_d[p], D2hRdCurr, 1, $sformatf("port %0d exclusive RdCurr miss", p));
    end

    // narrow read hit, write misses full and partial
    for (int p = 0; p < NumPorts; p++) begin
      read(p, mk(10, line_a[p] * LineBytes + 'h14, 7, 2));
      write(p, mk(11, line_b[p] * LineBytes), 1'b0);
      write(p, mk(12, line_c[p] * LineBytes + 3, 4, 3), 1'b1);
    end
    wait_idle();
    for (int p = 0; p < NumPorts; p++) begin
      axi_expect_op(line_a[p], D2hRdShared, 1, $sformatf("port %0d exclusive read hit", p));
      axi_expect_op(line_b[p], D2hRdOwnNoData, 1, $sformatf("port %0d exclusive full write", p));
      axi_expect_op(line_c[p], D2hRdOwn, 1, $sformatf("port %0d exclusive partial write", p));
    end

    // Each write on line A closes an exclusive pair with the read above, same
    // ID and bytes, and must land although the response is OKAY.
    for (int p = 0; p < NumPorts; p++) begin
      write(p, mk(10, line_a[p] * LineBytes + 'h14, 7, 2), 1'b0);
      write(p, mk(13, line_b[p] * LineBytes + 32, 0, 5), 1'b1);
    end
    wait_idle();
    for (int p = 0; p < NumPorts; p++) begin
      check(u_host.count_op(line_a[p], D2hRdOwn) == 1,
            $sformatf("port %0d: exclusive write to an S line sent %0d RdOwn, expected 1", p,
                      u_host.count_op(line_a[p], D2hRdOwn)));
      axi_expect_op(line_b[p], D2hRdOwnNoData, 1, $sformatf("port %0d exclusive write hit", p));
    end

    // read back, exclusive and normal, one ID in order
    for (int p = 0; p < NumPorts; p++) begin
      read(p, mk(15, line_a[p] * LineBytes));
      read(p, mk(15, line_b[p] * LineBytes));
      read(p, mk(15, line_c[p] * LineBytes));
      read(p, mk(1, line_a[p] * LineBytes));
    end
    wait_idle();
    for (int p = 0; p < NumPorts; p++) begin
      check(axi_requests(line_a[p]) == 2 && axi_requests(line_b[p]) == 1 &&
            axi_requests(line_c[p]) == 1,
            $sformatf("port %0d: a read of an owned line sent a device request", p));
      check(axi_done(p, 1'b0) == reads0[p] + 7 && axi_done(p, 1'b1) == writes0[p] + 4,
            $sformatf("port %0d completed %0d reads and %0d writes, expected 7 and 4", p,
                      axi_done(p, 1'b0) - reads0[p], axi_done(p, 1'b1) - writes0[p]));

      // 2 + 2 + 8 + 6 R beats and 4 B with lock set
      beats = axi_r_locked[p][AxiRespOkay] + axi_r_locked[p][AxiRespExOkay] +
              axi_r_locked[p][AxiRespSlvErr] + axi_r_locked[p][AxiRespDecErr];
      check(axi_ar_lock_count[p] == 6 && axi_aw_lock_count[p] == 4,
            $sformatf("port %0d accepted %0d AR and %0d AW with lock set, expected 6 and 4", p,
                      axi_ar_lock_count[p], axi_aw_lock_count[p]));
      check(beats == 18 && axi_r_locked[p][AxiRespOkay] == 18,
            $sformatf("port %0d: %0d of %0d exclusive R beats OKAY, %0d EXOKAY, expected 18", p,
                      axi_r_locked[p][AxiRespOkay], beats, axi_r_locked[p][AxiRespExOkay]));
      check(axi_b_locked[p][AxiRespOkay] == 4,
            $sformatf("port %0d: %0d exclusive B OKAY and %0d EXOKAY, expected 4 OKAY", p,
                      axi_b_locked[p][AxiRespOkay], axi_b_locked[p][AxiRespExOkay]));
      $display("lock: port %0d, %0d AR and %0d AW exclusive, %0d R beats and %0d B all OKAY",
               p, axi_ar_lock_count[p], axi_aw_lock_count[p], axi_r_locked[p][AxiRespOkay],
               axi_b_locked[p][AxiRespOkay]);
    end
    axi_expect_clean_responses();
    axi_set_lock('0);
  endtask

  // ===========================================================================
  // Bursts above 16 beats
  // ===========================================================================

  typedef struct {
    int         id;
    int         page;
    longint     offset;
    int         len;
    int         size;
    axi_burst_e kind;
    bit         partial;
    logic [3:0] cache;
  } long_shape_t;

  function automatic long_shape_t long_shape(int id, int page, longint offset, int len, int size,
                                             axi_burst_e kind, bit partial,
                                             logic [3:0] cache = 4'b1111);
    long_shape_t s;
    s.id      = id;
    s.page    = page;
    s.offset  = offset;
    s.len     = len;
    s.size    = size;
    s.kind    = kind;
    s.partial = partial;
    s.cache   = cache;
    return s;
  endfunction

  function automatic burst_t long_burst(int port, long_shape_t s);
    longint page = (LongPage0 + 8 * port + s.page) * PageBytes;
    return mk(s.id, page + s.offset, s.len, s.size, s.kind, s.cache);
  endfunction

  // every line a burst touches
  function automatic void long_lines(burst_t b, ref longint lines[$]);
    for (int i = 0; i <= b.len; i++) begin
      longint line = line_of(beat_addr(b, i));
      if (lines.size() == 0 || lines[$] != line) lines.push_back(line);
    end
  endfunction

  task automatic test_axi_long_burst();
    long_shape_t wr[$];
    long_shape_t rd[$];
    longint      lines[$];
    burst_t      b;
    int          reads0[NumPorts];
    int          writes0[NumPorts];
    longint      start;

    wait_init();
    all_ports_quiet();

    // writes, full size, narrow and FIXED
    wr.push_back(long_shape(1, 0, 'h000, 127, 5, AxiBurstIncr,  1'b0));
    wr.push_back(long_shape(2, 1, 'h105, 16,  5, AxiBurstIncr,  1'b1));
    wr.push_back(long_shape(2, 1, 'h800, 63,  5, AxiBurstIncr,  1'b0));
    wr.push_back(long_shape(7, 5, 'hDC0, 16,  5, AxiBurstIncr,  1'b0));
    wr.push_back(long_shape(3, 2, 'h000, 255, 4, AxiBurstIncr,  1'b1));
    wr.push_back(long_shape(3, 3, 'h203, 255, 0, AxiBurstIncr,  1'b0));
    wr.push_back(long_shape(4, 3, 'h402, 200, 2, AxiBurstIncr,  1'b1));
    wr.push_back(long_shape(4, 3, 'h808, 99,  3, AxiBurstIncr,  1'b0));
    wr.push_back(long_shape(5, 4, 'h040, 255, 5, AxiBurstFixed, 1'b1));
    wr.push_back(long_shape(5, 4, 'h08A, 40,  3, AxiBurstFixed, 1'b0));
    wr.push_back(long_shape(6, 4, 'h120, 16,  5, AxiBurstFixed, 1'b1));

    // read back, then misses, with IDs shared so that order per ID is checked
    rd.push_back(long_shape(1, 0, 'h000, 127, 5, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(1, 1, 'h105, 16,  5, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(1, 1, 'h800, 63,  5, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(2, 2, 'h000, 255, 4, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(2, 3, 'h203, 255, 0, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(3, 3, 'h402, 200, 2, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(3, 3, 'h808, 99,  3, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(4, 4, 'h040, 255, 5, AxiBurstFixed, 1'b0));
    rd.push_back(long_shape(4, 4, 'h08A, 40,  3, AxiBurstFixed, 1'b0));
    rd.push_back(long_shape(5, 4, 'h120, 16,  5, AxiBurstFixed, 1'b0));
    rd.push_back(long_shape(5, 5, 'hDC0, 16,  5, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(6, 6, 'h000, 127, 5, AxiBurstIncr,  1'b0));
    rd.push_back(long_shape(6, 7, 'h3C0, 255, 2, AxiBurstIncr,  1'b0, 4'b0000));
    rd.push_back(long_shape(7, 7, 'hC10, 255, 5, AxiBurstFixed, 1'b0));

    for (int p = 0; p < NumPorts; p++) begin
      reads0[p]  = axi_done(p, 1'b0);
      writes0[p] = axi_done(p, 1'b1);
    end

    start = cycle;
    foreach (wr[i])
      for (int p = 0; p < NumPorts; p++) write(p, long_burst(p, wr[i]), wr[i].partial);
    wait_idle();
    $display("long: %0d writes per port done in %0d cycles", wr.size(), cycle - start);

    // whole lines of full-strobe bursts send RdOwnNoData, all others RdOwn
    for (int p = 0; p < NumPorts; p++) begin
      lines.delete();
      long_lines(long_burst(p, wr[0]), lines);
      long_lines(long_burst(p, wr[2]), lines);
      foreach (lines[i]) axi_expect_op(lines[i], D2hRdOwnNoData, 1,
                                       $sformatf("port %0d full-size long write", p));
      lines.delete();
      long_lines(long_burst(p, wr[4]), lines);
      long_lines(long_burst(p, wr[8]), lines);
      foreach (lines[i]) axi_expect_op(lines[i], D2hRdOwn, 1,
                                       $sformatf("port %0d partial long write", p));
      check(axi_done(p, 1'b1) == writes0[p] + wr.size(),
            $sformatf("port %0d completed %0d of %0d long writes", p,
                      axi_done(p, 1'b1) - writes0[p], wr.size()));
    end

    start = cycle;
    foreach (rd[i]) for (int p = 0; p < NumPorts; p++) read(p, long_burst(p, rd[i]));
    wait_idle();
    $display("long: %0d reads per port done in %0d cycles", rd.size(), cycle - start);

    for (int p = 0; p < NumPorts; p++) begin
      lines.delete();
      long_lines(long_burst(p, rd[0]), lines);
      long_lines(long_burst(p, rd[3]), lines);
      foreach (lines[i]) check(axi_requests(lines[i]) == 1,
                               $sformatf("port %0d: read of written line 0x%0h missed", p,
                                         lines[i]));
      lines.delete();
      long_lines(long_burst(p, rd[11]), lines);
      long_lines(long_burst(p, rd[13]), lines);
      foreach (lines[i]) axi_expect_op(lines[i], D2hRdShared, 1,
                                       $sformatf("port %0d long read miss", p));
      lines.delete();
      long_lines(long_burst(p, rd[12]), lines);
      foreach (lines[i]) axi_expect_op(lines[i], D2hRdCurr, 1,
                                       $sformatf("port %0d long non-allocating read", p));
      check(axi_done(p, 1'b0) == reads0[p] + rd.size(),
            $sformatf("port %0d completed %0d of %0d long reads", p,
                      axi_done(p, 1'b0) - reads0[p], rd.size()));
    end

    // the stimulus itself
    check(axi_long_aw[AxiBurstIncr] == 8 * NumPorts && axi_long_aw[AxiBurstFixed] == 3 * NumPorts,
          $sformatf("%0d INCR and %0d FIXED writes above 16 beats accepted, expected %0d and %0d",
                    axi_long_aw[AxiBurstIncr], axi_long_aw[AxiBurstFixed], 8 * NumPorts,
                    3 * NumPorts));
    check(axi_long_ar[AxiBurstIncr] == 10 * NumPorts && axi_long_ar[AxiBurstFixed] == 4 * NumPorts,
          $sformatf("%0d INCR and %0d FIXED reads above 16 beats accepted, expected %0d and %0d",
                    axi_long_ar[AxiBurstIncr], axi_long_ar[AxiBurstFixed], 10 * NumPorts,
                    4 * NumPorts));
    $display("long: %0d INCR and %0d FIXED writes, %0d INCR and %0d FIXED reads above 16 beats",
             axi_long_aw[AxiBurstIncr], axi_long_aw[AxiBurstFixed], axi_long_ar[AxiBurstIncr],
             axi_long_ar[AxiBurstFixed]);
    check(axi_narrow_long[1] == 5 * NumPorts && axi_narrow_long[0] == 6 * NumPorts,
          $sformatf("%0d narrow writes and %0d narrow reads above 16 beats, expected %0d and %0d",
                    axi_narrow_long[1], axi_narrow_long[0], 5 * NumPorts, 6 * NumPorts));
    $display("long: %0d narrow writes and %0d narrow reads above 16 beats", axi_narrow_long[1],
             axi_narrow_long[0]);
    axi_expect_clean_responses();
  endtask

  // ===========================================================================
  // Write buffer and write burst limits
  // ===========================================================================

  function automatic longint wbuf_line(int port, int round, int index);
    return WbufLine0 + longint'(port) * 256 + longint'(round) * 128 + longint'(index);
  endfunction

  // Four-line bursts fill the write buffer before the burst limit, so W
  // must stop after exactly WbufLines lines and take a burst more per burst
  // completed.
  task automatic wbuf_lines_round(int port);
    int     total  = WbufLong * WbufLinesPer;
    int     writes0 = axi_done(port, 1'b1);
    longint beats0 = axi_w_beats[port];
    longint aw0    = axi_aw_count[port];
    longint released;
    longint resumed;
    longint stopped;
    int     lines_in;
    int     sent;
    string  what   = $sformatf("port %0d write lines", port);

    for (int i = 0; i < total; i++) u_host.hold(wbuf_line(port, 0, i), 1'b1);
    for (int k = 0; k < WbufLong; k++)
      write(port, mk(k % 16, wbuf_line(port, 0, WbufLinesPer * k) * LineBytes,
                     2 * WbufLinesPer - 1), 1'b0);
    axi_wait_stop(port, 1'b0, WbufQuiet, what);

    lines_in = int'((axi_w_beats[port] - beats0) / 2);
    sent = 0;
    for (int i = 0; i < total; i++)
      sent += u_host.count_op(wbuf_line(port, 0, i), D2hRdOwnNoData);
    $display("wbuf: port %0d stopped W after %0d beats (%0d lines) and %0d AW with GO withheld",
             port, axi_w_beats[port] - beats0, lines_in, axi_aw_count[port] - aw0);
    check(lines_in == WbufLines,
          $sformatf("%s: W stopped after %0d whole lines, the write buffer holds %0d", what,
                    lines_in, WbufLines));
    check(sent == lines_in,
          $sformatf("%s: %0d RdOwnNoData for %0d lines taken", what, sent, lines_in));
    check(axi_done(port, 1'b1) == writes0, $sformatf("%s: B before any GO", what));

    // GO for the first burst frees its lines
    released = cycle;
    stopped  = axi_w_beats[port];
    for (int i = 0; i < WbufLinesPer; i++) u_host.hold(wbuf_line(port, 0, i), 1'b0);
    while (axi_w_beats[port] == stopped) begin
      clocks(1);
      if (cycle - released > 5000) finish_test($sformatf("%s: W did not resume after GO", what));
    end
    resumed = cycle;
    axi_wait_writes(port, writes0 + 1, what);
    axi_wait_stop(port, 1'b0, WbufQuiet, what);
    lines_in = int'((axi_w_beats[port] - beats0) / 2);
    $display("wbuf: port %0d took W again %0d cycles after the first GO, %0d lines in all",
             port, resumed - released, lines_in);
    check(lines_in == WbufLines + WbufLinesPer,
          $sformatf("%s: %0d whole lines taken after one burst completed, expected %0d", what,
                    lines_in, WbufLines + WbufLinesPer));

    for (int i = 0; i < total; i++) u_host.hold(wbuf_line(port, 0, i), 1'b0);
    wait_idle();
    check(axi_done(port, 1'b1) == writes0 + WbufLong,
          $sformatf("%s: %0d of %0d bursts completed", what, axi_done(port, 1'b1) - writes0,
                    WbufLong));
    for (int i = 0; i < total; i++)
      axi_expect_op(wbuf_line(port, 0, i), D2hRdOwnNoData, 1, what);
  endtask

  // One-line bursts meet the burst limit first, so AW must stop after
  // exactly WbufBursts bursts.
  task automatic wbuf_bursts_round(int port);
    int     writes0 = axi_done(port, 1'b1);
    longint aw0     = axi_aw_count[port];
    longint beats0  = axi_w_beats[port];
    int     taken;
    int     sent;
    string  what    = $sformatf("port %0d write bursts", port);

    for (int i = 0; i < WbufShort; i++) u_host.hold(wbuf_line(port, 1, i), 1'b1);
    for (int k = 0; k < WbufShort; k++)
      write(port, mk(k % 16, wbuf_line(port, 1, k) * LineBytes), 1'b0);
    axi_wait_stop(port, 1'b1, WbufQuiet, what);
    taken = int'(axi_aw_count[port] - aw0);
    sent  = 0;
    for (int i = 0; i < WbufShort; i++)
      sent += u_host.count_op(wbuf_line(port, 1, i), D2hRdOwnNoData);
    $display("wbuf: port %0d stopped AW after %0d one-line bursts and %0d W lines, %0d sent, no B",
             port, taken, (axi_w_beats[port] - beats0) / 2, sent);
    if (taken > WbufBursts)
      $display("wbuf: port %0d took AW %0d at cycle %0d, line 0x%0h in bank %0d", port,
               WbufBursts + 1, axi_aw_at[port][aw0 + WbufBursts], wbuf_line(port, 1, WbufBursts),
               wbuf_line(port, 1, WbufBursts) % NumBanks);
    check(axi_done(port, 1'b1) == writes0, $sformatf("%s: B before any GO", what));
    check(taken == WbufBursts,
          $sformatf("%s: AW stopped after %0d bursts, a port holds %0d", what, taken,
                    WbufBursts));

    for (int i = 0; i < WbufShort; i++) u_host.hold(wbuf_line(port, 1, i), 1'b0);
    wait_idle();
    check(axi_done(port, 1'b1) == writes0 + WbufShort,
          $sformatf("%s: %0d of %0d bursts completed", what, axi_done(port, 1'b1) - writes0,
                    WbufShort));
    for (int i = 0; i < WbufShort; i++)
      axi_expect_op(wbuf_line(port, 1, i), D2hRdOwnNoData, 1, what);
  endtask

  task automatic test_axi_wbuf_limit();
    wait_init();
    all_ports_quiet();
    for (int p = 0; p < NumPorts; p++) wbuf_lines_round(p);

    // every line read back from another port
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < WbufLong * WbufLinesPer; i++)
        read((p + 1) % NumPorts, mk(i % 16, wbuf_line(p, 0, i) * LineBytes));
      wait_idle();
    end
    axi_expect_clean_responses();
  endtask

  task automatic test_axi_wburst_limit();
    wait_init();
    all_ports_quiet();
    for (int p = 0; p < NumPorts; p++) wbuf_bursts_round(p);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < WbufShort; i++)
        read((p + 2) % NumPorts, mk(i % 16, wbuf_line(p, 1, i) * LineBytes));
      wait_idle();
    end
    axi_expect_clean_responses();
  endtask

  // ===========================================================================
  // All ways of a set busy
  // ===========================================================================

  // kind of request k: allocating read, full write or partial write
  task automatic busy_issue(int port, int id, longint line, int k);
    case (k % 3)
      0:       read(port, mk(id, line * LineBytes));
      1:       write(port, mk(id, line * LineBytes), 1'b0);
      default: write(port, mk(id, line * LineBytes + 8, 0, 5), 1'b1);
    endcase
  endtask

  function automatic d2h_req_op_e busy_op(int k);
    case (k % 3)
      0:       return D2hRdShared;
      1:       return D2hRdOwnNoData;
      default: return D2hRdOwn;
    endcase
  endfunction

  task automatic busy_bank(int bank);
    int          set   = BusySet0 + bank;
    longint      line[NumWays + 1];
    longint      pass  = set_line(bank, BusyPassSet + bank, 0);
    int          port  = bank;
    int          last  = (bank % 2 == 0) ? 0 : 2;
    int          done0;
    int          sent;
    int          n     = 0;
    longint      released;
    longint      retried;
    logic [31:0] occupancy;
    string       what  = $sformatf("bank %0d set %0d", bank, set);

    for (int k = 0; k <= NumWays; k++) begin
      line[k] = set_line(bank, set, k);
      u_host.hold(line[k], 1'b1);
    end

    // sixteen misses take every way
    for (int k = 0; k < NumWays; k++) busy_issue(k % NumPorts, k, line[k], k);
    do begin
      clocks(1);
      sent = 0;
      for (int k = 0; k < NumWays; k++) sent += axi_requests(line[k]);
      if (++n > 5000) finish_test($sformatf("%s: %0d of 16 misses sent", what, sent));
    end while (sent < NumWays);

    // the seventeenth is refused while a miss to another set passes it
    done0 = axi_done(port, 1'b0) + axi_done(port, 1'b1);
    busy_issue(port, 0, line[NumWays], last);
    clocks(BusyWindow / 2);
    read(port, mk(1, pass * LineBytes));
    clocks(BusyWindow / 2);
    reg_read(RegOccTrk, occupancy);
    check(axi_requests(line[NumWays]) == 0,
          $sformatf("%s: 17th miss sent a request with all 16 ways busy", what));
    check(axi_done(port, 1'b0) + axi_done(port, 1'b1) == done0 + 1 &&
          u_host.count_op(pass, D2hRdShared) == 1,
          $sformatf("%s: read of another set did not pass the refused miss", what));
    check(occupancy[8:0] == NumWays,
          $sformatf("%s: OCC_TRK reads %0d with the 16 misses waiting, expected 16", what,
                    occupancy[8:0]));

    released = cycle;
    for (int k = 0; k <= NumWays; k++) u_host.hold(line[k], 1'b0);
    n = 0;
    while (axi_requests(line[NumWays]) == 0) begin
      clocks(1);
      if (++n > 5000) finish_test($sformatf("%s: 17th miss never sent its request", what));
    end
    retried = cycle;
    wait_idle();
    $display("ways: %s, 17th miss sent its request %0d cycles after GO was released", what,
             retried - released);

    for (int k = 0; k < NumWays; k++) axi_expect_op(line[k], busy_op(k), 1, what);
    axi_expect_op(line[NumWays], busy_op(last), 1, what);
    check(axi_done(port, 1'b0) + axi_done(port, 1'b1) == done0 + 2 + NumWays / NumPorts,
          $sformatf("%s: refused request did not complete", what));

    // data of every line, the evicted one missing again
    for (int k = 0; k <= NumWays; k++) read((k + 1) % NumPorts, mk(k % 16, line[k] * LineBytes));
    wait_idle();
  endtask

  task automatic test_ways_busy_banks();
    wait_init();
    all_ports_quiet();
    for (int b = 0; b < NumBanks; b++) busy_bank(b);
    axi_expect_clean_responses();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("axi_lock", test_axi_lock())
  `HWD_TEST("axi_long_burst", test_axi_long_burst())
  `HWD_TEST("axi_wbuf_limit", test_axi_wbuf_limit())
  `HWD_TEST("axi_wburst_limit", test_axi_wburst_limit())
  `HWD_TEST("ways_busy_banks", test_ways_busy_banks())

  localparam string AxiTestNames = {
    " axi_lock axi_long_burst axi_wbuf_limit axi_wburst_limit ways_busy_banks "
  };

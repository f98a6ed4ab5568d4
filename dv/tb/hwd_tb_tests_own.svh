// =============================================================================
// hwd_tb_tests_own.svh : top-level test programs, ownership reads
// =============================================================================

  import "DPI-C" function void ref_rd_open(input longint line, input int kind,
                                           input longint t);
  import "DPI-C" function void ref_rd_close(input longint line, input int kind,
                                            input longint t);
  import "DPI-C" function int ref_line_state(input longint line);

  // read kinds, by the request a miss sends
  localparam int OwnRdCurr   = 0;
  localparam int OwnRdShared = 1;
  localparam int OwnRdOwn    = 2;

  // line states of the reference model
  localparam int OwnStateI  = 0;
  localparam int OwnStateS  = 1;
  localparam int OwnStateE  = 2;
  localparam int OwnStateM  = 3;
  localparam int OwnStateEm = 4;

  localparam int OwnSnpBound = 40;

  // ===========================================================================
  // Read mode and outstanding reads
  // ===========================================================================

  // The read mode follows APB writes to PORT_CTRL. An AR accepted on the edge
  // that completes the write still gets the old mode.
  logic [NumPorts-1:0] own_mode;
  int                  own_rd_handle[NumPorts][1 << AxiIdW][$];
  longint              own_rd_lines[int][$];
  int                  own_rd_kind[int];
  int                  own_rd_next;
  int                  own_rd_bursts[NumPorts][3];
  longint              own_req_count;
  int                  own_mode_changes;

  function automatic void own_rd_accept(int port, axi_ax_t ax);
    burst_t b;
    longint line;
    longint lines[$];
    bit     seen;
    int     handle = own_rd_next++;
    int     kind;
    b.id    = ax.id;
    b.addr  = longint'(ax.addr);
    b.len   = int'(ax.len);
    b.size  = int'(ax.size);
    b.burst = ax.burst;
    b.cache = ax.cache;
    b.write = 1'b0;
    if (!(ax.cache[1] && ax.cache[3:2] != 2'b00)) kind = OwnRdCurr;
    else if (own_mode[port]) kind = OwnRdOwn;
    else kind = OwnRdShared;
    for (int i = 0; i <= b.len; i++) begin
      line = line_of(beat_addr(b, i));
      seen = 1'b0;
      foreach (lines[k]) if (lines[k] == line) seen = 1'b1;
      if (!seen) begin
        lines.push_back(line);
        ref_rd_open(line, kind, cycle);
      end
    end
    own_rd_lines[handle] = lines;
    own_rd_kind[handle]  = kind;
    own_rd_handle[port][int'(ax.id)].push_back(handle);
    own_rd_bursts[port][kind]++;
  endfunction

  function automatic void own_rd_finish(int port, int id);
    int     handle;
    longint lines[$];
    if (own_rd_handle[port][id].size() == 0) return;
    handle = own_rd_handle[port][id].pop_front();
    lines  = own_rd_lines[handle];
    foreach (lines[k]) ref_rd_close(lines[k], own_rd_kind[handle], cycle);
    own_rd_lines.delete(handle);
    own_rd_kind.delete(handle);
  endfunction

  // ===========================================================================
  // Evictions seen on the link
  // ===========================================================================

  longint own_vic_line[int];
  int     own_vic_op[int];
  int     own_pull_vic[int];
  longint own_pull_be[longint];
  line_t  own_pull_data[longint];
  int     own_pull_op[longint];
  int     own_pulls[longint];
  int     own_cmps[longint];
  int     own_clean_evicts;

  always @(posedge clk) begin
    if (!rst_n) begin
      own_mode = '0;
      for (int p = 0; p < NumPorts; p++)
        for (int id = 0; id < (1 << AxiIdW); id++) own_rd_handle[p][id].delete();
      own_rd_lines.delete();
      own_rd_kind.delete();
      own_vic_line.delete();
      own_vic_op.delete();
      own_pull_vic.delete();
    end else begin
      // reads, then the register write of this edge
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_ar_valid[p] && axi_ar_ready[p]) own_rd_accept(p, axi_ar[p]);
        if (axi_r_valid[p] && axi_r_ready[p] && axi_r[p].last) own_rd_finish(p, int'(axi_r[p].id));
      end
      if (apb_psel && apb_penable && apb_pwrite && apb_pready && !apb_pslverr &&
          apb_paddr[ApbAddrW-1:2] == RegPortCtrl[ApbAddrW-1:2]) begin
        if (own_mode != apb_pwdata[NumPorts-1:0]) own_mode_changes++;
        own_mode = apb_pwdata[NumPorts-1:0];
      end

      // eviction flow
      if (d2h_req_valid) begin
        own_req_count++;
        if (d2h_req.opcode inside {D2hCleanEvict, D2hDirtyEvict}) begin
          own_vic_line[int'(d2h_req.cqid)] = longint'(d2h_req.addr);
          own_vic_op[int'(d2h_req.cqid)]   = int'(d2h_req.opcode);
          if (d2h_req.opcode == D2hCleanEvict) own_clean_evicts++;
        end
      end
      if (h2d_rsp_valid && own_vic_line.exists(int'(h2d_rsp.cqid))) begin
        automatic longint line = own_vic_line[int'(h2d_rsp.cqid)];
        if (h2d_rsp.opcode == H2dWritePull) own_pull_vic[int'(h2d_rsp.uqid)] = int'(h2d_rsp.cqid);
        if (h2d_rsp.opcode == H2dCmp) begin
          own_cmps[line] = own_cmps.exists(line) ? own_cmps[line] + 1 : 1;
          own_vic_line.delete(int'(h2d_rsp.cqid));
        end
      end
      if (d2h_data_valid && own_pull_vic.exists(int'(d2h_data.uqid))) begin
        automatic int     vic  = own_pull_vic[int'(d2h_data.uqid)];
        automatic longint line = own_vic_line[vic];
        own_pull_be[line]   = longint'(d2h_data.be);
        own_pull_data[line] = d2h_data.data;
        own_pull_op[line]   = own_vic_op[vic];
        own_pulls[line]     = own_pulls.exists(line) ? own_pulls[line] + 1 : 1;
        own_pull_vic.delete(int'(d2h_data.uqid));
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic own_setup(logic [NumPorts-1:0] mask);
    wait_init();
    all_ports_quiet();
    reg_write(RegPortCtrl, 32'(mask));
    reg_expect(RegPortCtrl, 32'(mask), "PORT_CTRL after a write");
  endtask

  function automatic int own_read_errors(int port);
    case (port)
      0:       return g_axi[0].u_axi.rd_errors;
      1:       return g_axi[1].u_axi.rd_errors;
      2:       return g_axi[2].u_axi.rd_errors;
      default: return g_axi[3].u_axi.rd_errors;
    endcase
  endfunction

  function automatic int own_reads_done(int port);
    case (port)
      0:       return g_axi[0].u_axi.reads_done;
      1:       return g_axi[1].u_axi.reads_done;
      2:       return g_axi[2].u_axi.reads_done;
      default: return g_axi[3].u_axi.reads_done;
    endcase
  endfunction

  function automatic void own_clear_read_errors(int port);
    case (port)
      0:       g_axi[0].u_axi.rd_errors = 0;
      1:       g_axi[1].u_axi.rd_errors = 0;
      2:       g_axi[2].u_axi.rd_errors = 0;
      default: g_axi[3].u_axi.rd_errors = 0;
    endcase
  endfunction

  function automatic bit own_line_dirty(longint line);
    return ref_line_state(line) == OwnStateM;
  endfunction

  function automatic void own_expect_state(longint line, int state, string what);
    int got = ref_line_state(line);
    check(got == state, $sformatf("%s: line 0x%0h is in state %0d by the model, expected %0d",
                                  what, line, got, state));
  endfunction

  // An owned read of one whole line on an owned port, checked to miss with RdOwn.
  task automatic own_read_miss(int port, longint line, string what);
    int owns = u_host.count_op(line, D2hRdOwn);
    int errs = own_read_errors(port);
    race_read(port, line);
    check(u_host.count_op(line, D2hRdOwn) == owns + 1, {what, ": owned read miss did not send RdOwn"});
    check(own_read_errors(port) == errs, {what, ": owned read returned SLVERR"});
    race_check_equal(race_rd_line[port], u_host.mem_get(line), {what, ": owned read data"});
  endtask

  // one whole line read that must hit, checked by the absence of a request
  task automatic own_read_hit(int port, longint line, string what);
    int prior = race_requests(line);
    int errs  = own_read_errors(port);
    race_read(port, line);
    check(race_requests(line) == prior, {what, ": read hit sent a request"});
    check(own_read_errors(port) == errs, {what, ": read hit returned SLVERR"});
    race_check_equal(race_rd_line[port], u_host.mem_get(line), {what, ": read hit data"});
  endtask

  function automatic void own_check_pull(longint line, int op, line_t value, string what);
    check(own_pulls.exists(line) && own_pulls[line] == 1,
          $sformatf("%s: line 0x%0h pulled %0d times, expected once", what, line,
                    own_pulls.exists(line) ? own_pulls[line] : 0));
    if (!own_pulls.exists(line)) return;
    check(own_pull_op[line] == op, $sformatf("%s: line 0x%0h left by opcode %0d, expected %0d",
                                             what, line, own_pull_op[line], op));
    check(own_pull_be[line] == -1, $sformatf("%s: pull data of line 0x%0h has byte enables 0x%0h",
                                             what, line, own_pull_be[line]));
    race_check_equal(own_pull_data[line], value, $sformatf("%s: pull data of line 0x%0h", what, line));
    check(own_cmps.exists(line) && own_cmps[line] == 1,
          $sformatf("%s: eviction of line 0x%0h was not completed by one Cmp", what, line));
  endfunction

  // The seventeenth owned read of a set evicts one of sixteen E lines.
  task automatic own_make_victim(int bank, int set, int port, output longint line,
                                 output int cqid);
    int n         = 0;
    bit hold_pull = u_host.hold_pull;
    bit hold_cmp  = u_host.hold_cmp;

    // In a small build the set can still hold lines of an earlier step, and
    // their evictions must finish before the caller's holds apply.
    u_host.hold_pull = 1'b0;
    u_host.hold_cmp  = 1'b0;
    for (int k = 0; k < NumWays; k++) begin
      read(port, mk(k % 16, set_line(bank, set, k) * LineBytes));
      wait_idle();
    end

    u_host.hold_pull       = hold_pull;
    u_host.hold_cmp        = hold_cmp;
    u_host.evict_cqid_last = -1;
    read(port, mk(NumWays % 16, set_line(bank, set, NumWays) * LineBytes));
    while (u_host.evict_cqid_last < 0) begin
      clocks(1);
      if (++n > 5000) finish_test("no eviction after 17 owned reads of one set");
    end
    line = u_host.evict_line_last;
    cqid = u_host.evict_cqid_last;
    check(u_host.jobs.exists(cqid) && u_host.jobs[cqid].op == D2hCleanEvict,
          $sformatf("E victim line 0x%0h did not leave by CleanEvict", line));
    clocks(20);
  endtask

  // ===========================================================================
  // PORT_CTRL
  // ===========================================================================

  task automatic test_own_port_ctrl();
    logic [31:0] data;
    logic        slverr;
    longint      line;
    longint      first;
    longint      second;
    int          n;
    wait_init();
    all_ports_quiet();

    // reset value, field width, ignored address bits
    reg_expect(RegPortCtrl, 0, "PORT_CTRL reset value");
    reg_write(RegPortCtrl, 32'hffff_ffff);
    reg_expect(RegPortCtrl, 32'h0000_000f, "PORT_CTRL after writing all ones");
    reg_access(1'b1, RegPortCtrl | 12'h2, 32'h5, data, slverr);
    check(!slverr, "write of PORT_CTRL at offset 0x062 returned pslverr");
    reg_expect(RegPortCtrl | 12'h1, 32'h5, "PORT_CTRL read at offset 0x061");
    reg_write(RegPortCtrl, 32'h6);
    reg_expect(RegPortCtrl, 32'h6, "PORT_CTRL after writing 0x6");

    // each bit applies to its own port, and only to allocating reads
    for (int p = 0; p < NumPorts; p++) begin
      line = set_line(p, 10 + p, 0);
      race_read(p, line);
      check(u_host.count_op(line, D2hRdOwn) == ((p == 1 || p == 2) ? 1 : 0) &&
            u_host.count_op(line, D2hRdShared) == ((p == 1 || p == 2) ? 0 : 1),
            $sformatf("port %0d with own_read %0b: wrong request for an allocating read", p,
                      (p == 1 || p == 2)));
      line = set_line(p, 14 + p, 0);
      race_read(p, line, 4'b0000);
      race_read(p, line, 4'b0010);
      check(u_host.count_op(line, D2hRdCurr) == 2 && race_requests(line) == 2,
            $sformatf("port %0d: non-allocating reads did not send RdCurr", p));
    end

    // the bit is sampled when the AR is accepted and applies to the whole burst
    spend_req_credits(20);
    first  = set_line(0, 24, 0);
    second = set_line(0, 28, 0);
    read(1, mk(3, first * LineBytes, 15));
    n = 0;
    while (g_axi[1].u_axi.ar_q.size() > 0 || g_axi[1].u_axi.ar_valid_o) begin
      clocks(1);
      if (++n > 1000) finish_test("burst of port 1 not accepted");
    end
    reg_write(RegPortCtrl, 32'h0);
    read(1, mk(4, second * LineBytes, 15));
    clocks(100);
    check(race_requests(first) + race_requests(second) == 0,
          "requests sent while D2H Request credits were withheld");
    u_host.d2h_hold_until[0] = 0;
    wait_idle();
    for (int k = 0; k < 8; k++) begin
      check(u_host.count_op(first + k, D2hRdOwn) == 1 && race_requests(first + k) == 1,
            $sformatf("line %0d of a burst accepted while owned did not send RdOwn", k));
      check(u_host.count_op(second + k, D2hRdShared) == 1 && race_requests(second + k) == 1,
            $sformatf("line %0d of a burst accepted after the bit cleared did not send RdShared",
                      k));
    end
    check(own_read_errors(1) == 0, "burst read returned SLVERR");

    // a reset returns the register to 0
    reg_write(RegPortCtrl, 32'hf);
    reset_block(5, 3);
    wait_init();
    reg_expect(RegPortCtrl, 0, "PORT_CTRL after a reset");
    line = set_line(3, 30, 0);
    race_read(3, line);
    check(u_host.count_op(line, D2hRdShared) == 1, "allocating read after the reset not RdShared");
  endtask

  // ===========================================================================
  // Ownership read, then write hits
  // ===========================================================================

  task automatic test_own_read_write_hit();
    longint line_p  = set_line(1, 30, 0);
    longint line_f  = set_line(2, 31, 0);
    line_t  value_p;
    line_t  value_f;
    longint mask_p  = 0;
    longint mask_f  = 0;
    longint prior;
    own_setup(4'b0001);
    u_host.go_m_pct = 0;

    // E by an owned read, and hits from both kinds of port keep it
    own_read_miss(0, line_p, "partial write line");
    own_read_miss(0, line_f, "full write line");
    own_expect_state(line_p, OwnStateE, "after GO-E");
    own_read_hit(1, line_p, "read of E from a port that is not owned");
    own_read_hit(0, line_p, "owned read of E");
    own_read_hit(2, line_f, "read of E from a port that is not owned");

    // write hits commit at once and send nothing
    prior   = own_req_count;
    value_p = u_host.mem_get(line_p);
    value_f = u_host.mem_get(line_f);
    race_write(2, 3, line_p * LineBytes + 8, 1, 3, 1'b1, value_p, mask_p);
    wait_idle();
    race_write(3, 4, line_f * LineBytes, 1, 5, 1'b0, value_f, mask_f);
    wait_idle();
    check(own_req_count == prior,
          $sformatf("%0d D2H Requests for write hits on E lines", own_req_count - prior));
    check(race_errors() == 0, "write hit on E returned SLVERR");
    own_expect_state(line_p, OwnStateM, "after a write hit");

    // the written data, from the cache and then forwarded to the host
    race_read(0, line_p);
    race_check_equal(race_rd_line[0], value_p, "read after the partial write hit");
    race_read(1, line_f);
    race_check_equal(race_rd_line[1], value_f, "read after the full write hit");
    check(own_req_count == prior, "read of a written E line sent a request");
    snoop_and_check(line_p, SnpData, RspSFwdM, "SnpData after the partial write hit");
    race_check_equal(u_host.mem_get(line_p), value_p, "host copy after the partial write hit");
    snoop_and_check(line_f, SnpInv, RspIFwdM, "SnpInv after the full write hit");
    race_check_equal(u_host.mem_get(line_f), value_f, "host copy after the full write hit");

    // the S line needs ownership again for the next write
    race_write(2, 5, line_p * LineBytes + 40, 0, 3, 1'b0, value_p, mask_p);
    wait_idle();
    check(u_host.count_op(line_p, D2hRdOwn) == 2, "write to the S line did not send RdOwn");
    race_read(3, line_p);
    race_check_equal(race_rd_line[3], value_p, "read after the upgrade");

    // owned reads chained behind a write and behind an owned read replay as hits
    own_chain_case(set_line(3, 32, 0), 1'b1);
    own_chain_case(set_line(0, 33, 0), 1'b0);
  endtask

  task automatic own_chain_case(longint line, bit behind_write);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    int     cqid;
    string  what  = behind_write ? "owned read chained behind a write"
                                 : "owned read chained behind an owned read";
    u_host.hold(line, 1'b1);
    if (behind_write) race_write(1, 6, line * LineBytes + 16, 0, 3, 1'b0, value, mask);
    else read(0, mk(6, line * LineBytes));
    wait_head(line, cqid);
    race_rd_beats[0] = 0;
    read(0, mk(7, line * LineBytes));
    clocks(60);
    check(race_requests(line) == 1, {what, ": request sent for a busy line"});
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_requests(line) == 1, {what, ": replay on a valid line sent a request"});
    check(race_errors() == 0, {what, ": access returned SLVERR"});
    race_check_equal(race_rd_line[0], value, {what, ": read data"});
    if (behind_write) snoop_and_check(line, SnpData, RspSFwdM, {what, ": line left in M"});
    else snoop_and_check(line, SnpCur, RspVHitV, {what, ": line left in E"});
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy"});
  endtask

  // ===========================================================================
  // E lines evicted from a full set
  // ===========================================================================

  task automatic test_own_clean_evict();
    localparam int Bank = 2;
    localparam int Set  = 40;
    localparam int Old  = NumWays;
    localparam int Most = NumWays + 48;
    int     kind[Most];
    line_t  value[Most];
    longint line[Most];
    longint mask = 0;
    longint prior;
    int     left;
    int     extra;
    own_setup(4'b0101);
    u_host.go_m_pct = 0;

    // twelve E lines from owned ports, four S lines, one E line written to M
    for (int k = 0; k < Most; k++) line[k] = set_line(Bank, Set, k);
    for (int k = 0; k < Old; k++) begin
      if (k < 12) begin
        own_read_miss((k % 2) * 2, line[k], "fill");
        kind[k] = OwnStateE;
      end else begin
        race_read(1 + 2 * (k % 2), line[k]);
        kind[k] = OwnStateS;
      end
      value[k] = u_host.mem_get(line[k]);
    end
    prior = own_req_count;
    race_write(3, 1, line[5] * LineBytes + 16, 0, 4, 1'b1, value[5], mask);
    wait_idle();
    check(own_req_count == prior, "write hit on an E line sent a request");
    kind[5] = OwnStateM;

    // owned misses into the set until every old E and M line has left
    extra = Old;
    do begin
      own_read_miss(2 * (extra % 2), line[extra], "replacement");
      kind[extra]  = OwnStateE;
      value[extra] = u_host.mem_get(line[extra]);
      extra++;
      left = 0;
      for (int k = 0; k < 12; k++) if (race_evictions(line[k]) == 0) left++;
    end while (left > 0 && extra < Most);
    wait_idle();
    $display("clean_evict: %0d owned misses evicted the twelve E and M lines", extra - Old);
    check(left == 0, $sformatf("%0d E or M lines still cached after %0d misses", left, extra - Old));

    for (int k = 0; k < extra; k++) begin
      int clean = u_host.count_op(line[k], D2hCleanEvict);
      int dirty = u_host.count_op(line[k], D2hDirtyEvict);
      string what = $sformatf("line %0d in %s", k,
                              (kind[k] == OwnStateE) ? "E" : (kind[k] == OwnStateM) ? "M" : "S");
      case (kind[k])
        OwnStateS: check(clean + dirty == 0, {what, ": S line sent an eviction"});
        OwnStateM: begin
          check(clean == 0 && dirty == 1, {what, ": M line did not leave by one DirtyEvict"});
          own_check_pull(line[k], int'(D2hDirtyEvict), value[k], what);
        end
        default: begin
          check(dirty == 0 && clean <= 1, {what, ": E line left by DirtyEvict or twice"});
          if (clean == 1) own_check_pull(line[k], int'(D2hCleanEvict), value[k], what);
        end
      endcase
    end

    // the lines read back from the host after their evictions
    own_read_miss(0, line[0], "E line after its CleanEvict");
    race_read(1, line[5]);
    race_check_equal(race_rd_line[1], value[5], "M line after its DirtyEvict");
    check(u_host.count_op(line[5], D2hRdShared) == 1, "M line after its DirtyEvict did not miss");
  endtask

  // ===========================================================================
  // Snoops on an E line
  // ===========================================================================

  task automatic own_snoop_e_case(h2d_req_op_e op, int set);
    longint line  = set_line(3, set, 0);
    line_t  value;
    longint mask  = 0;
    int     owns;
    string  what  = $sformatf("%s on E", op.name());

    own_read_miss(0, line, what);
    value = u_host.mem_get(line);
    snoop_and_check(line, op, snoop_expect(op, MesiE), what);
    check(!u_host.snp_data_at.exists(line), {what, ": snoop data sent for an E line"});
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy"});

    // the state left behind, by later accesses
    owns = u_host.count_op(line, D2hRdOwn);
    case (op)
      SnpData: begin
        own_read_hit(0, line, {what, ": owned read of the S line"});
        race_write(1, 2, line * LineBytes + 24, 0, 3, 1'b0, value, mask);
        wait_idle();
        check(u_host.count_op(line, D2hRdOwn) == owns + 1,
              {what, ": write to the S line did not send RdOwn"});
        snoop_and_check(line, SnpInv, RspIFwdM, {what, ": line after the write"});
      end
      SnpInv: begin
        own_read_miss(0, line, {what, ": owned read after SnpInv"});
        snoop_and_check(line, SnpCur, RspVHitV, {what, ": line after the new owned read"});
      end
      default: begin
        race_write(1, 2, line * LineBytes + 24, 0, 3, 1'b0, value, mask);
        wait_idle();
        check(u_host.count_op(line, D2hRdOwn) == owns,
              {what, ": write to the line left in E sent RdOwn"});
        snoop_and_check(line, SnpInv, RspIFwdM, {what, ": line after the write hit"});
      end
    endcase
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy at the end"});
    race_host_copy(line, what);
  endtask

  task automatic test_own_snoop_e();
    own_setup(4'b0001);
    u_host.go_m_pct = 0;
    own_snoop_e_case(SnpData, 50);
    own_snoop_e_case(SnpInv, 51);
    own_snoop_e_case(SnpCur, 52);
    check(race_errors() == 0, "an access returned SLVERR");
  endtask

  // ===========================================================================
  // Snoops on an E victim entry
  // ===========================================================================

  task automatic own_victim_case(h2d_req_op_e op, int set);
    longint victim;
    int     cqid;
    int     taken;
    int     n;
    d2h_rsp_op_e want = (op == SnpCur) ? RspVHitV : RspIHitSE;
    string  what = $sformatf("%s on an E victim entry", op.name());

    // before the WritePull, SnpData and SnpInv take the entry
    u_host.hold_pull = 1'b1;
    own_make_victim(0, set, 0, victim, cqid);
    snoop_and_check(victim, op, want, {what, " before WritePull"});
    check(!u_host.snp_data_at.exists(victim), {what, ": snoop data sent for an E entry"});
    taken = u_host.evict_be_zero;
    u_host.script_pull(cqid);
    n = 0;
    while (u_host.jobs.exists(cqid)) begin
      clocks(1);
      if (++n > 5000) finish_test({what, ": eviction did not complete"});
    end
    check(u_host.evict_be_zero == taken + ((op == SnpCur) ? 0 : 1),
          {what, ": pull data byte enables do not show whether the snoop took the entry"});
    if (op == SnpCur)
      check(own_pull_be.exists(victim) && own_pull_be[victim] == -1,
            {what, ": pull data after SnpCur lacks byte enables"});
    race_host_copy(victim, what);
    u_host.hold_pull = 1'b0;
    own_read_miss(0, victim, {what, ": read after the eviction"});

    // after the WritePull, before and after its data
    u_host.hold_pull = 1'b1;
    u_host.hold_cmp  = 1'b1;
    own_make_victim(0, set + 1, 0, victim, cqid);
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
    check(u_host.evict_be_zero == taken, {what, ": pull data lost its byte enables after WritePull"});
    check(own_pull_op.exists(victim) && own_pull_op[victim] == int'(D2hCleanEvict),
          {what, ": victim did not leave by CleanEvict"});
    race_host_copy(victim, what);
    own_read_miss(0, victim, {what, ": read after the Cmp"});
  endtask

  task automatic test_own_snoop_e_victim();
    own_setup(4'b0001);
    u_host.go_m_pct = 0;
    own_victim_case(SnpData, 60);
    own_victim_case(SnpInv, 62);
    own_victim_case(SnpCur, 64);
    check(race_errors() == 0, "an access returned SLVERR");
  endtask

  // ===========================================================================
  // Snoop between the exclusive GO and the halves of an ownership read
  // ===========================================================================

  // order 0 sends one half before the snoop, order 1 both after it
  task automatic own_park_case(h2d_req_op_e op, mesi_e state, int order, int set);
    longint line  = set_line(1, set, 0);
    line_t  value = u_host.mem_get(line);
    longint wait_cycles;
    int     cqid;
    string  what  = $sformatf("%s after GO-%s, half order %0d", op.name(),
                              (state == MesiE) ? "E" : "M", order);

    u_host.hold(line, 1'b1);
    race_rd_beats[0] = 0;
    read(0, mk(order, line * LineBytes));
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, {what, ": owned read did not send RdOwn"});
    u_host.script_grant(cqid, state);
    u_host.script_go(cqid);
    clocks(6);
    if (order == 0) begin
      u_host.script_half(cqid, 1);
      clocks(4);
    end
    u_host.script_snoop(line, op);
    clocks(40);
    check(!race_answered(line) && !u_host.cpu_idle(line), {what, ": snoop answered before the last half"});

    if (order == 0) begin
      u_host.script_half(cqid, 0);
    end else begin
      u_host.script_half(cqid, 0);
      clocks(3);
      u_host.script_half(cqid, 1);
    end
    race_wait_snoop(line, what);
    race_expect_rsp(line, snoop_expect(op, state), what);
    wait_cycles = u_host.snp_rsp_at[line] - u_host.line_msg_at[line];
    $display("%s: answered %0d cycles after the last half", what, wait_cycles);
    check(wait_cycles > 0, {what, ": response came before the last half"});
    check(wait_cycles <= OwnSnpBound,
          $sformatf("%s: response %0d cycles after the last half, bound %0d", what, wait_cycles,
                    OwnSnpBound));
    check(u_host.snp_data_at.exists(line) == (state == MesiM),
          {what, ": snoop data presence does not match the installed state"});
    u_host.hold(line, 1'b0);
    wait_idle();
    check(!g_axi[0].u_axi.last_rd_err, {what, ": owned read returned SLVERR"});
    race_check_equal(race_rd_line[0], value, {what, ": owned read data"});
    race_check_equal(u_host.mem_get(line), value, {what, ": host copy"});
    race_host_copy(line, what);

    // state left behind
    case (op)
      SnpInv:  own_read_miss(0, line, {what, ": read after SnpInv"});
      SnpData: snoop_and_check(line, SnpInv, RspIHitSE, {what, ": line left in S"});
      default: snoop_and_check(line, SnpInv, (state == MesiE) ? RspIHitSE : RspIFwdM,
                               {what, ": line left in its state"});
    endcase
  endtask

  task automatic test_own_snoop_before_halves();
    int set = 70;
    own_setup(4'b0001);
    for (int s = 0; s < 2; s++)
      for (int op = 0; op < 3; op++)
        for (int order = 0; order < 2; order++)
          own_park_case(h2d_req_op_e'(op), (s == 0) ? MesiE : MesiM, order, set++);
    race_bound_report("own_snoop_before_halves");
  endtask

  // ===========================================================================
  // GO-I and GO-S for an ownership read
  // ===========================================================================

  task automatic test_own_go_i();
    longint line  = set_line(0, 90, 0);
    longint chain = set_line(1, 91, 0);
    int     cqid;
    int     errs;
    own_setup(4'b0100);

    // GO-I: SLVERR and no copy
    u_host.go_i_pct = 100;
    race_read(2, line);
    u_host.go_i_pct = 0;
    check(g_axi[2].u_axi.last_rd_err, "owned read completed by GO-I did not return SLVERR");
    check(u_host.count_op(line, D2hRdOwn) == 1, "owned read miss did not send RdOwn");
    snoop_and_check(line, SnpInv, RspIHitI, "line after GO-I");
    check(race_evictions(line) == 0, "GO-I on an owned read sent an eviction");
    u_host.script_host_write(line);
    own_read_miss(2, line, "owned read after GO-I");

    // GO-I with a chained read of a port that is not owned behind it
    errs = own_read_errors(1);
    u_host.hold(chain, 1'b1);
    race_rd_beats[1] = 0;
    read(2, mk(5, chain * LineBytes));
    wait_head(chain, cqid);
    read(1, mk(6, chain * LineBytes));
    clocks(60);
    u_host.script_grant(cqid, MesiI);
    u_host.script_go(cqid);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(chain, 1'b0);
    wait_idle();
    check(g_axi[2].u_axi.last_rd_err, "chain head with GO-I did not return SLVERR");
    check(own_read_errors(1) == errs, "read chained behind GO-I returned SLVERR");
    check(u_host.count_op(chain, D2hRdOwn) == 1 && u_host.count_op(chain, D2hRdShared) == 1,
          "read chained behind GO-I did not send its own RdShared");
    race_check_equal(race_rd_line[1], u_host.mem_get(chain), "read chained behind GO-I");
    snoop_and_check(chain, SnpInv, RspIHitSE, "line after the chained read");
  endtask

  task automatic test_own_go_s();
    longint line = set_line(1, 92, 0);
    int     cqid;
    error_setup();
    reg_write(RegPortCtrl, 32'h2);
    all_ports_quiet();
    u_host.hold(line, 1'b1);
    read(1, mk(1, line * LineBytes));
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, "owned read miss did not send RdOwn");
    illegal_go(line, cqid, MesiS, 12'h0e5);
    wait_idle();
    check(g_axi[1].u_axi.last_rd_err, "owned read with GO-S did not return SLVERR");
    error_expect(ErrGoState, 1, cqid, 12'h0e5);
    snoop_and_check(line, SnpInv, RspIHitI, "line after GO-S");
    check(race_evictions(line) == 0, "GO-S on an owned read sent an eviction");
    own_clear_read_errors(1);
    u_host.script_host_write(line);
    own_read_miss(1, line, "owned read after GO-S");
    reg_write(RegPortCtrl, 32'h0);
    traffic_after_error(93);
  endtask

  // ===========================================================================
  // Flush over E lines
  // ===========================================================================

  task automatic test_own_flush();
    longint clean_in[$];
    longint clean_out[$];
    longint dirty[$];
    longint shared[$];
    line_t  value[longint];
    int     dirty_before[$];
    longint fresh = set_line(2, 110, 3);
    longint mask;
    own_setup(4'b0111);
    u_host.go_m_pct = 0;
    reg_write(RegIrqEnable, 32'h1 << IrqFlush);

    // E, written E, written and S lines in range, E lines outside it
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 3; k++) begin
        clean_in.push_back(set_line(b, 100 + b, k));
        own_read_miss(b % 3, set_line(b, 100 + b, k), "E in range");
      end
      dirty.push_back(set_line(b, 104 + b, 0));
      own_read_miss(b % 3, set_line(b, 104 + b, 0), "E then written");
      clean_out.push_back(set_line(b, 108 + b, 16));
      own_read_miss(b % 3, set_line(b, 108 + b, 16), "E outside the range");
      shared.push_back(set_line(b, 112 + b, 1));
      race_read(3, set_line(b, 112 + b, 1));
    end
    foreach (dirty[i]) begin
      line_t written = u_host.mem_get(dirty[i]);
      mask = 0;
      race_write(3, i, dirty[i] * LineBytes + 4, 0, 2, 1'b0, written, mask);
    end
    for (int b = 0; b < NumBanks; b++) begin
      dirty.push_back(set_line(b, 116 + b, 2));
      write(3, mk(4 + b, set_line(b, 116 + b, 2) * LineBytes), 1'b1);
    end
    wait_idle();
    foreach (clean_in[i]) value[clean_in[i]] = u_host.mem_get(clean_in[i]);
    foreach (clean_out[i]) value[clean_out[i]] = u_host.mem_get(clean_out[i]);
    foreach (dirty[i]) dirty_before.push_back(u_host.count_op(dirty[i], D2hDirtyEvict));
    check(u_host.count_op(dirty[0], D2hRdOwn) == 1, "write hit on an E line sent RdOwn");

    // flush by range with Cmps held, and an owned read in range waiting for it
    u_host.hold_cmp = 1'b1;
    flush_start(1'b0, RangeBase, RangeLimit);
    read(0, mk(9, fresh * LineBytes));
    flush_finish_cmps(clean_in[seed % clean_in.size()]);
    foreach (clean_in[i]) begin
      string what = $sformatf("E line 0x%0h in range", clean_in[i]);
      check(u_host.count_op(clean_in[i], D2hCleanEvict) == 1 &&
            u_host.count_op(clean_in[i], D2hDirtyEvict) == 0,
            {what, ": not left by exactly one CleanEvict"});
      own_check_pull(clean_in[i], int'(D2hCleanEvict), value[clean_in[i]], what);
      check(u_host.dir_get(clean_in[i]) != DirEm, {what, ": still owned after the flush"});
    end
    foreach (clean_out[i])
      check(race_evictions(clean_out[i]) == 0,
            $sformatf("E line 0x%0h outside the range was evicted", clean_out[i]));
    flush_after_checks(dirty, shared, dirty_before);
    foreach (clean_in[i]) snoop_and_check(clean_in[i], SnpInv, RspIHitI, "flushed E line");
    wait_idle();
    check(mon_req_first.exists(fresh) && mon_req_first[fresh] >= mon_irq_rise - 1,
          "owned read in range sent its request before the flush was done");
    check(u_host.count_op(fresh, D2hRdOwn) == 1, "owned read in range did not send RdOwn");
    foreach (clean_out[i]) snoop_and_check(clean_out[i], SnpCur, RspVHitV, "E line outside the range");

    // flush-all over the E lines left
    flush_start(1'b1, 0, 0);
    flush_wait(5000);
    foreach (clean_out[i]) begin
      string what = $sformatf("E line 0x%0h in a flush-all", clean_out[i]);
      check(u_host.count_op(clean_out[i], D2hCleanEvict) == 1 &&
            u_host.count_op(clean_out[i], D2hDirtyEvict) == 0,
            {what, ": not left by exactly one CleanEvict"});
      own_check_pull(clean_out[i], int'(D2hCleanEvict), value[clean_out[i]], what);
      check(u_host.dir_get(clean_out[i]) != DirEm, {what, ": still owned after the flush"});
      snoop_and_check(clean_out[i], SnpInv, RspIHitI, what);
    end
    check(u_host.count_op(fresh, D2hCleanEvict) == 1, "E line of the owned read not flushed");
    check(mon_evict_dup == 0, "a line was evicted twice");
    check(race_errors() == 0, "an access returned SLVERR");
    reg_write(RegFlushStatus, 32'h2);
    reg_write(RegIrqStatus, 32'h1 << IrqFlush);
  endtask

  // ===========================================================================
  // Completion while the AXI master holds R
  // ===========================================================================

  task automatic own_stall_case(mesi_e state, h2d_req_op_e op, int set);
    longint line  = set_line(2, set, 0);
    longint other = set_line(2, set, 1);
    line_t  value = u_host.mem_get(line);
    longint wait_cycles;
    int     cqid;
    int     done  = own_reads_done(0);
    int     wdone = race_writes_done(1);
    string  what  = $sformatf("%s on GO-%s with R held", op.name(), (state == MesiE) ? "E" : "M");

    g_axi[0].u_axi.r_ready_pct = 0;
    race_rd_beats[0] = 0;
    u_host.hold(line, 1'b1);
    read(0, mk(2, line * LineBytes));
    read(0, mk(3, other * LineBytes));
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwn, {what, ": owned read did not send RdOwn"});
    u_host.script_grant(cqid, state);
    u_host.script_go(cqid);
    clocks(6);
    u_host.script_snoop(line, op);
    clocks(30);
    check(!race_answered(line), {what, ": snoop answered before the halves"});
    u_host.script_half(cqid, 1);
    u_host.script_half(cqid, 0);
    race_wait_snoop(line, what, 400);
    race_expect_rsp(line, snoop_expect(op, state), what);
    wait_cycles = u_host.snp_rsp_at[line] - u_host.line_msg_at[line];
    $display("%s: answered %0d cycles after the last half", what, wait_cycles);
    check(wait_cycles <= OwnSnpBound,
          $sformatf("%s: response %0d cycles after the last half, bound %0d", what, wait_cycles,
                    OwnSnpBound));

    // R held for a long time: the trackers retire and the line is usable
    clocks(2000);
    check(race_rd_beats[0] == 0 && own_reads_done(0) == done, {what, ": R beat taken while held"});
    reg_expect(RegOccTrk, 0, {what, ": trackers live while R is held"});
    if (op == SnpCur) begin
      line_t  written = u_host.mem_get(line);
      longint mask    = 0;
      int prior  = race_requests(line);
      race_write(1, 7, line * LineBytes + 32, 0, 3, 1'b0, written, mask);
      race_wait_writes(1, wdone + 1, 2000);
      check(race_requests(line) == prior, {what, ": write hit while R is held sent a request"});
      snoop_and_check(line, SnpInv, RspIFwdM, {what, ": line after the write hit"});
      race_check_equal(u_host.mem_get(line), written, {what, ": written line"});
    end
    u_host.hold(line, 1'b0);

    g_axi[0].u_axi.r_ready_pct = 100;
    wait_idle();
    check(own_reads_done(0) == done + 2 && own_read_errors(0) == 0,
          {what, ": held reads did not complete"});
    race_host_copy(line, what);
    race_host_copy(other, what);
  endtask

  task automatic test_own_no_rbeat_wait();
    own_setup(4'b0001);
    own_stall_case(MesiE, SnpInv, 120);
    own_stall_case(MesiM, SnpData, 121);
    own_stall_case(MesiE, SnpCur, 122);
    own_stall_case(MesiM, SnpCur, 123);
    race_bound_report("own_no_rbeat_wait");
  endtask

  // ===========================================================================
  // Random traffic with the read mode changed under it
  // ===========================================================================

  // +OWN gives the first PORT_CTRL value and +OWN_PERIOD the mean time between
  // changes of one port's bit.
  task automatic own_mode_start();
    int mask   = 4'b0101;
    int period = 2000;
    void'($value$plusargs("OWN=%d", mask));
    void'($value$plusargs("OWN_PERIOD=%d", period));
    reg_write(RegPortCtrl, 32'(mask) & 32'hf);
    if (period > 0)
      fork
        forever begin
          clocks(period / 2 + int'($urandom % period));
          mask ^= 1 << ($urandom % NumPorts);
          reg_write(RegPortCtrl, 32'(mask) & 32'hf);
        end
      join_none
  endtask

  function automatic void own_mode_report(bit need_clean_evict);
    int owned = 0;
    int shared = 0;
    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: %0d owned, %0d shared and %0d non-allocating read bursts", p,
               own_rd_bursts[p][OwnRdOwn], own_rd_bursts[p][OwnRdShared],
               own_rd_bursts[p][OwnRdCurr]);
      owned += own_rd_bursts[p][OwnRdOwn];
      shared += own_rd_bursts[p][OwnRdShared];
    end
    $display("read mode changed %0d times, %0d CleanEvicts", own_mode_changes, own_clean_evicts);
    check(owned > 0 && shared > 0, "traffic lacked owned or shared allocating reads");
    check(own_mode_changes > 0, "PORT_CTRL never changed under traffic");
    if (need_clean_evict) check(own_clean_evicts > 0, "no CleanEvict under traffic");
  endfunction

  task automatic test_coh_random_own();
    own_mode_start();
    coherence(250, 4, 4, 40);
    own_mode_report(1'b1);
  endtask

  task automatic test_uc5_flush_traffic_own();
    own_mode_start();
    test_uc5_flush_traffic();
    own_mode_report(1'b0);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("own_port_ctrl", test_own_port_ctrl())
  `HWD_TEST("own_read_write_hit", test_own_read_write_hit())
  `HWD_TEST("own_clean_evict", test_own_clean_evict())
  `HWD_TEST("own_snoop_e", test_own_snoop_e())
  `HWD_TEST("own_snoop_e_victim", test_own_snoop_e_victim())
  `HWD_TEST("own_snoop_before_halves", test_own_snoop_before_halves())
  `HWD_TEST("own_go_i", test_own_go_i())
  `HWD_TEST("own_go_s", test_own_go_s())
  `HWD_TEST("own_flush", test_own_flush())
  `HWD_TEST("own_no_rbeat_wait", test_own_no_rbeat_wait())
  `HWD_TEST("coh_random_own", test_coh_random_own())
  `HWD_TEST("uc5_flush_traffic_own", test_uc5_flush_traffic_own())

  localparam string OwnTestNames = {
    " own_port_ctrl own_read_write_hit own_clean_evict own_snoop_e own_snoop_e_victim",
    " own_snoop_before_halves own_go_i own_go_s own_flush own_no_rbeat_wait",
    " coh_random_own uc5_flush_traffic_own "
  };

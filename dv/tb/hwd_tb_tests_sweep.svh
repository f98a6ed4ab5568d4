// =============================================================================
// hwd_tb_tests_sweep.svh : top-level test programs, race windows per bank
// =============================================================================

  localparam int SweepOffsetLow  = -4;
  localparam int SweepOffsetHigh = 6;
  localparam int SweepOffsets    = SweepOffsetHigh - SweepOffsetLow + 1;
  localparam int SweepSnpBound   = 40;
  localparam int SweepStepLimit  = 400;

  // access kinds of the offset sweep
  localparam int SweepRead      = 0;
  localparam int SweepOwnedRead = 1;
  localparam int SweepWrite     = 2;
  localparam int SweepKinds     = 3;

  localparam string SweepKindName[SweepKinds] = '{"read", "owned read", "write"};

  // message the snoop is timed against
  localparam int SweepAtGo   = 0;
  localparam int SweepAtHalf = 1;

  // timeline of one round, in steps from its start, bank b adding b
  localparam int SweepEarlyHalf = 0;
  localparam int SweepFirstHalf = 4;
  localparam int SweepLastMsg   = 12;

  localparam int SweepVictimSet0  = 20;
  localparam int SweepVictimPlans = 3;
  localparam int SweepErrSet0     = 120;
  localparam int SweepChainSet0   = 140;
  localparam int SweepChainHeads  = 4;

  // ===========================================================================
  // Link monitor
  // ===========================================================================

  // Times are the edges on which the block samples each message, the same base
  // as the host model's response times.
  longint sweep_trk_line[int];
  bit     sweep_watch[longint];
  longint sweep_go_at[longint];
  longint sweep_half_at[longint];
  int     sweep_halves[longint];
  longint sweep_snp_at[longint];
  longint sweep_rdcurr_at[longint];

  always @(posedge clk) begin
    if (h2d_rsp_valid && h2d_rsp.opcode == H2dGo && sweep_trk_line.exists(int'(h2d_rsp.cqid)))
      sweep_go_at[sweep_trk_line[int'(h2d_rsp.cqid)]] = cycle;
    for (int l = 0; l < NumDataLanes; l++) begin
      if (h2d_data_valid[l] && sweep_trk_line.exists(int'(h2d_data[l].cqid))) begin
        automatic longint line = sweep_trk_line[int'(h2d_data[l].cqid)];
        sweep_half_at[line] = cycle;
        sweep_halves[line]  = sweep_halves.exists(line) ? sweep_halves[line] + 1 : 1;
      end
    end
    if (h2d_req_valid && sweep_watch.exists(longint'(h2d_req.addr)) &&
        !sweep_snp_at.exists(longint'(h2d_req.addr)))
      sweep_snp_at[longint'(h2d_req.addr)] = cycle;
    if (d2h_req_valid && d2h_req.opcode == D2hRdCurr)
      sweep_rdcurr_at[longint'(d2h_req.addr)] = cycle;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic mesi_e sweep_installed(int kind, mesi_e go);
    case (kind)
      SweepRead:      return MesiS;
      SweepOwnedRead: return go;
      default:        return MesiM;
    endcase
  endfunction

  function automatic mesi_e sweep_after(h2d_req_op_e op, mesi_e state);
    case (op)
      SnpInv:  return MesiI;
      SnpData: return (state == MesiI) ? MesiI : MesiS;
      default: return state;
    endcase
  endfunction

  function automatic string sweep_where(int at, int offset);
    string mark = "last half";
    if (at == SweepAtGo) mark = "GO";
    if (offset >= 0) mark = {mark, "+"};
    return $sformatf("%s%0d", mark, offset);
  endfunction

  function automatic void sweep_expect_state(longint line, mesi_e want, string what);
    int got = ref_line_state(line);
    check(got == int'(want), $sformatf("%s: line 0x%0h is in state %0d by the model, expected %s",
                                       what, line, got, want.name()));
  endfunction

  function automatic void sweep_clear_errors();
    for (int p = 0; p < NumPorts; p++) own_clear_read_errors(p);
    g_axi[0].u_axi.wr_errors = 0;
    g_axi[1].u_axi.wr_errors = 0;
    g_axi[2].u_axi.wr_errors = 0;
    g_axi[3].u_axi.wr_errors = 0;
  endfunction

  function automatic bit sweep_last_wr_err(int port);
    case (port)
      0:       return g_axi[0].u_axi.last_wr_err;
      1:       return g_axi[1].u_axi.last_wr_err;
      2:       return g_axi[2].u_axi.last_wr_err;
      default: return g_axi[3].u_axi.last_wr_err;
    endcase
  endfunction

  function automatic bit sweep_last_rd_err(int port);
    case (port)
      0:       return g_axi[0].u_axi.last_rd_err;
      1:       return g_axi[1].u_axi.last_rd_err;
      2:       return g_axi[2].u_axi.last_rd_err;
      default: return g_axi[3].u_axi.last_rd_err;
    endcase
  endfunction

  function automatic void sweep_credits_full(string what);
    check(u_host.h2d_cred[1] == H2dRspDepth && u_host.h2d_cred[2] == H2dLaneDepth &&
          u_host.h2d_cred[3] == H2dLaneDepth,
          $sformatf("%s: host holds H2D Response and Data credits %0d, %0d and %0d", what,
                    u_host.h2d_cred[1], u_host.h2d_cred[2], u_host.h2d_cred[3]));
  endfunction

  // a read that must hit, with the line it must return
  task automatic sweep_read_hit(int port, longint line, line_t value, string what);
    int prior = race_requests(line);
    int errs  = race_errors();
    race_read(port, line);
    check(race_requests(line) == prior, {what, ": read sent a request"});
    check(race_errors() == errs, {what, ": read returned SLVERR"});
    race_check_equal(race_rd_line[port], value, {what, ": read data"});
  endtask

  // probes every line with SnpInv at once and checks each against its state
  task automatic sweep_probe(longint line[NumBanks], mesi_e state[NumBanks],
                             line_t value[NumBanks], string what);
    for (int b = 0; b < NumBanks; b++) begin
      u_host.snp_fwd_data.delete(line[b]);
      u_host.script_snoop(line[b], SnpInv);
    end
    for (int b = 0; b < NumBanks; b++) race_wait_snoop(line[b], what);
    for (int b = 0; b < NumBanks; b++) begin
      string where = $sformatf("%s, bank %0d, probe", what, b);
      race_expect_rsp(line[b], snoop_expect(SnpInv, state[b]), where);
      check(u_host.snp_fwd_data.exists(line[b]) == (state[b] == MesiM),
            {where, ": forwarded data does not match the line state"});
      if (state[b] == MesiM && u_host.snp_fwd_data.exists(line[b]))
        race_check_equal(u_host.snp_fwd_data[line[b]], value[b], {where, ": forwarded line"});
    end
  endtask

  // ===========================================================================
  // Snoop offset sweep around the GO and the last half
  // ===========================================================================

  typedef struct {
    longint line;
    int     cqid;
    mesi_e  go;
    line_t  value;
    int     go_step;
    int     snp_step;
    int     half_step[2];
    bit     go_done;
    bit     snp_done;
    bit     half_done[2];
  } sweep_case_t;

  int     sweep_cases[2][SweepOffsets];
  int     sweep_held[SweepOffsets];
  longint sweep_held_gap[SweepOffsets];
  longint sweep_worst[2][SweepOffsets];
  longint sweep_worst_accept[2][SweepOffsets];

  // A snoop planned before the GO keeps the GO back until its response is
  // in, because the host may send no GO for a line while a snoop to it is
  // outstanding. The GO then goes out one cycle after that response at the
  // earliest, and the gap is counted.
  task automatic sweep_round(int kind, h2d_req_op_e op, int at, int offset, int set);
    sweep_case_t c[NumBanks];
    longint      line[NumBanks];
    mesi_e       final_state[NumBanks];
    line_t       value[NumBanks];
    mesi_e       prior_state;
    longint      mask;
    int          errors = race_errors();
    int          k      = offset - SweepOffsetLow;
    int          step;
    bit          busy;
    string       what   = $sformatf("%s, %s at %s", SweepKindName[kind], op.name(),
                                    sweep_where(at, offset));

    // one access per bank
    for (int b = 0; b < NumBanks; b++) begin
      c[b].line  = set_line(b, set, 0);
      c[b].value = u_host.mem_get(c[b].line);
      c[b].go    = (kind == SweepRead) ? MesiS : ((b + k) % 2 == 0) ? MesiE : MesiM;
      line[b]    = c[b].line;
      u_host.hold(c[b].line, 1'b1);
      sweep_watch[c[b].line] = 1'b1;
      if (kind == SweepWrite) begin
        mask = 0;
        race_write(b, 1, c[b].line * LineBytes + 8 * (b + 1), 0, 3, 1'b0, c[b].value, mask);
      end else begin
        read(b, mk(1, c[b].line * LineBytes));
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      wait_head(c[b].line, c[b].cqid);
      check(u_host.jobs[c[b].cqid].op == ((kind == SweepRead) ? D2hRdShared : D2hRdOwn),
            $sformatf("%s, bank %0d: request opcode %s", what, b,
                      u_host.jobs[c[b].cqid].op.name()));
      sweep_trk_line[c[b].cqid] = c[b].line;
      u_host.script_grant(c[b].cqid, c[b].go);
    end

    // message plan
    for (int b = 0; b < NumBanks; b++) begin
      automatic int first = (set + b) % 2;
      if (at == SweepAtGo) begin
        c[b].half_step[0] = SweepEarlyHalf + b;
        c[b].half_step[1] = SweepEarlyHalf + b;
        c[b].go_step      = SweepLastMsg + b;
      end else begin
        c[b].go_step              = b;
        c[b].half_step[first]     = SweepFirstHalf + b;
        c[b].half_step[1 - first] = SweepLastMsg + b;
      end
      c[b].snp_step  = SweepLastMsg + b + offset;
      c[b].go_done   = 1'b0;
      c[b].snp_done  = 1'b0;
      c[b].half_done = '{1'b0, 1'b0};
    end

    // timeline
    step = 0;
    do begin
      busy = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (!c[b].snp_done && step >= c[b].snp_step) begin
          u_host.script_snoop(c[b].line, op);
          c[b].snp_done = 1'b1;
        end
        for (int h = 0; h < 2; h++) begin
          if (!c[b].half_done[h] && step >= c[b].half_step[h]) begin
            u_host.script_half(c[b].cqid, h);
            c[b].half_done[h] = 1'b1;
          end
        end
        if (!c[b].go_done && step >= c[b].go_step &&
            (c[b].snp_step >= c[b].go_step || u_host.cpu_idle(c[b].line))) begin
          // The snoop's RspIHitI moved the host directory to I, so the grant is
          // made again to restore it before the GO.
          if (c[b].snp_step < c[b].go_step) u_host.script_grant(c[b].cqid, c[b].go);
          u_host.script_go(c[b].cqid);
          c[b].go_done = 1'b1;
        end
        busy |= !c[b].go_done || !c[b].snp_done || !c[b].half_done[0] || !c[b].half_done[1];
      end
      clocks(1);
      if (++step > SweepStepLimit) finish_test({what, ": round did not finish its messages"});
    end while (busy);
    for (int b = 0; b < NumBanks; b++) race_wait_snoop(c[b].line, what);

    // the monitor sees a message one edge after the host model sends it
    clocks(2);

    // swept snoop
    for (int b = 0; b < NumBanks; b++) begin
      automatic longint l      = c[b].line;
      automatic string  where  = $sformatf("%s, bank %0d", what, b);
      automatic longint budget = u_host.snp_rsp_at[l] - u_host.snp_budget_at[l];
      automatic longint accept = u_host.snp_rsp_at[l] - u_host.snp_accept_at[l];
      prior_state = (at == SweepAtGo && offset < 0) ? MesiI : sweep_installed(kind, c[b].go);
      race_expect_rsp(l, snoop_expect(op, prior_state), where);
      check(u_host.snp_fwd_data.exists(l) == (prior_state == MesiM),
            {where, ": forwarded data does not match the response"});
      if (prior_state == MesiM && u_host.snp_fwd_data.exists(l))
        race_check_equal(u_host.snp_fwd_data[l], c[b].value, {where, ": forwarded line"});
      check(budget <= SweepSnpBound,
            $sformatf("%s: response %0d cycles after its budget start, bound %0d", where, budget,
                      SweepSnpBound));
      if (budget > sweep_worst[at][k]) sweep_worst[at][k] = budget;
      if (accept > sweep_worst_accept[at][k]) sweep_worst_accept[at][k] = accept;
      sweep_cases[at][k]++;

      // the offset that reached the block
      check(sweep_snp_at.exists(l) && sweep_go_at.exists(l) && sweep_halves.exists(l) &&
            sweep_halves[l] == 2, {where, ": a snoop, GO or half was not seen on the link"});
      if (!(sweep_snp_at.exists(l) && sweep_go_at.exists(l) && sweep_half_at.exists(l))) continue;
      if (at == SweepAtHalf) begin
        check(sweep_snp_at[l] - sweep_half_at[l] == offset,
              $sformatf("%s: snoop arrived %0d cycles after the last half", where,
                        sweep_snp_at[l] - sweep_half_at[l]));
        check(sweep_go_at[l] < sweep_snp_at[l], {where, ": GO did not precede the snoop"});
      end else if (sweep_go_at[l] - sweep_snp_at[l] == -offset) begin
        check(offset >= 0 || sweep_go_at[l] > u_host.snp_rsp_at[l],
              {where, ": GO reached the block before the snoop response"});
      end else begin
        check(offset < 0 && sweep_go_at[l] > u_host.snp_rsp_at[l],
              $sformatf("%s: snoop arrived %0d cycles after the GO", where,
                        sweep_snp_at[l] - sweep_go_at[l]));
        sweep_held[k]++;
        if (sweep_go_at[l] - u_host.snp_rsp_at[l] > sweep_held_gap[k])
          sweep_held_gap[k] = sweep_go_at[l] - u_host.snp_rsp_at[l];
      end
      if (at == SweepAtGo)
        check(sweep_half_at[l] < sweep_snp_at[l], {where, ": halves did not precede the snoop"});
    end

    // completion
    for (int b = 0; b < NumBanks; b++) u_host.hold(c[b].line, 1'b0);
    wait_idle();
    check(race_errors() == errors, {what, ": an access completed with SLVERR"});
    for (int b = 0; b < NumBanks; b++) begin
      automatic mesi_e installed = sweep_installed(kind, c[b].go);
      final_state[b] = (at == SweepAtGo && offset < 0) ? installed : sweep_after(op, installed);
      value[b]       = c[b].value;
      sweep_expect_state(c[b].line, final_state[b], $sformatf("%s, bank %0d", what, b));
      sweep_trk_line.delete(c[b].cqid);
      sweep_watch.delete(c[b].line);
    end
    sweep_probe(line, final_state, value, what);
    for (int b = 0; b < NumBanks; b++) race_host_copy(c[b].line, $sformatf("%s, bank %0d", what, b));
  endtask

  task automatic test_race_snoop_offset_sweep();
    int set = 0;
    own_setup(4'b0000);
    u_host.bound_clear();
    for (int kind = 0; kind < SweepKinds; kind++) begin
      if (kind == SweepOwnedRead) reg_write(RegPortCtrl, 32'hf);
      if (kind == SweepWrite) reg_write(RegPortCtrl, 32'h0);
      for (int op = 0; op < 3; op++)
        for (int at = 0; at < 2; at++)
          for (int offset = SweepOffsetLow; offset <= SweepOffsetHigh; offset++)
            sweep_round(kind, h2d_req_op_e'(op), at, offset, set++);
    end

    for (int at = 0; at < 2; at++)
      for (int k = 0; k < SweepOffsets; k++)
        $display("offset_sweep: snoop at %s, %0d cases, worst response %0d cycles from its budget start, %0d from acceptance",
                 sweep_where(at, k + SweepOffsetLow), sweep_cases[at][k], sweep_worst[at][k],
                 sweep_worst_accept[at][k]);
    for (int k = 0; k < -SweepOffsetLow; k++)
      $display("offset_sweep: snoop at %s, GO held for the response in %0d of %0d cases, sent at most %0d cycles after it",
               sweep_where(SweepAtGo, k + SweepOffsetLow), sweep_held[k],
               sweep_cases[SweepAtGo][k], sweep_held_gap[k]);
    for (int at = 0; at < 2; at++)
      for (int k = 0; k < SweepOffsets; k++)
        check(sweep_cases[at][k] == SweepKinds * 3 * NumBanks,
              $sformatf("snoop at %s ran %0d cases", sweep_where(at, k + SweepOffsetLow),
                        sweep_cases[at][k]));
    race_bound_report("offset_sweep");
  endtask

  // ===========================================================================
  // Snoops on E and M victim entries in every bank
  // ===========================================================================

  // The snoops sent before the WritePull are, by plan: SnpCur alone, SnpCur
  // then SnpData, and SnpInv alone. One more follows the WritePull.
  localparam h2d_req_op_e SweepAfterPull[SweepVictimPlans] = '{SnpData, SnpInv, SnpCur};

  task automatic sweep_victim_snoop(longint victim, h2d_req_op_e op, mesi_e state, line_t value,
                                    string what);
    int          fwd  = u_host.fwd_count;
    d2h_rsp_op_e want;
    if (op == SnpCur) want = (state == MesiM) ? RspVFwdV : RspVHitV;
    else want = (state == MesiM) ? RspIFwdM : RspIHitSE;
    u_host.snp_fwd_data.delete(victim);
    snoop_and_check(victim, op, want, what);
    check(u_host.fwd_count == fwd + ((state == MesiM) ? 1 : 0),
          {what, ": snoop data does not match the entry state"});
    if (state == MesiM && u_host.snp_fwd_data.exists(victim))
      race_check_equal(u_host.snp_fwd_data[victim], value, {what, ": forwarded line"});
  endtask

  task automatic sweep_victim_plan(int bank, int set, mesi_e state, int plan);
    longint      victim;
    longint      fill;
    line_t       value;
    int          cqid;
    int          rd_done;
    h2d_req_op_e pull_op = SweepAfterPull[plan];
    int          taken = u_host.evict_be_zero;
    int          n     = 0;
    bit          takes = plan != 0;
    string       what;

    // one more owned miss evicts a line of the full set
    fill    = set_line(bank, set, NumWays + plan);
    rd_done = own_reads_done(bank);
    u_host.hold_pull       = 1'b1;
    u_host.evict_cqid_last = -1;
    race_rd_beats[bank]    = 0;
    read(bank, mk(1, fill * LineBytes));
    while (u_host.evict_cqid_last < 0 || own_reads_done(bank) == rd_done) begin
      clocks(1);
      if (++n > 5000) finish_test("no eviction from a full set");
    end
    check(u_host.count_op(fill, D2hRdOwn) == 1, "owned read miss did not send RdOwn");
    race_check_equal(race_rd_line[bank], u_host.mem_get(fill), "owned read miss data");
    victim = u_host.evict_line_last;
    cqid   = u_host.evict_cqid_last;
    value  = u_host.mem_get(victim);
    what   = $sformatf("bank %0d, %s entry, plan %0d", bank, (state == MesiM) ? "M" : "E", plan);
    check(u_host.jobs[cqid].op == ((state == MesiM) ? D2hDirtyEvict : D2hCleanEvict),
          $sformatf("%s: victim left by %s", what, u_host.jobs[cqid].op.name()));
    check(int'(victim[BankW-1:0]) == bank, $sformatf("%s: victim line 0x%0h", what, victim));

    // before the WritePull
    if (plan < 2) sweep_victim_snoop(victim, SnpCur, state, value, {what, ", SnpCur"});
    if (plan == 1) sweep_victim_snoop(victim, SnpData, state, value, {what, ", SnpData"});
    if (plan == 2) sweep_victim_snoop(victim, SnpInv, state, value, {what, ", SnpInv"});

    // after the WritePull
    u_host.hold_cmp = 1'b1;
    u_host.script_pull(cqid);
    n = 0;
    while (!u_host.jobs[cqid].pull_sent) begin
      clocks(1);
      if (++n > 5000) finish_test({what, ": WritePull not sent"});
    end
    snoop_and_check(victim, pull_op, RspIHitI, {what, ", ", pull_op.name(), " after WritePull"});
    n = 0;
    while (!u_host.jobs[cqid].data_seen) begin
      clocks(1);
      if (++n > 5000) finish_test({what, ": no pull data"});
    end
    u_host.hold_cmp  = 1'b0;
    u_host.hold_pull = 1'b0;
    u_host.script_cmp(cqid);
    wait_idle();
    check(u_host.evict_be_zero == taken + (takes ? 1 : 0),
          {what, ": pull data byte enables do not show whether a snoop took the entry"});
    check(own_pull_be.exists(victim) && own_pull_be[victim] == (takes ? 0 : -1),
          $sformatf("%s: pull data byte enables 0x%0h", what,
                    own_pull_be.exists(victim) ? own_pull_be[victim] : 0));
    if (!takes && own_pull_data.exists(victim))
      race_check_equal(own_pull_data[victim], value, {what, ": pull data"});
    race_check_equal(u_host.mem_get(victim), value, {what, ": host copy"});
    race_host_copy(victim, what);

    // the line comes back from the host
    own_read_miss((bank + 1) % NumPorts, victim, {what, ": read after the Cmp"});
  endtask

  task automatic test_snoop_victim_banks();
    own_setup(4'b1111);
    u_host.bound_clear();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int s = 0; s < 2; s++) begin
        automatic mesi_e state = (s == 0) ? MesiE : MesiM;
        automatic int    set   = SweepVictimSet0 + s;
        u_host.go_m_pct = (state == MesiM) ? 100 : 0;
        for (int k = 0; k < NumWays; k++) read(k % NumPorts, mk(k, set_line(bank, set, k) * LineBytes));
        wait_idle();
        for (int k = 0; k < NumWays; k++)
          sweep_expect_state(set_line(bank, set, k), state, $sformatf("bank %0d fill %0d", bank, k));
        for (int plan = 0; plan < SweepVictimPlans; plan++) sweep_victim_plan(bank, set, state, plan);
      end
    end
    check(race_errors() == 0, "an access returned SLVERR");
    race_bound_report("victim_banks");
  endtask

  // ===========================================================================
  // Error classes on every bank and lane
  // ===========================================================================

  task automatic sweep_err_dup_go(int bank);
    longint line = set_line(bank, SweepErrSet0, 0);
    int     uqid = 12'h200 + bank;
    int     errs = race_errors();
    int     cqid;
    string  what = $sformatf("duplicate GO, bank %0d", bank);

    u_host.hold(line, 1'b1);
    read(bank, mk(1, line * LineBytes));
    wait_head(line, cqid);
    u_host.script_grant(cqid, MesiS);
    u_host.script_go(cqid);
    if (bank % 2 == 1) begin
      clocks(4);
      u_host.script_half(cqid, bank / 2);
    end
    clocks(20);
    u_host.inject_rsp_q.push_back(rsp_msg(H2dGo, MesiI, cqid, uqid));
    clocks(20);
    u_host.script_half(cqid, 0);
    u_host.script_half(cqid, 1);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == errs, {what, ": read failed, the first GO-S must stand"});
    sweep_credits_full(what);
    error_expect(ErrDupGo, 1, cqid, uqid);
    sweep_read_hit((bank + 1) % NumPorts, line, u_host.mem_get(line), {what, ": line in S"});
    sweep_expect_state(line, MesiS, what);
  endtask

  task automatic sweep_err_dup_half(int bank, int lane);
    longint line = set_line(bank, SweepErrSet0 + 1 + lane, 0);
    int     half = (bank + lane) % 2;
    int     errs = race_errors();
    int     cqid;
    string  what = $sformatf("duplicate half %0d on lane %0d, bank %0d", half, lane, bank);

    u_host.hold(line, 1'b1);
    read(bank, mk(1, line * LineBytes));
    wait_head(line, cqid);
    u_host.script_grant(cqid, MesiS);
    u_host.script_half(cqid, half);
    clocks(20);
    u_host.inject_lane = lane;
    u_host.inject_data_q.push_back(half_msg(cqid, half));
    clocks(20);
    u_host.script_go(cqid);
    u_host.script_half(cqid, 1 - half);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == errs, {what, ": read failed"});
    sweep_credits_full(what);
    error_expect(ErrDupHalf, 1, cqid, 0);
    sweep_read_hit((bank + 1) % NumPorts, line, u_host.mem_get(line),
                   {what, ": line keeps the first half"});
  endtask

  task automatic sweep_err_data_none(int bank, int lane);
    longint line  = set_line(bank, SweepErrSet0 + 3 + lane, 0);
    line_t  value = u_host.mem_get(line);
    longint mask  = 0;
    int     errs  = race_errors();
    int     cqid;
    string  what  = $sformatf("half for RdOwnNoData on lane %0d, bank %0d", lane, bank);

    u_host.hold(line, 1'b1);
    race_write(bank, 1, line * LineBytes, 1, 5, 1'b0, value, mask);
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == D2hRdOwnNoData, {what, ": full write did not send RdOwnNoData"});
    u_host.inject_lane = lane;
    u_host.inject_data_q.push_back(half_msg(cqid, (bank + lane) % 2));
    clocks(30);
    u_host.script_grant(cqid, MesiE);
    u_host.script_go(cqid);
    u_host.hold(line, 1'b0);
    wait_idle();
    check(race_errors() == errs, {what, ": write failed"});
    sweep_credits_full(what);
    error_expect(ErrDataNone, 1, cqid, 0);
    sweep_expect_state(line, MesiM, what);
    sweep_read_hit((bank + 1) % NumPorts, line, value, {what, ": written line"});
  endtask

  task automatic sweep_err_go_state(int bank);
    longint line_r = set_line(bank, SweepErrSet0 + 5, 0);
    longint line_w = set_line(bank, SweepErrSet0 + 6, 0);
    line_t  value  = u_host.mem_get(line_w);
    longint mask   = 0;
    mesi_e  go_r   = (bank % 2 == 0) ? MesiE : MesiM;
    mesi_e  go_w   = (bank % 2 == 0) ? MesiM : MesiS;
    int     uqid   = 12'h300 + bank;
    int     port_r = bank;
    int     port_w = (bank + 2) % NumPorts;
    int     cqid_r;
    int     cqid_w;
    string  what   = $sformatf("illegal GO state, bank %0d", bank);

    u_host.hold(line_r, 1'b1);
    read(port_r, mk(1, line_r * LineBytes));
    wait_head(line_r, cqid_r);
    illegal_go(line_r, cqid_r, go_r, uqid);
    wait_idle();
    check(sweep_last_rd_err(port_r),
          $sformatf("%s: read with GO-%s for RdShared did not return SLVERR", what, go_r.name()));
    u_host.hold(line_w, 1'b1);
    race_write(port_w, 2, line_w * LineBytes, 1, 5, 1'b0, value, mask);
    wait_head(line_w, cqid_w);
    check(u_host.jobs[cqid_w].op == D2hRdOwnNoData, {what, ": full write did not send RdOwnNoData"});
    illegal_go(line_w, cqid_w, go_w, uqid + 1);
    wait_idle();
    check(sweep_last_wr_err(port_w),
          $sformatf("%s: write with GO-%s for RdOwnNoData did not return SLVERR", what,
                    go_w.name()));
    sweep_credits_full(what);
    error_expect(ErrGoState, 2, cqid_r, uqid);
    sweep_clear_errors();

    // both end as GO-I, so the lines miss and the write is not visible
    race_read((bank + 1) % NumPorts, line_r);
    race_read((bank + 3) % NumPorts, line_w);
    check(u_host.count_op(line_r, D2hRdShared) == 2, {what, ": read line was installed"});
    check(u_host.count_op(line_w, D2hRdShared) == 1, {what, ": write line was installed"});
    race_check_equal(race_rd_line[(bank + 1) % NumPorts], u_host.mem_get(line_r),
                     {what, ": read line after GO-I"});
    race_check_equal(race_rd_line[(bank + 3) % NumPorts], u_host.mem_get(line_w),
                     {what, ": write line after GO-I"});
    check(race_errors() == 0, {what, ": a read after the illegal GO state failed"});
  endtask

  task automatic test_err_banks_lanes();
    error_setup();
    all_ports_quiet();
    for (int bank = 0; bank < NumBanks; bank++) begin
      sweep_err_dup_go(bank);
      for (int lane = 0; lane < NumDataLanes; lane++) sweep_err_dup_half(bank, lane);
      for (int lane = 0; lane < NumDataLanes; lane++) sweep_err_data_none(bank, lane);
      sweep_err_go_state(bank);
    end
    traffic_after_error(SweepErrSet0 + 8);
  endtask

  // ===========================================================================
  // Non-allocating read behind a request that ends with GO-I
  // ===========================================================================

  localparam int          SweepHeadRead    = 0;
  localparam int          SweepHeadOwned   = 1;
  localparam int          SweepHeadWrite   = 2;
  localparam int          SweepHeadUpgrade = 3;
  localparam logic [3:0]  SweepNoAlloc[NumBanks] = '{4'b0000, 4'b0001, 4'b1101, 4'b0100};
  localparam string       SweepHeadName[SweepChainHeads] = '{"read", "owned read",
                                                              "partial write", "full write on S"};

  // Port 1 is owned, so owned heads go there, and the follow-up reads use port 0.
  localparam int SweepPortRead  = 0;
  localparam int SweepPortOwned = 1;
  localparam int SweepPortCurr  = 2;
  localparam int SweepPortWrite = 3;

  task automatic sweep_chain_case(int bank, int head);
    longint      line     = set_line(bank, SweepChainSet0 + head, 0);
    line_t       value    = u_host.mem_get(line);
    longint      mask     = 0;
    int          rd_curr  = g_axi[SweepPortCurr].u_axi.reads_done;
    int          curr_err = g_axi[SweepPortCurr].u_axi.rd_errors;
    int          cqid;
    int          head_port;
    d2h_req_op_e want;
    string       what     = $sformatf("non-allocating read behind a %s with GO-I, bank %0d",
                                      SweepHeadName[head], bank);

    if (head == SweepHeadUpgrade) begin
      race_read(SweepPortRead, line);
      check(u_host.count_op(line, D2hRdShared) == 1, {what, ": line not read in S"});
    end

    // head held at the host, the non-allocating read queued behind it
    u_host.hold(line, 1'b1);
    case (head)
      SweepHeadRead: begin
        head_port = SweepPortRead;
        want      = D2hRdShared;
        read(head_port, mk(1, line * LineBytes));
      end
      SweepHeadOwned: begin
        head_port = SweepPortOwned;
        want      = D2hRdOwn;
        read(head_port, mk(1, line * LineBytes));
      end
      SweepHeadWrite: begin
        head_port = SweepPortWrite;
        want      = D2hRdOwn;
        race_write(head_port, 1, line * LineBytes + 4 * (bank + 1), 0, 2, 1'b0, value, mask);
      end
      default: begin
        head_port = SweepPortWrite;
        want      = D2hRdOwnNoData;
        race_write(head_port, 1, line * LineBytes, 1, 5, 1'b0, value, mask);
      end
    endcase
    wait_head(line, cqid);
    check(u_host.jobs[cqid].op == want,
          $sformatf("%s: head sent %s", what, u_host.jobs[cqid].op.name()));
    sweep_trk_line[cqid] = line;
    race_rd_beats[SweepPortCurr] = 0;
    read(SweepPortCurr, mk(2, line * LineBytes, 1, 5, AxiBurstIncr, SweepNoAlloc[bank]));
    clocks(60);
    check(u_host.count_op(line, D2hRdCurr) == 0, {what, ": RdCurr sent while the head was live"});
    check(g_axi[SweepPortCurr].u_axi.reads_done == rd_curr,
          {what, ": non-allocating read completed before the head"});

    // GO-I for the head
    u_host.script_grant(cqid, MesiI);
    u_host.script_go(cqid);
    clocks(3);
    u_host.script_half(cqid, bank % 2);
    u_host.script_half(cqid, 1 - bank % 2);
    u_host.hold(line, 1'b0);
    wait_idle();

    if (head == SweepHeadRead || head == SweepHeadOwned)
      check(sweep_last_rd_err(head_port), {what, ": head read did not return SLVERR"});
    else
      check(sweep_last_wr_err(head_port), {what, ": head write did not return SLVERR"});
    check(g_axi[SweepPortCurr].u_axi.reads_done == rd_curr + 1,
          {what, ": non-allocating read did not complete"});
    check(g_axi[SweepPortCurr].u_axi.rd_errors == curr_err,
          {what, ": non-allocating read returned SLVERR"});
    check(u_host.count_op(line, D2hRdCurr) == 1,
          $sformatf("%s: %0d RdCurr requests, expected one", what,
                    u_host.count_op(line, D2hRdCurr)));
    check(sweep_go_at.exists(line) && sweep_rdcurr_at.exists(line) &&
          sweep_rdcurr_at[line] > sweep_go_at[line], {what, ": RdCurr did not follow the GO-I"});
    race_check_equal(race_rd_line[SweepPortCurr], u_host.mem_get(line),
                     {what, ": non-allocating read data"});
    check(race_evictions(line) == 0, {what, ": GO-I sent an eviction"});
    sweep_expect_state(line, MesiI, what);
    sweep_trk_line.delete(cqid);

    // the line is I in the block and the head's data is gone
    snoop_and_check(line, SnpInv, RspIHitI, {what, ": line after GO-I"});
    u_host.script_host_write(line);
    race_read(SweepPortRead, line);
    check(u_host.count_op(line, D2hRdShared) == ((head == SweepHeadUpgrade) ? 2 : 1) +
                                                ((head == SweepHeadRead) ? 1 : 0),
          {what, ": read after GO-I hit"});
    race_check_equal(race_rd_line[SweepPortRead], u_host.mem_get(line), {what, ": read after GO-I"});
  endtask

  task automatic test_nonalloc_chain_go_i();
    own_setup(4'b0010);
    for (int bank = 0; bank < NumBanks; bank++)
      for (int head = 0; head < SweepChainHeads; head++) begin
        sweep_chain_case(bank, head);
        sweep_clear_errors();
      end
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  `HWD_TEST("race_snoop_offset_sweep", test_race_snoop_offset_sweep())
  `HWD_TEST("snoop_victim_banks", test_snoop_victim_banks())
  `HWD_TEST("err_banks_lanes", test_err_banks_lanes())
  `HWD_TEST("nonalloc_chain_go_i", test_nonalloc_chain_go_i())

  localparam string SweepTestNames =
    " race_snoop_offset_sweep snoop_victim_banks err_banks_lanes nonalloc_chain_go_i ";

// =============================================================================
// hwd_tb_host.sv : host home agent, host CPU and link credits
// =============================================================================

module hwd_tb_host
  import hwd_pkg::*;
  import hwd_tb_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          d2h_req_valid_i,
  input  d2h_req_t                      d2h_req_i,
  output logic                          d2h_req_credit_o,
  input  logic                          d2h_rsp_valid_i,
  input  d2h_rsp_t                      d2h_rsp_i,
  output logic                          d2h_rsp_credit_o,
  input  logic                          d2h_data_valid_i,
  input  d2h_data_t                     d2h_data_i,
  output logic                          d2h_data_credit_o,
  output logic                          h2d_req_valid_o,
  output h2d_req_t                      h2d_req_o,
  input  logic                          h2d_req_credit_i,
  output logic                          h2d_rsp_valid_o,
  output h2d_rsp_t                      h2d_rsp_o,
  input  logic                          h2d_rsp_credit_i,
  output logic      [NumDataLanes-1:0]  h2d_data_valid_o,
  output h2d_data_t [NumDataLanes-1:0]  h2d_data_o,
  input  logic      [NumDataLanes-1:0]  h2d_data_credit_i
);

  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  // the device may hold E or M only while this directory grants it
  import "DPI-C" function void ref_dir_check(input longint line, input int host_dir,
                                             input longint t);

  // link channels, in the order of the credit counters below
  localparam int ChReq  = 0;
  localparam int ChRsp  = 1;
  localparam int ChData = 2;
  localparam int ChLane = 2;

  // ===========================================================================
  // Records
  // ===========================================================================

  // one device request, from its arrival to its last host message
  typedef struct {
    int          cqid;
    d2h_req_op_e op;
    longint      line;
    longint      arrival;
    longint      grant_at;
    bit          granted;
    mesi_e       go_state;
    line_t       snap;
    longint      go_at;
    longint      half_at[2];
    bit          go_sent;
    bit          half_sent[2];
    longint      pull_at;
    bit          pull_sent;
    int          pull_uqid;
    bit          data_seen;
    longint      cmp_at;
  } job_t;

  // one host CPU access, with the snoop it needs
  typedef struct {
    longint      line;
    int          kind;
    bit          need_snoop;
    h2d_req_op_e snp_op;
    bit          snp_sent;
    int          uqid;
    longint      start;
    longint      sent_at;
    bit          rsp_seen;
    bit          want_data;
    bit          data_seen;
  } cpu_t;

  localparam int CpuRead  = 0;
  localparam int CpuWrite = 1;
  localparam int CpuSnoop = 2;

  job_t   jobs[int];
  int     line_q[longint][$];
  cpu_t   cpu[longint];
  line_t  mem[longint];
  int     dir[longint];
  bit     held[longint];
  longint uqid_snoop[int];
  int     uqid_pull[int];
  int     next_uqid;

  // lines of the device requests and evictions the host has not finished
  longint req_open[int];
  longint evict_open[int];

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int     grant_lat_min    = 4;
  int     grant_lat_max    = 20;
  int     go_lat_max       = 8;
  int     data_lat_max     = 8;
  int     go_order         = 0;
  int     go_m_pct         = 50;
  int     go_i_pct         = 0;
  int     pull_lat_max     = 10;
  int     cmp_lat_max      = 6;
  int     d2h_init_credits = 8;
  int     d2h_ret_pct      = 100;
  longint d2h_hold_until[3];

  h2d_rsp_t inject_rsp_q[$];
  h2d_req_t  inject_req_q[$];
  h2d_data_t inject_data_q[$];
  int        inject_lane;
  bit        inject_force;
  int        inject_uqid[int];
  int        inject_rsp[int];
  bit     hold_pull;
  bit     hold_cmp;
  bit     trace;
  int     cpu_pct          = 0;
  int     cpu_write_pct    = 50;
  int     cpu_extra_snp_pct = 10;
  int     cpu_max          = 4;
  longint cpu_pool[$];

  // ===========================================================================
  // Statistics for the tests
  // ===========================================================================

  int     op_count[longint];
  int     rsp_last[longint];
  int     rsp_count;
  longint evict_line_last;
  int     evict_cqid_last;
  int     evict_be_zero;
  longint snp_rsp_worst;
  longint snp_data_worst;
  int     jobs_done;
  int     cpu_done;
  int     snp_sent_count;

  // ===========================================================================
  // Snoop bound
  // ===========================================================================

  // Times are the edges on which the block samples a message, so a response
  // seen on the edge after acceptance counts as one cycle. A snoop's budget
  // starts at its acceptance and moves to every later GO or half of the
  // request it may wait on, the oldest one of its line that can own the line.
  longint snp_accept_at[longint];
  longint snp_budget_at[longint];
  int     snp_trk[longint];
  longint line_msg_at[longint];
  longint snp_rsp_at[longint];
  longint snp_data_at[longint];
  line_t  snp_fwd_data[longint];
  longint bound_worst;
  longint bound_worst_line;
  longint bound_worst_accept;
  longint fwd_worst;
  int     fwd_count;
  int     bound_count;
  int     bound_waited;

  // ===========================================================================
  // Credits
  // ===========================================================================

  int     d2h_given[3];
  // The block counts D2H credits only from the first cycle after its internal
  // reset release, two edges after rst_n rises, so none are returned before.
  int     up_cycles;
  int     d2h_pending[3];
  int     h2d_cred[4];
  localparam int H2dDepth[4] = '{H2dReqDepth, H2dRspDepth, H2dLaneDepth, H2dLaneDepth};

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic line_t mem_get(longint line);
    line_t v;
    if (!mem.exists(line)) begin
      ref_init_line(line, v);
      mem[line] = v;
    end
    return mem[line];
  endfunction

  function automatic int dir_get(longint line);
    return dir.exists(line) ? dir[line] : DirI;
  endfunction

  function automatic int rand_range(int low, int high);
    return (high <= low) ? low : low + int'($urandom % (high - low + 1));
  endfunction

  // Returns -1 when every UQID is in use. The caller then sends nothing and
  // tries again on the next clock, so a leak ends on the watchdog instead of
  // hanging the simulator inside one time step.
  function automatic int alloc_uqid();
    for (int n = 0; n < (1 << UqidW); n++) begin
      int u = next_uqid;
      next_uqid = (next_uqid + 1) % (1 << UqidW);
      if (!uqid_snoop.exists(u) && !uqid_pull.exists(u) && !inject_uqid.exists(u)) return u;
    end
    return -1;
  endfunction

  function automatic bit has_data(d2h_req_op_e op);
    return op == D2hRdCurr || op == D2hRdShared || op == D2hRdOwn;
  endfunction

  function automatic bit is_evict(d2h_req_op_e op);
    return op == D2hCleanEvict || op == D2hDirtyEvict;
  endfunction

  function automatic int head(longint line);
    return (line_q.exists(line) && line_q[line].size() > 0) ? line_q[line][0] : -1;
  endfunction

  // a granted request whose GO is not out yet keeps host CPU snoops away
  function automatic bit granting(longint line);
    int c = head(line);
    if (c < 0) return 1'b0;
    return jobs[c].granted && !jobs[c].go_sent && jobs[c].op != D2hRdCurr &&
           !is_evict(jobs[c].op);
  endfunction

  // the line is in flight from the device after its WritePull
  function automatic bit pulling(longint line);
    int c = head(line);
    if (c < 0) return 1'b0;
    return is_evict(jobs[c].op) && jobs[c].pull_sent && !jobs[c].data_seen;
  endfunction

  // the request a snoop to the line may wait on, -1 when none can own it
  function automatic int owner_candidate(longint line);
    if (!line_q.exists(line)) return -1;
    for (int i = 0; i < line_q[line].size(); i++) begin
      automatic int c = line_q[line][i];
      if (jobs[c].op != D2hRdCurr && !is_evict(jobs[c].op)) return c;
    end
    return -1;
  endfunction

  // a GO or half reaching the tracker that an unanswered snoop may wait on
  function automatic void budget_move(int cqid);
    longint line = jobs[cqid].line;
    line_msg_at[line] = cycle + 1;
    if (snp_trk.exists(line) && snp_trk[line] == cqid && cpu.exists(line) &&
        cpu[line].snp_sent && !cpu[line].rsp_seen)
      snp_budget_at[line] = cycle + 1;
  endfunction

  function automatic bit snoop_live(longint line);
    return cpu.exists(line) && cpu[line].need_snoop && cpu[line].snp_sent &&
           !(cpu[line].rsp_seen && (!cpu[line].want_data || cpu[line].data_seen));
  endfunction

  function automatic void grant(int cqid, mesi_e state, bit scripted);
    job_t j = jobs[cqid];
    int   lo;
    j.granted  = 1'b1;
    j.go_state = state;
    j.snap     = mem_get(j.line);
    if (j.op != D2hRdCurr) begin
      if (state == MesiE || state == MesiM) dir[j.line] = DirEm;
      else if (state == MesiS) dir[j.line] = DirS;
      else dir[j.line] = DirI;
      ref_dir_check(j.line, dir[j.line], cycle);
    end
    if (scripted) begin
      j.go_at      = Never;
      j.half_at[0] = Never;
      j.half_at[1] = Never;
    end else begin
      j.go_at      = cycle + rand_range(0, go_lat_max);
      j.half_at[0] = cycle + rand_range(0, data_lat_max);
      j.half_at[1] = cycle + rand_range(0, data_lat_max);
      lo = (j.half_at[0] < j.half_at[1]) ? 0 : 1;
      case (go_order)
        1: j.go_at = cycle;
        2: j.go_at = j.half_at[1-lo] + rand_range(0, 4);
        3: j.go_at = j.half_at[lo] + ((j.half_at[1-lo] - j.half_at[lo]) / 2);
        default: ;
      endcase
    end
    if (j.op == D2hRdCurr) j.go_sent = 1'b1;
    if (!has_data(j.op)) begin
      j.half_sent[0] = 1'b1;
      j.half_sent[1] = 1'b1;
    end
    jobs[cqid] = j;
  endfunction

  function automatic mesi_e pick_state(d2h_req_op_e op);
    if (op == D2hRdCurr) return MesiI;
    if ($urandom % 100 < go_i_pct) return MesiI;
    case (op)
      D2hRdShared: return MesiS;
      D2hRdOwn:    return ($urandom % 100 < go_m_pct) ? MesiM : MesiE;
      default:     return MesiE;
    endcase
  endfunction

  // ===========================================================================
  // Requests and evictions of one line
  // ===========================================================================

  // A device request is open from its arrival until the host has sent its GO
  // and every half it gets, and an eviction until the host sends its Cmp. A
  // message that arrives in the cycle of that last H2D message was sent
  // before the block could see it, so it still counts as overlapping.
  function automatic void overlap_error(int cqid, d2h_req_op_e op, longint line, int other);
    tb_error($sformatf("%s CQID %0d of line 0x%0h sent while %s CQID %0d (cycle %0d) is open",
                       op.name(), cqid, line, jobs[other].op.name(), other,
                       jobs[other].arrival));
  endfunction

  function automatic void overlap_check(int cqid, d2h_req_op_e op, longint line);
    if (is_evict(op)) begin
      foreach (req_open[c]) if (req_open[c] == line) overlap_error(cqid, op, line, c);
    end else begin
      foreach (evict_open[c]) if (evict_open[c] == line) overlap_error(cqid, op, line, c);
    end
  endfunction

  function automatic void overlap_retire();
    int done_q[$];
    foreach (req_open[c])
      if (!jobs.exists(c) || (jobs[c].granted && jobs[c].go_sent && jobs[c].half_sent[0] &&
                              jobs[c].half_sent[1]))
        done_q.push_back(c);
    foreach (done_q[i]) req_open.delete(done_q[i]);
  endfunction

  function automatic void finish_job(int cqid);
    longint line = jobs[cqid].line;
    void'(line_q[line].pop_front());
    if (line_q[line].size() == 0) line_q.delete(line);
    jobs.delete(cqid);
    jobs_done++;
  endfunction

  // ===========================================================================
  // Script interface
  // ===========================================================================

  function automatic void hold(longint line, bit on);
    held[line] = on;
  endfunction

  // opcode of the latest request of each CQID
  d2h_req_op_e last_op[int];

  // A script step for a request the host no longer serves would create an
  // empty job that never closes, so it is refused.
  function automatic bit script_job(int cqid, string step);
    if (jobs.exists(cqid)) return 1'b1;
    tb_error($sformatf("%s scripted for CQID %0d, which has no open request", step, cqid));
    return 1'b0;
  endfunction

  function automatic void script_grant(int cqid, mesi_e state);
    if (script_job(cqid, "grant")) grant(cqid, state, 1'b1);
  endfunction

  function automatic void script_go(int cqid);
    if (script_job(cqid, "GO")) jobs[cqid].go_at = cycle;
  endfunction

  // RdOwnNoData gets no half whatever its GO state, and its job closes with
  // the GO, so a half scripted for it is dropped.
  function automatic void script_half(int cqid, int half);
    if (last_op.exists(cqid) && !has_data(last_op[cqid])) return;
    if (script_job(cqid, "half")) jobs[cqid].half_at[half] = cycle;
  endfunction

  function automatic void script_pull(int cqid);
    if (script_job(cqid, "WritePull")) jobs[cqid].pull_at = cycle;
  endfunction

  function automatic void script_cmp(int cqid);
    if (script_job(cqid, "Cmp")) jobs[cqid].cmp_at = cycle;
  endfunction

  // moves a request to the head of its line, so the host answers it first
  function automatic void script_first(int cqid);
    longint line;
    if (!script_job(cqid, "reorder")) return;
    line = jobs[cqid].line;
    foreach (line_q[line][i])
      if (line_q[line][i] == cqid) begin
        line_q[line].delete(i);
        break;
      end
    line_q[line].push_front(cqid);
  endfunction

  function automatic void script_snoop(longint line, h2d_req_op_e op);
    cpu_t c;
    c.line       = line;
    c.kind       = CpuSnoop;
    c.need_snoop = 1'b1;
    c.snp_op     = op;
    c.snp_sent   = 1'b0;
    c.start      = cycle;
    c.rsp_seen   = 1'b0;
    c.want_data  = 1'b0;
    c.data_seen  = 1'b0;
    cpu[line]    = c;
  endfunction

  // host store of a whole new line, for a line the device does not hold
  function automatic void script_host_write(longint line);
    line_t w;
    for (int k = 0; k < LineW / 32; k++) w[32*k+:32] = $urandom;
    mem[line] = w;
    dir[line] = DirI;
    ref_host_write(line, -1, w, cycle);
  endfunction

  function automatic void bound_clear();
    bound_worst        = 0;
    bound_worst_line   = -1;
    bound_worst_accept = 0;
    fwd_worst          = 0;
    fwd_count          = 0;
    bound_count        = 0;
    bound_waited       = 0;
  endfunction

  function automatic bit cpu_idle(longint line);
    return !cpu.exists(line);
  endfunction

  function automatic int count_op(longint line, d2h_req_op_e op);
    longint key = line * 8 + longint'(op);
    return op_count.exists(key) ? op_count[key] : 0;
  endfunction

  function automatic bit quiet();
    return jobs.size() == 0 && cpu.size() == 0;
  endfunction

  function automatic void report_open();
    foreach (jobs[c])
      $display("open request: CQID %0d %s line 0x%0h, granted %0b, GO %0b, halves %0b%0b", c,
               jobs[c].op.name(), jobs[c].line, jobs[c].granted, jobs[c].go_sent,
               jobs[c].half_sent[1], jobs[c].half_sent[0]);
    foreach (cpu[line])
      $display("open host access: line 0x%0h, snoop sent %0b, response %0b, data %0b", line,
               cpu[line].snp_sent, cpu[line].rsp_seen, cpu[line].data_seen);
  endfunction

  // ===========================================================================
  // Host CPU
  // ===========================================================================

  function automatic void cpu_start(longint line, int kind);
    cpu_t c;
    int   d = dir_get(line);
    c.line       = line;
    c.kind       = kind;
    c.start      = cycle;
    c.snp_sent   = 1'b0;
    c.rsp_seen   = 1'b0;
    c.want_data  = 1'b0;
    c.data_seen  = 1'b0;
    c.need_snoop = 1'b0;
    if (kind == CpuWrite && d != DirI) begin
      c.need_snoop = 1'b1;
      c.snp_op     = SnpInv;
    end else if (kind == CpuRead && d == DirEm) begin
      c.need_snoop = 1'b1;
      c.snp_op     = ($urandom % 2) ? SnpData : SnpCur;
    end else if ($urandom % 100 < cpu_extra_snp_pct) begin
      c.need_snoop = 1'b1;
      c.snp_op     = h2d_req_op_e'($urandom % 3);
      if (kind == CpuWrite) c.snp_op = SnpInv;
    end
    cpu[line] = c;
  endfunction

  function automatic void cpu_finish(longint line);
    cpu_t  c = cpu[line];
    line_t v = mem_get(line);
    line_t w;
    longint mask;
    if (c.kind == CpuRead) begin
      if (ref_check(line, -1, v, c.start, cycle) != 0)
        tb_error($sformatf("host read of line 0x%0h found a wrong value", line));
    end else if (c.kind == CpuWrite) begin
      mask = {$urandom, $urandom};
      for (int k = 0; k < LineW / 32; k++) w[32*k+:32] = $urandom;
      for (int b = 0; b < LineBytes; b++) if (mask[b]) v[8*b+:8] = w[8*b+:8];
      mem[line] = v;
      dir[line] = DirI;
      ref_host_write(line, mask, w, cycle);
    end
    if (c.need_snoop) uqid_snoop.delete(c.uqid);
    cpu.delete(line);
    cpu_done++;
    progress();
  endfunction

  // ===========================================================================
  // Messages ahead of their credit
  // ===========================================================================

  // An armed message is driven from the middle of a cycle in which its credit
  // output pulses while the host holds no credit on that channel or lane, so
  // the block sees it one cycle before the pulse's credit may be used. The
  // index is that of h2d_cred, and the message is sent once.
  h2d_req_t  early_req;
  h2d_rsp_t  early_rsp;
  h2d_data_t early_data;
  bit        early_armed[4];
  longint    early_at[4];

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (early_armed[ChReq] && h2d_req_credit_i && h2d_cred[ChReq] == 0 && !h2d_req_valid_o) begin
        h2d_req_valid_o    <= 1'b1;
        h2d_req_o          <= early_req;
        early_armed[ChReq] = 1'b0;
        early_at[ChReq]    = cycle;
      end
      if (early_armed[ChRsp] && h2d_rsp_credit_i && h2d_cred[ChRsp] == 0 && !h2d_rsp_valid_o) begin
        h2d_rsp_valid_o    <= 1'b1;
        h2d_rsp_o          <= early_rsp;
        early_armed[ChRsp] = 1'b0;
        early_at[ChRsp]    = cycle;
      end
      for (int l = 0; l < NumDataLanes; l++) begin
        if (early_armed[ChLane+l] && h2d_data_credit_i[l] && h2d_cred[ChLane+l] == 0 &&
            !h2d_data_valid_o[l]) begin
          h2d_data_valid_o[l]   <= 1'b1;
          h2d_data_o[l]         <= early_data;
          early_armed[ChLane+l] = 1'b0;
          early_at[ChLane+l]    = cycle;
        end
      end
    end
  end

  // ===========================================================================
  // Cycle
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2h_req_credit_o  <= 1'b0;
      d2h_rsp_credit_o  <= 1'b0;
      d2h_data_credit_o <= 1'b0;
      h2d_req_valid_o   <= 1'b0;
      h2d_rsp_valid_o   <= 1'b0;
      h2d_data_valid_o  <= '0;
      h2d_req_o         <= '0;
      h2d_rsp_o         <= '0;
      h2d_data_o        <= '0;
      jobs.delete();
      line_q.delete();
      cpu.delete();
      uqid_snoop.delete();
      uqid_pull.delete();
      req_open.delete();
      evict_open.delete();
      dir.delete();
      last_op.delete();
      snp_trk.delete();
      for (int c = 0; c < 3; c++) begin
        d2h_given[c]   = 0;
        d2h_pending[c] = d2h_init_credits;
      end
      for (int c = 0; c < 4; c++) h2d_cred[c] = 0;
      up_cycles = 0;
    end else begin
      h2d_req_valid_o  <= 1'b0;
      h2d_rsp_valid_o  <= 1'b0;
      h2d_data_valid_o <= '0;
      up_cycles++;

      // H2D credits from the block
      if (h2d_req_credit_i) h2d_cred[ChReq]++;
      if (h2d_rsp_credit_i) h2d_cred[ChRsp]++;
      for (int l = 0; l < NumDataLanes; l++) if (h2d_data_credit_i[l]) h2d_cred[ChLane+l]++;
      for (int c = 0; c < 4; c++)
        if (h2d_cred[c] > H2dDepth[c])
          tb_error($sformatf("block returned %0d credits on H2D channel %0d, depth %0d",
                             h2d_cred[c], c, H2dDepth[c]));

      if (trace) begin
        if (d2h_req_valid_i)
          $display("[%0d] D2H Req %s cqid %0d line 0x%0h", cycle, d2h_req_i.opcode.name(),
                   d2h_req_i.cqid, d2h_req_i.addr);
        if (d2h_rsp_valid_i)
          $display("[%0d] D2H Rsp %s uqid %0d", cycle, d2h_rsp_i.opcode.name(), d2h_rsp_i.uqid);
        if (d2h_data_valid_i)
          $display("[%0d] D2H Data uqid %0d be 0x%0h", cycle, d2h_data_i.uqid, d2h_data_i.be);
        if (h2d_req_valid_o)
          $display("[%0d] H2D Req %s uqid %0d line 0x%0h", cycle - 1, h2d_req_o.opcode.name(),
                   h2d_req_o.uqid, h2d_req_o.addr);
        if (h2d_rsp_valid_o)
          $display("[%0d] H2D Rsp %s %s cqid %0d uqid %0d", cycle - 1, h2d_rsp_o.opcode.name(),
                   h2d_rsp_o.state.name(), h2d_rsp_o.cqid, h2d_rsp_o.uqid);
        for (int l = 0; l < NumDataLanes; l++)
          if (h2d_data_valid_o[l])
            $display("[%0d] H2D Data lane %0d cqid %0d half %0d", cycle - 1, l,
                     h2d_data_o[l].cqid, h2d_data_o[l].half);
      end

      // D2H Request
      if (d2h_req_valid_i) begin
        job_t j;
        automatic int   cqid = int'(d2h_req_i.cqid);
        automatic longint line = longint'(d2h_req_i.addr);
        if (d2h_given[ChReq] == 0) tb_error("D2H Request sent without a credit");
        else d2h_given[ChReq]--;
        d2h_pending[ChReq]++;
        ref_d2h_req(cqid, int'(d2h_req_i.opcode), line, cycle);
        last_op[cqid] = d2h_req_i.opcode;
        op_count[line * 8 + longint'(d2h_req_i.opcode)] =
          count_op(line, d2h_req_i.opcode) + 1;
        if (jobs.exists(cqid)) begin
          tb_error($sformatf("CQID %0d reused while the host still serves it", cqid));
        end else begin
          j.cqid      = cqid;
          j.granted   = 1'b0;
          j.go_state  = MesiI;
          j.snap      = '0;
          j.go_sent   = 1'b0;
          j.half_sent = '{1'b0, 1'b0};
          j.half_at   = '{Never, Never};
          j.pull_sent = 1'b0;
          j.pull_uqid = 0;
          j.data_seen = 1'b0;
          j.op       = d2h_req_i.opcode;
          j.line     = line;
          j.arrival  = cycle;
          j.grant_at = cycle + rand_range(grant_lat_min, grant_lat_max);
          j.pull_at  = Never;
          j.cmp_at   = Never;
          j.go_at    = Never;
          if (is_evict(j.op)) begin
            evict_line_last = line;
            evict_cqid_last = cqid;
            if (cqid < VicCqidBase || cqid >= VicCqidBase + NumVictims)
              tb_error($sformatf("eviction with CQID %0d outside the victim range", cqid));
          end else if (cqid >= NumTrk) begin
            tb_error($sformatf("read request with CQID %0d outside the tracker range", cqid));
          end
          overlap_check(cqid, j.op, line);
          if (is_evict(j.op)) evict_open[cqid] = line;
          else req_open[cqid] = line;
          jobs[cqid] = j;
          line_q[line].push_back(cqid);
          foreach (snp_trk[l]) if (snp_trk[l] == cqid) snp_trk[l] = -1;
        end
        progress();
      end

      // D2H Response
      if (d2h_rsp_valid_i) begin
        automatic int u = int'(d2h_rsp_i.uqid);
        if (d2h_given[ChRsp] == 0) tb_error("D2H Response sent without a credit");
        else d2h_given[ChRsp]--;
        d2h_pending[ChRsp]++;
        if (inject_uqid.exists(u)) begin
          inject_uqid[u]++;
          inject_rsp[u] = int'(d2h_rsp_i.opcode);
        end else if (!uqid_snoop.exists(u)) begin
          tb_error($sformatf("D2H Response with UQID %0d that names no snoop", u));
        end else begin
          automatic longint line = uqid_snoop[u];
          automatic cpu_t c = cpu[line];
          if (c.rsp_seen) tb_error($sformatf("second response to snoop UQID %0d", u));
          c.rsp_seen  = 1'b1;
          c.want_data = ref_snoop_rsp(u, int'(d2h_rsp_i.opcode), cycle) != 0;
          rsp_last[line] = int'(d2h_rsp_i.opcode);
          rsp_count++;
          snp_rsp_at[line] = cycle;
          if (cycle - snp_budget_at[line] > bound_worst) begin
            bound_worst      = cycle - snp_budget_at[line];
            bound_worst_line = line;
          end
          if (cycle - snp_accept_at[line] > bound_worst_accept)
            bound_worst_accept = cycle - snp_accept_at[line];
          if (snp_budget_at[line] > snp_accept_at[line]) bound_waited++;
          bound_count++;
          snp_trk.delete(line);
          if (cycle - c.sent_at > snp_rsp_worst) snp_rsp_worst = cycle - c.sent_at;
          if (d2h_rsp_i.opcode inside {RspSHitSE, RspSFwdM}) dir[line] = DirS;
          else if (c.snp_op != SnpCur || d2h_rsp_i.opcode == RspIHitI) dir[line] = DirI;
          ref_dir_check(line, dir_get(line), cycle);
          cpu[line] = c;
        end
        progress();
      end

      // D2H Data: snoop data or pull data
      if (d2h_data_valid_i) begin
        automatic int u = int'(d2h_data_i.uqid);
        automatic longint be = longint'(d2h_data_i.be);
        if (d2h_given[ChData] == 0) tb_error("D2H Data sent without a credit");
        else d2h_given[ChData]--;
        d2h_pending[ChData]++;
        if (inject_uqid.exists(u)) begin
          inject_uqid[u]++;
        end else if (uqid_snoop.exists(u)) begin
          automatic longint line = uqid_snoop[u];
          automatic cpu_t c = cpu[line];
          automatic line_t v = mem_get(line);
          ref_snoop_data(u, be, d2h_data_i.data, cycle);
          if (c.data_seen) tb_error($sformatf("second data for snoop UQID %0d", u));
          c.data_seen = 1'b1;
          if (cycle - c.sent_at > snp_data_worst) snp_data_worst = cycle - c.sent_at;
          snp_data_at[line] = cycle;
          snp_fwd_data[line] = d2h_data_i.data;
          if (c.rsp_seen && cycle - snp_rsp_at[line] > fwd_worst)
            fwd_worst = cycle - snp_rsp_at[line];
          fwd_count++;
          for (int b = 0; b < LineBytes; b++)
            if (d2h_data_i.be[b]) v[8*b+:8] = d2h_data_i.data[8*b+:8];
          mem[line] = v;
          cpu[line] = c;
        end else if (uqid_pull.exists(u)) begin
          automatic int cqid = uqid_pull[u];
          automatic job_t j = jobs[cqid];
          automatic line_t v = mem_get(j.line);
          ref_evict_data(cqid, be, d2h_data_i.data, cycle);
          if (j.data_seen) tb_error($sformatf("second pull data for CQID %0d", cqid));
          if (be == 0) evict_be_zero++;
          for (int b = 0; b < LineBytes; b++)
            if (d2h_data_i.be[b]) v[8*b+:8] = d2h_data_i.data[8*b+:8];
          mem[j.line] = v;
          j.data_seen = 1'b1;
          if (!hold_cmp) j.cmp_at = cycle + rand_range(1, cmp_lat_max);
          jobs[cqid] = j;
          uqid_pull.delete(u);
        end else begin
          tb_error($sformatf("D2H Data with UQID %0d that names no snoop or pull", u));
        end
        progress();
      end

      // host CPU: finish, then start
      begin
        automatic longint ready_q[$];
        foreach (cpu[line]) begin
          automatic cpu_t c = cpu[line];
          if ((!c.need_snoop || (c.snp_sent && c.rsp_seen && (!c.want_data || c.data_seen))) &&
              !pulling(line))
            ready_q.push_back(line);
        end
        foreach (ready_q[i]) cpu_finish(ready_q[i]);
      end
      if (cpu_pct > 0 && cpu.size() < cpu_max && ($urandom % 100 < cpu_pct) &&
          cpu_pool.size() > 0) begin
        automatic longint line = cpu_pool[$urandom % cpu_pool.size()];
        if (!cpu.exists(line) && !granting(line))
          cpu_start(line, ($urandom % 100 < cpu_write_pct) ? CpuWrite : CpuRead);
      end

      // grants and write pulls at each line head
      foreach (line_q[line]) begin
        automatic int c = line_q[line][0];
        automatic bit on_hold = held.exists(line) && held[line];
        if (is_evict(jobs[c].op)) begin
          if (!on_hold && !hold_pull && jobs[c].pull_at == Never &&
              cycle >= jobs[c].grant_at)
            jobs[c].pull_at = cycle + rand_range(0, pull_lat_max);
        end else if (!jobs[c].granted && !on_hold && cycle >= jobs[c].grant_at &&
                     !cpu.exists(line)) begin
          grant(c, pick_state(jobs[c].op), 1'b0);
        end
      end

      // H2D Request: one snoop
      if (inject_req_q.size() > 0 && (inject_force || h2d_cred[ChReq] > 0)) begin
        h2d_req_valid_o <= 1'b1;
        h2d_req_o       <= inject_req_q.pop_front();
        if (!inject_force) h2d_cred[ChReq]--;
        progress();
      end else if (h2d_cred[ChReq] > 0) begin
        foreach (cpu[line]) begin
          if (cpu[line].need_snoop && !cpu[line].snp_sent) begin
            automatic cpu_t c = cpu[line];
            c.uqid     = alloc_uqid();
            if (c.uqid < 0) break;
            c.snp_sent = 1'b1;
            c.sent_at  = cycle;
            uqid_snoop[c.uqid] = line;
            cpu[line] = c;
            h2d_req_valid_o <= 1'b1;
            h2d_req_o.opcode <= c.snp_op;
            h2d_req_o.uqid   <= uqid_t'(c.uqid);
            h2d_req_o.addr   <= line_addr_t'(line);
            h2d_cred[ChReq]--;
            snp_sent_count++;
            snp_accept_at[line] = cycle + 1;
            snp_budget_at[line] = cycle + 1;
            snp_trk[line]       = owner_candidate(line);
            ref_snoop(c.uqid, int'(c.snp_op), line, cycle);
            ref_dir_check(line, dir_get(line), cycle);
            break;
          end
        end
      end

      // H2D Response: one GO, WritePull or Cmp
      if (h2d_cred[ChRsp] > 0 || (inject_force && inject_rsp_q.size() > 0)) begin
        automatic bit sent = 1'b0;
        automatic bit forced = inject_force && inject_rsp_q.size() > 0;
        automatic int finished = -1;
        if (inject_rsp_q.size() > 0) begin
          h2d_rsp_o <= inject_rsp_q.pop_front();
          sent = 1'b1;
        end
        foreach (line_q[line]) begin
          automatic int c = line_q[line][0];
          automatic job_t j = jobs[c];
          if (sent) break;
          if (held.exists(line) && held[line] && j.go_at == Never && j.pull_at == Never &&
              j.cmp_at == Never) continue;
          if (j.granted && !j.go_sent && j.go_at <= cycle) begin
            h2d_rsp_o.opcode <= H2dGo;
            h2d_rsp_o.state  <= j.go_state;
            h2d_rsp_o.cqid   <= cqid_t'(c);
            h2d_rsp_o.uqid   <= '0;
            ref_go(c, int'(j.go_state), dir_get(line), cycle);
            j.go_sent = 1'b1;
            budget_move(c);
            sent = 1'b1;
          end else if (is_evict(j.op) && !j.pull_sent && j.pull_at <= cycle &&
                       !snoop_live(line)) begin
            automatic int u = alloc_uqid();
            if (u >= 0) begin
              j.pull_uqid = u;
              uqid_pull[u] = c;
              h2d_rsp_o.opcode <= H2dWritePull;
              h2d_rsp_o.state  <= MesiI;
              h2d_rsp_o.cqid   <= cqid_t'(c);
              h2d_rsp_o.uqid   <= uqid_t'(u);
              ref_writepull(c, cycle);
              dir[line] = DirI;
              j.pull_sent = 1'b1;
              sent = 1'b1;
            end
          end else if (is_evict(j.op) && j.data_seen && j.cmp_at <= cycle) begin
            h2d_rsp_o.opcode <= H2dCmp;
            h2d_rsp_o.state  <= MesiI;
            h2d_rsp_o.cqid   <= cqid_t'(c);
            h2d_rsp_o.uqid   <= uqid_t'(j.pull_uqid);
            ref_cmp(c, cycle);
            evict_open.delete(c);
            sent = 1'b1;
            finished = c;
          end
          jobs[c] = j;
        end
        if (finished >= 0) finish_job(finished);
        if (sent) begin
          h2d_rsp_valid_o <= 1'b1;
          if (!forced) h2d_cred[ChRsp]--;
          progress();
        end
      end

      // H2D Data: up to one half per lane
      begin
        automatic int lane_first = $urandom % NumDataLanes;
        automatic bit lane_used[NumDataLanes];
        for (int l = 0; l < NumDataLanes; l++) lane_used[l] = 1'b0;
        if (inject_data_q.size() > 0 &&
            (inject_force || h2d_cred[ChLane+inject_lane] > 0)) begin
          h2d_data_valid_o[inject_lane] <= 1'b1;
          h2d_data_o[inject_lane]       <= inject_data_q.pop_front();
          if (!inject_force) h2d_cred[ChLane+inject_lane]--;
          lane_used[inject_lane] = 1'b1;
        end
        foreach (line_q[line]) begin
          automatic int c = line_q[line][0];
          automatic job_t j = jobs[c];
          for (int h = 0; h < 2; h++) begin
            automatic int lane = -1;
            if (!j.granted || j.half_sent[h] || j.half_at[h] > cycle) continue;
            for (int k = 0; k < NumDataLanes; k++) begin
              automatic int l = (lane_first + k) % NumDataLanes;
              if (lane < 0 && !lane_used[l] && h2d_cred[ChLane+l] > 0) lane = l;
            end
            if (lane < 0) continue;
            lane_used[lane] = 1'b1;
            h2d_cred[ChLane+lane]--;
            h2d_data_valid_o[lane]     <= 1'b1;
            h2d_data_o[lane].cqid      <= cqid_t'(c);
            h2d_data_o[lane].half      <= h[0];
            h2d_data_o[lane].data      <= j.snap[HalfW*h+:HalfW];
            j.half_sent[h] = 1'b1;
            budget_move(c);
            progress();
          end
          jobs[c] = j;
        end
      end

      overlap_retire();

      // retire finished reads
      begin
        automatic int done_q[$];
        foreach (line_q[line]) begin
          automatic int c = line_q[line][0];
          if (!is_evict(jobs[c].op) && jobs[c].granted && jobs[c].go_sent &&
              jobs[c].half_sent[0] && jobs[c].half_sent[1])
            done_q.push_back(c);
        end
        foreach (done_q[i]) begin
          ref_req_done(done_q[i], cycle);
          finish_job(done_q[i]);
        end
      end

      // D2H credits back to the block
      d2h_req_credit_o  <= 1'b0;
      d2h_rsp_credit_o  <= 1'b0;
      d2h_data_credit_o <= 1'b0;
      for (int c = 0; c < 3; c++) begin
        if (d2h_pending[c] > 0 && cycle >= d2h_hold_until[c] && up_cycles >= 3 &&
            ($urandom % 100 < d2h_ret_pct)) begin
          d2h_pending[c]--;
          d2h_given[c]++;
          case (c)
            ChReq:   d2h_req_credit_o  <= 1'b1;
            ChRsp:   d2h_rsp_credit_o  <= 1'b1;
            default: d2h_data_credit_o <= 1'b1;
          endcase
        end
      end
    end
  end

endmodule

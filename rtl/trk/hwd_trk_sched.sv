// =============================================================================
// hwd_trk_sched.sv : tracker picks for D2H, ops and resend
// =============================================================================

module hwd_trk_sched
  import hwd_pkg::*;
  import hwd_trk_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // tracker table
  // verilator lint_off UNUSEDSIGNAL
  // The whole table is offered, and only the fields needed for the picks are read.
  input  trk_ctl_t    [TrkPerBank-1:0]        ctl_i,
  input  trk_rec_t    [TrkPerBank-1:0]        rec_i,
  // verilator lint_on UNUSEDSIGNAL

  // free entry
  output logic                                free_valid_o,
  output trk_idx_t                            free_idx_o,
  input  logic                                alloc_valid_i,

  // D2H Request
  output logic                                d2h_req_valid_o,
  input  logic                                d2h_req_ready_i,
  output d2h_req_t                            d2h_req_o,
  output logic                                issue_fire_o,
  output trk_idx_t                            issue_idx_o,

  // tracker ops
  output logic                                op_valid_o,
  input  logic                                op_ready_i,
  output trk_op_t                             op_o,

  // write line resend
  output logic        [  NumPorts-1:0]        resend_valid_o,
  output resend_req_t                         resend_o,
  input  logic        [  NumPorts-1:0]        resend_ready_i,
  input  logic                                commit_loaded_i,
  input  commit_idx_t                         commit_loaded_idx_i,
  input  logic                                retire_valid_i,
  input  trk_idx_t                            retire_idx_i
);

  `include "hwd_assert.svh"

  localparam int unsigned BankSelW = CqidW - TrkIdxW;
  localparam int unsigned LineCntW = $clog2(CommitDepth + 1);

  // commit lines that trackers without a parked snoop may hold
  localparam int unsigned PlainLines = CommitDepth / 4;

  // Offers owed to a displaced completion: the 9 that the arbiter's losses
  // can take from it (3 snoops, 2 tag writes and 4 fill stalls) and the one
  // that is granted. While the snoop queue holds more than 8 snoops it cannot
  // be granted, and the count caps the grants its offers hand to queued
  // snoops ahead of urgent completions.
  localparam int unsigned RedoTurns = 10;
  localparam int unsigned TurnW     = $clog2(RedoTurns + 1);

  // ===========================================================================
  // Candidate vectors
  // ===========================================================================

  logic        slot_valid_q;
  d2h_req_t    slot_q;
  trk_idx_t    slot_idx_q;
  logic        op_valid;
  trk_op_t     op;

  logic [TrkPerBank-1:0] free_vec;
  logic [TrkPerBank-1:0] ready_vec;
  logic [TrkPerBank-1:0] done_vec;
  logic [TrkPerBank-1:0] urgent_vec;
  logic [TrkPerBank-1:0] replay_vec;
  logic [TrkPerBank-1:0] commit_vec;
  logic [TrkPerBank-1:0] host_wait;
  logic [TrkPerBank-1:0] arrived;
  logic [TrkPerBank-1:0] aged;
  logic [TrkPerBank-1:0] offered;
  logic                  load_hold;

  // commit buffer lines, taken and freed in any order
  logic        [CommitDepth-1:0] cb_busy_q;
  logic        [CommitDepth-1:0] cb_loaded_q;
  trk_idx_t    [CommitDepth-1:0] cb_trk_q;
  logic        [ TrkPerBank-1:0] trk_held_q;
  commit_idx_t [ TrkPerBank-1:0] trk_line_q;
  logic        [ TrkPerBank-1:0] trk_loaded;

  // A line counts as loaded from the cycle of its load pulse.
  for (genvar i = 0; i < TrkPerBank; i++) begin : g_offered
    assign offered[i] = op_valid && (op.idx == trk_idx_t'(i));
  end

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_trk_line
    assign trk_loaded[i] = trk_held_q[i] &&
                           (cb_loaded_q[trk_line_q[i]] ||
                            (commit_loaded_i && (commit_loaded_idx_i == trk_line_q[i])));
  end

  always_comb begin
    for (int i = 0; i < TrkPerBank; i++) begin
      logic end_done;
      logic write_done;
      logic early_line;

      // every GO and half the tracker waits for has arrived, or its replay
      // found the line owned
      arrived[i] = (ctl_i[i].state == TrkCommit) ||
                   ((ctl_i[i].state == TrkIssued) && ctl_i[i].got_go &&
                    ((trk_halves_expected(rec_i[i].opcode) & ~ctl_i[i].seen) == 2'b00));
      aged[i]    = arrived[i] && ctl_i[i].parked;

      // A write with a parked snoop asks for its line before its halves are
      // written, so that the fill write runs alongside the resend.
      early_line = (ctl_i[i].state == TrkIssued) && rec_i[i].write && ctl_i[i].parked &&
                   !ctl_i[i].go_err && arrived[i];

      // Reads, and writes that ended with an error GO, complete from
      // TrkIssued once every half the opcode carries is in.
      end_done = (ctl_i[i].state == TrkIssued) && (!rec_i[i].write || ctl_i[i].go_err) &&
                 (ctl_i[i].got_go || (rec_i[i].opcode == D2hRdCurr)) &&
                 trk_halves_done(ctl_i[i].rcv, ctl_i[i].wr, rec_i[i].has_way,
                                 rec_i[i].opcode);
      write_done = (ctl_i[i].state == TrkCommit) && trk_loaded[i];

      free_vec[i]   = (ctl_i[i].state == TrkFree);
      ready_vec[i]  = (ctl_i[i].state == TrkReady) &&
                      !(slot_valid_q && (slot_idx_q == trk_idx_t'(i)));
      done_vec[i]   = (end_done || write_done) && !offered[i];
      urgent_vec[i] = done_vec[i] && ctl_i[i].parked;
      replay_vec[i] = (ctl_i[i].state == TrkReplay) && !offered[i] &&
                      !(rec_i[i].write && load_hold);
      commit_vec[i] = ((ctl_i[i].state == TrkCommit) || early_line) && !trk_held_q[i];
    end
  end

  // ===========================================================================
  // Write replay spacing
  // ===========================================================================

  // A write replay that finds its line in E or M loads the line into the
  // host half array ahead of the H2D Data lanes. Such replays are held back
  // while host halves wait to be written, while one is offered and for two
  // cycles after one is granted, so a load seldom meets a host half and
  // never delays one by more than a cycle.
  // The hold looks at the offered replay rather than its grant, so that
  // op_ready_i, which arrives late from the bank arbiter, never reaches the
  // pick. A replay is loaded only when the register is empty or granted, and
  // an offered write replay is then the granted one, so the picks are the
  // same. A displacement loads only an urgent completion.
  localparam int unsigned HostHoldCycles = 16;
  localparam int unsigned HostHoldW      = $clog2(HostHoldCycles + 1);

  logic                  write_replay_fire;
  logic                  write_replay_offered;
  logic [1:0]            load_gap_q;
  logic [TrkPerBank-1:0] host_open;
  logic [TrkPerBank-1:0] write_replay_ready;
  logic                  host_hold_out;
  logic [HostHoldW-1:0]  host_hold_q;

  // An unbroken stream of host halves would hold write replays for good, so
  // the host hold runs out after HostHoldCycles cycles of waiting. host_wait
  // counts only the halves that still hold replays.
  for (genvar i = 0; i < TrkPerBank; i++) begin : g_host_wait
    assign host_open[i]          = rec_i[i].write && ((ctl_i[i].seen & ~ctl_i[i].wr) != 2'b00);
    assign host_wait[i]          = host_open[i] && !host_hold_out;
    assign write_replay_ready[i] = (ctl_i[i].state == TrkReplay) && rec_i[i].write && !offered[i];
  end

  assign write_replay_offered = op_valid && (op.kind == TrkOpReplay) && op.write;
  assign write_replay_fire    = write_replay_offered && op_ready_i;
  assign load_hold            = (|host_wait) || (load_gap_q != '0) || write_replay_offered;
  assign host_hold_out        = (host_hold_q == HostHoldW'(HostHoldCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_gap_q <= '0;
    end else if (write_replay_fire) begin
      load_gap_q <= 2'd2;
    end else if (load_gap_q != '0) begin
      load_gap_q <= load_gap_q - 1'b1;
    end
  end

  // held cycles of a waiting write replay, restarted by an offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_hold_q <= '0;
    end else if (write_replay_offered || !(|write_replay_ready)) begin
      host_hold_q <= '0;
    end else if (((|host_open) || (load_gap_q != '0)) && !host_hold_out) begin
      host_hold_q <= host_hold_q + 1'b1;
    end
  end

  // longest run of a waiting write replay left out of the pick
  logic                 write_replay_left_out;
  logic [HostHoldW-1:0] left_out_run_q;

  assign write_replay_left_out = !write_replay_offered && |(write_replay_ready & ~replay_vec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_out_run_q <= '0;
    end else if (!write_replay_left_out) begin
      left_out_run_q <= '0;
    end else if (left_out_run_q != '1) begin
      left_out_run_q <= left_out_run_q + 1'b1;
    end
  end

  `HWD_ASSERT(a_sched_write_replay_hold_bound,
              write_replay_left_out |-> left_out_run_q < HostHoldW'(HostHoldCycles),
              clk_i, rst_ni)
  `HWD_COVER(c_sched_write_replay_hold_out, host_hold_out && (|host_open) &&
             (|(replay_vec & write_replay_ready)),
             clk_i, rst_ni)

  // ===========================================================================
  // Free entry
  // ===========================================================================

  logic                  free_valid_q;
  trk_idx_t              free_idx_q;
  logic                  first_valid;
  trk_idx_t              first_idx;
  logic                  second_valid;
  trk_idx_t              second_idx;
  logic [TrkPerBank-1:0] free_rest;

  // The offered entry is masked out so that an allocation in this cycle can
  // be followed without waiting for the table update.
  assign free_rest = free_vec & ~({{(TrkPerBank - 1) {1'b0}}, free_valid_q} << free_idx_q);

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_free_first (
    .req_i   (free_vec),
    .valid_o (first_valid),
    .idx_o   (first_idx)
  );

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_free_second (
    .req_i   (free_rest),
    .valid_o (second_valid),
    .idx_o   (second_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= '0;
    end else if (alloc_valid_i) begin
      free_valid_q <= second_valid;
      free_idx_q   <= second_idx;
    end else begin
      free_valid_q <= first_valid;
      free_idx_q   <= first_idx;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;

  // ===========================================================================
  // D2H Request issue
  // ===========================================================================

  logic                  issue_pick_valid;
  trk_idx_t              issue_pick_idx;
  trk_idx_t              issue_ptr_q;
  logic                  slot_load;

  hwd_trk_rr #(
    .Width (TrkPerBank)
  ) u_issue_rr (
    .req_i   (ready_vec),
    .start_i (issue_ptr_q),
    .valid_o (issue_pick_valid),
    .idx_o   (issue_pick_idx)
  );

  assign issue_fire_o = slot_valid_q && d2h_req_ready_i;
  assign issue_idx_o  = slot_idx_q;
  assign slot_load    = !slot_valid_q || d2h_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
      slot_idx_q   <= '0;
      issue_ptr_q  <= '0;
    end else if (slot_load) begin
      slot_valid_q <= issue_pick_valid;
      if (issue_pick_valid) begin
        slot_q.opcode <= rec_i[issue_pick_idx].opcode;
        slot_q.cqid   <= {BankSelW'(BankId), issue_pick_idx};
        slot_q.addr   <= rec_i[issue_pick_idx].addr;
        slot_idx_q    <= issue_pick_idx;
        issue_ptr_q   <= issue_pick_idx + 1'b1;
      end
    end
  end

  assign d2h_req_valid_o = slot_valid_q;
  assign d2h_req_o       = slot_q;

  // ===========================================================================
  // Tracker age
  // ===========================================================================

  // Row i holds the trackers whose age started before that of tracker i. It
  // is reloaded in every cycle in which tracker i has no age, and a column is
  // cleared while its tracker has none. The age waits for the park as well as
  // the data, so that a snoop parked on data that came in long ago cannot
  // pass a budget that started before its acceptance.
  logic [TrkPerBank-1:0]                 older_q [TrkPerBank];
  logic [TrkPerBank-1:0][TrkPerBank-1:0] precede;

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[i] <= '0;
      end else if (aged[i]) begin
        older_q[i] <= older_q[i] & aged;
      end else begin
        older_q[i] <= aged;
      end
    end

    // tracker j goes ahead of tracker i, the lower index on a tie
    for (genvar j = 0; j < TrkPerBank; j++) begin : g_pair
      if (j == i) begin : g_self
        assign precede[i][j] = 1'b0;
      end else begin : g_other
        assign precede[i][j] = older_q[i][j] || (!older_q[j][i] && (j < i));
      end
    end
  end

  function automatic logic [TrkPerBank-1:0] oldest(
      logic [TrkPerBank-1:0] cand, logic [TrkPerBank-1:0][TrkPerBank-1:0] ahead);
    logic [TrkPerBank-1:0] first;
    for (int i = 0; i < TrkPerBank; i++) begin
      first[i] = cand[i] && !(|(cand & ahead[i]));
    end
    return first;
  endfunction

  // ===========================================================================
  // Tracker ops
  // ===========================================================================

  logic [TrkPerBank-1:0] op_class;
  logic [TrkPerBank-1:0] urgent_first;
  logic                  urgent_pending;
  logic                  urgent_pick_valid;
  trk_idx_t              urgent_pick_idx;
  logic                  rr_pick_valid;
  trk_idx_t              rr_pick_idx;
  logic                  op_pick_valid;
  trk_idx_t              op_pick_idx;
  logic                  op_pick_urgent;
  logic                  op_pick_replay;
  trk_op_t               op_pick;
  logic                  op_raise;
  logic                  op_displace;
  trk_idx_t              op_ptr_q;

  // op stage, loaded in every cycle and never enabled by the grant
  logic                  held_valid_q;
  trk_op_t               held_q;
  logic                  next_valid_q;
  trk_op_t               next_q;
  logic                  taken_q;

  // displaced completion, first pick until its grant or its last turn
  logic                  redo_valid_q;
  trk_idx_t              redo_idx_q;
  logic [TurnW-1:0]      redo_turns_q;
  logic                  redo_pick;

  assign op_valid = taken_q ? next_valid_q : held_valid_q;
  assign op       = taken_q ? next_q : held_q;

  assign urgent_pending = |urgent_vec;
  assign redo_pick      = redo_valid_q && done_vec[redo_idx_q];

  // A snoop that parks on the tracker of an offered completion raises it in
  // place. Otherwise an urgent completion of another tracker takes the place
  // of an offered op that is neither urgent nor granted, and the displaced op
  // is picked again later from its tracker, whose state the stage never
  // changes. The pick skips the offered tracker, so the two never coincide.
  assign op_raise    = op_valid && (op.kind == TrkOpComplete) && ctl_i[op.idx].parked;
  assign op_displace = op_valid && !op.urgent && !op_raise && urgent_pending;

  // completions, then replays, round robin
  assign op_class = (|done_vec) ? done_vec : replay_vec;

  hwd_trk_rr #(
    .Width (TrkPerBank)
  ) u_op_rr (
    .req_i   (op_class),
    .start_i (op_ptr_q),
    .valid_o (rr_pick_valid),
    .idx_o   (rr_pick_idx)
  );

  // urgent completions, oldest first
  assign urgent_first = oldest(urgent_vec, precede);

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_op_oldest (
    .req_i   (urgent_first),
    .valid_o (urgent_pick_valid),
    .idx_o   (urgent_pick_idx)
  );

  // A displacement always loads an urgent completion. Otherwise a displaced
  // completion goes first.
  always_comb begin
    op_pick_valid  = rr_pick_valid;
    op_pick_idx    = rr_pick_idx;
    op_pick_urgent = 1'b0;
    op_pick_replay = !(|done_vec);
    if (op_displace || (urgent_pending && !redo_pick)) begin
      op_pick_valid  = urgent_pick_valid;
      op_pick_idx    = urgent_pick_idx;
      op_pick_urgent = 1'b1;
      op_pick_replay = 1'b0;
    end else if (redo_pick) begin
      op_pick_valid  = 1'b1;
      op_pick_idx    = redo_idx_q;
      op_pick_urgent = ctl_i[redo_idx_q].parked;
      op_pick_replay = 1'b0;
    end
  end

  always_comb begin
    op_pick              = '0;
    op_pick.kind         = op_pick_replay ? TrkOpReplay : TrkOpComplete;
    op_pick.urgent       = op_pick_urgent;
    op_pick.idx          = op_pick_idx;
    op_pick.opcode       = rec_i[op_pick_idx].opcode;
    op_pick.go_state     = ctl_i[op_pick_idx].go_state;
    op_pick.go_err       = ctl_i[op_pick_idx].go_err;
    op_pick.addr         = rec_i[op_pick_idx].addr;
    op_pick.has_way      = rec_i[op_pick_idx].has_way;
    op_pick.way          = rec_i[op_pick_idx].way;
    op_pick.write        = rec_i[op_pick_idx].write;
    op_pick.full         = rec_i[op_pick_idx].full;
    op_pick.owned_replay = ctl_i[op_pick_idx].owned_replay;
    op_pick.port         = rec_i[op_pick_idx].port;
    op_pick.buf_idx      = rec_i[op_pick_idx].buf_idx;
    op_pick.commit_idx   = trk_line_q[op_pick_idx];
  end

  // The held register keeps the offered op unless it is empty or displaced,
  // the next register always takes the pick, and the registered grant
  // selects between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q       <= '0;
      next_valid_q <= 1'b0;
      next_q       <= '0;
      taken_q      <= 1'b0;
      op_ptr_q     <= '0;
    end else begin
      taken_q      <= op_valid && op_ready_i;
      next_valid_q <= op_pick_valid;
      next_q       <= op_pick;
      if (!op_valid || op_displace) begin
        held_valid_q <= op_pick_valid;
        held_q       <= op_pick;
      end else begin
        held_valid_q <= 1'b1;
        held_q       <= op;
        if (op_raise) begin
          held_q.urgent <= 1'b1;
        end
      end
      if (op_valid) begin
        op_ptr_q <= op.idx + 1'b1;
      end
    end
  end

  // The first displacement of a completion gives it RedoTurns turns, and each
  // further one uses a turn. The turns end with the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redo_valid_q <= 1'b0;
      redo_idx_q   <= '0;
      redo_turns_q <= '0;
    end else if (op_displace && (op.kind == TrkOpComplete)) begin
      if (redo_valid_q && (redo_idx_q == op.idx)) begin
        redo_valid_q <= (redo_turns_q != TurnW'(1));
        redo_turns_q <= redo_turns_q - 1'b1;
      end else begin
        redo_valid_q <= 1'b1;
        redo_idx_q   <= op.idx;
        redo_turns_q <= TurnW'(RedoTurns);
      end
    end else if (redo_valid_q && !done_vec[redo_idx_q] && !offered[redo_idx_q]) begin
      redo_valid_q <= 1'b0;
    end
  end

  assign op_valid_o = op_valid;
  assign op_o       = op;

  // ===========================================================================
  // Write line resend
  // ===========================================================================

  // A line is taken when its request is loaded and freed when the completion
  // that merges it retires. Trackers without a parked snoop hold at most
  // PlainLines, so a tracker with a parked snoop always finds a free line.
  logic        [TrkPerBank-1:0]  rs_parked;
  logic        [TrkPerBank-1:0]  rs_plain;
  logic        [TrkPerBank-1:0]  rs_first;
  logic                          rs_old_valid;
  trk_idx_t                      rs_old_idx;
  logic                          rs_rr_valid;
  trk_idx_t                      rs_rr_idx;
  logic        [CommitDepth-1:0] cb_plain;
  logic        [LineCntW-1:0]    plain_count;
  logic                          plain_room;
  logic                          line_valid;
  commit_idx_t                   line_idx;
  logic        [  NumPorts-1:0]  rs_valid_q;
  resend_req_t                   rs_q;
  trk_idx_t                      rs_trk_q;
  trk_idx_t                      rs_ptr_q;
  logic                          rs_pick_valid;
  trk_idx_t                      rs_pick_idx;
  logic                          rs_pick_urgent;
  logic                          rs_fire;
  logic                          rs_load;
  logic                          rs_raise;

  always_comb begin
    for (int c = 0; c < CommitDepth; c++) begin
      cb_plain[c] = cb_busy_q[c] && !ctl_i[cb_trk_q[c]].parked;
    end
    plain_count = '0;
    for (int c = 0; c < CommitDepth; c++) begin
      plain_count = plain_count + LineCntW'(cb_plain[c]);
    end
  end

  assign plain_room = (plain_count < LineCntW'(PlainLines));

  // trackers with a parked snoop first, oldest first
  always_comb begin
    for (int i = 0; i < TrkPerBank; i++) begin
      rs_parked[i] = commit_vec[i] && ctl_i[i].parked;
      rs_plain[i]  = commit_vec[i] && !ctl_i[i].parked && plain_room;
    end
    rs_pick_urgent = |rs_parked;
  end

  assign rs_first = oldest(rs_parked, precede);

  hwd_trk_ffs #(
    .Width (TrkPerBank)
  ) u_rs_oldest (
    .req_i   (rs_first),
    .valid_o (rs_old_valid),
    .idx_o   (rs_old_idx)
  );

  hwd_trk_rr #(
    .Width (TrkPerBank)
  ) u_rs_rr (
    .req_i   (rs_plain),
    .start_i (rs_ptr_q),
    .valid_o (rs_rr_valid),
    .idx_o   (rs_rr_idx)
  );

  assign rs_pick_valid = rs_pick_urgent ? rs_old_valid : rs_rr_valid;
  assign rs_pick_idx   = rs_pick_urgent ? rs_old_idx : rs_rr_idx;

  hwd_trk_ffs #(
    .Width (CommitDepth)
  ) u_line_free (
    .req_i   (~cb_busy_q),
    .valid_o (line_valid),
    .idx_o   (line_idx)
  );

  assign rs_fire = |(rs_valid_q & resend_ready_i);
  assign rs_load = (!(|rs_valid_q) || rs_fire) && line_valid && rs_pick_valid;

  // A waiting request is raised when a snoop parks on its own tracker, and
  // also while a tracker of the slice with a parked snoop waits behind it,
  // because a plain request can wait at a port for as long as other banks
  // keep it busy with urgent ones.
  assign rs_raise = (|rs_valid_q) && (ctl_i[rs_trk_q].parked || rs_pick_urgent);

  // request to the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q <= '0;
      rs_q       <= '0;
      rs_trk_q   <= '0;
      rs_ptr_q   <= '0;
    end else if (rs_load) begin
      rs_valid_q      <= NumPorts'(1) << rec_i[rs_pick_idx].port;
      rs_q.urgent     <= rs_pick_urgent;
      rs_q.buf_idx    <= rec_i[rs_pick_idx].buf_idx;
      rs_q.commit_idx <= line_idx;
      rs_trk_q        <= rs_pick_idx;
      rs_ptr_q        <= rs_pick_idx + 1'b1;
    end else if (rs_fire) begin
      rs_valid_q <= '0;
    end else if (rs_raise) begin
      rs_q.urgent <= 1'b1;
    end
  end

  // line and tracker bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_busy_q   <= '0;
      cb_loaded_q <= '0;
      cb_trk_q    <= '0;
      trk_held_q  <= '0;
      trk_line_q  <= '0;
    end else begin
      if (retire_valid_i && trk_held_q[retire_idx_i]) begin
        cb_busy_q[trk_line_q[retire_idx_i]]   <= 1'b0;
        cb_loaded_q[trk_line_q[retire_idx_i]] <= 1'b0;
        trk_held_q[retire_idx_i]              <= 1'b0;
      end
      if (rs_load) begin
        cb_busy_q[line_idx]     <= 1'b1;
        cb_trk_q[line_idx]      <= rs_pick_idx;
        trk_held_q[rs_pick_idx] <= 1'b1;
        trk_line_q[rs_pick_idx] <= line_idx;
      end
      if (commit_loaded_i) begin
        cb_loaded_q[commit_loaded_idx_i] <= 1'b1;
      end
    end
  end

  assign resend_valid_o = rs_valid_q;
  assign resend_o       = rs_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_KNOWN(a_sched_valid_known, {slot_valid_q, held_valid_q, next_valid_q, taken_q,
                                               rs_valid_q, free_valid_q},
                    clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_sched_req_stable, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o, clk_i,
                     rst_ni)
  // The held op changes only to an urgent completion that displaces it.
  `HWD_ASSERT(a_sched_op_stable, op_valid_o && !op_ready_i |=> op_valid_o &&
              ($stable({op_o.kind, op_o.idx, op_o.opcode, op_o.go_state, op_o.go_err, op_o.addr,
                        op_o.has_way, op_o.way, op_o.write, op_o.full, op_o.owned_replay,
                        op_o.port, op_o.buf_idx, op_o.commit_idx}) ||
               ((op_o.kind == TrkOpComplete) && op_o.urgent && !$past(op_o.urgent) &&
                (op_o.idx != $past(op_o.idx)))),
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_op_urgent_rise, op_valid_o && !op_ready_i |=>
              !(($past(op_o.urgent)) && !op_o.urgent), clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_sched_resend_stable, |resend_valid_o, |(resend_valid_o & resend_ready_i),
                     {resend_valid_o, resend_o.buf_idx, resend_o.commit_idx}, clk_i, rst_ni)
  `HWD_ASSERT(a_sched_resend_urgent_rise, |resend_valid_o && !(|(resend_valid_o & resend_ready_i))
              |=> !($past(resend_o.urgent) && !resend_o.urgent), clk_i, rst_ni)
  `HWD_ASSERT(a_sched_resend_raise, |resend_valid_o && !(|(resend_valid_o & resend_ready_i)) &&
              (|rs_parked) |=> resend_o.urgent, clk_i, rst_ni)
  `HWD_ASSERT(a_sched_resend_owner_held, |resend_valid_o |->
              (cb_trk_q[resend_o.commit_idx] == rs_trk_q), clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_sched_resend_one, resend_valid_o, clk_i, rst_ni)
  `HWD_ASSERT(a_sched_loaded_expected, commit_loaded_i |->
              cb_busy_q[commit_loaded_idx_i] && !cb_loaded_q[commit_loaded_idx_i], clk_i, rst_ni)
  `HWD_ASSERT(a_sched_retire_loaded, retire_valid_i && trk_held_q[retire_idx_i] |->
              trk_loaded[retire_idx_i], clk_i, rst_ni)
  `HWD_ASSERT(a_sched_plain_lines, plain_count <= LineCntW'(PlainLines), clk_i, rst_ni)
  `HWD_ASSERT(a_sched_slot_ready, slot_valid_q |-> ctl_i[slot_idx_q].state == TrkReady,
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_free_offer, free_valid_q |-> ctl_i[free_idx_q].state == TrkFree,
              clk_i, rst_ni)
  for (genvar c = 0; c < CommitDepth; c++) begin : g_cb_assert
    `HWD_ASSERT(a_sched_resend_owner, cb_busy_q[c] |->
                rec_i[cb_trk_q[c]].write && trk_held_q[cb_trk_q[c]] &&
                (trk_line_q[cb_trk_q[c]] == commit_idx_t'(c)) &&
                (ctl_i[cb_trk_q[c]].state inside {TrkIssued, TrkCommit, TrkComplete}),
                clk_i, rst_ni)
    `HWD_ASSERT(a_sched_loaded_busy, cb_loaded_q[c] |-> cb_busy_q[c], clk_i, rst_ni)
  end
  for (genvar i = 0; i < TrkPerBank; i++) begin : g_held_assert
    `HWD_ASSERT(a_sched_held_line, trk_held_q[i] |->
                cb_busy_q[trk_line_q[i]] && (cb_trk_q[trk_line_q[i]] == trk_idx_t'(i)),
                clk_i, rst_ni)
  end
  `HWD_ASSERT(a_sched_resend_reserved, |resend_valid_o |->
              cb_busy_q[resend_o.commit_idx] && !cb_loaded_q[resend_o.commit_idx], clk_i, rst_ni)
  `HWD_ASSERT(a_sched_resend_no_error, |resend_valid_o |->
              !ctl_i[cb_trk_q[resend_o.commit_idx]].go_err, clk_i, rst_ni)

  // completion offered only when its conditions hold
  `HWD_ASSERT(a_sched_op_complete_ok, op_valid_o && (op_o.kind == TrkOpComplete) |->
              ((!rec_i[op_o.idx].write || ctl_i[op_o.idx].go_err) &&
               (ctl_i[op_o.idx].state == TrkIssued) && !trk_held_q[op_o.idx] &&
               (ctl_i[op_o.idx].got_go || (rec_i[op_o.idx].opcode == D2hRdCurr)) &&
               trk_halves_done(ctl_i[op_o.idx].rcv, ctl_i[op_o.idx].wr, rec_i[op_o.idx].has_way,
                               rec_i[op_o.idx].opcode)) ||
              (rec_i[op_o.idx].write && (ctl_i[op_o.idx].state == TrkCommit) &&
               ctl_i[op_o.idx].got_go && !ctl_i[op_o.idx].go_err && trk_loaded[op_o.idx] &&
               cb_busy_q[op_o.commit_idx] && (cb_trk_q[op_o.commit_idx] == op_o.idx)),
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_urgent_offered, urgent_pending && op_valid && !op.urgent && !op_ready_i |=>
              op_valid && op.urgent, clk_i, rst_ni)
  `HWD_ASSERT(a_sched_urgent_loaded, urgent_pending && !op_valid && !redo_pick |=>
              op_valid && op.urgent, clk_i, rst_ni)

  // a displaced completion comes back right after the grant that displaced it
  `HWD_ASSERT(a_sched_redo_next, redo_pick && op_valid && op.urgent && op_ready_i |=>
              op_valid && (op.idx == $past(redo_idx_q)) && (op.kind == TrkOpComplete),
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_redo_turns, redo_valid_q |-> (redo_turns_q != '0) &&
              (redo_turns_q <= TurnW'(RedoTurns)), clk_i, rst_ni)
  `HWD_ASSERT(a_sched_redo_single, op_displace && (op.kind == TrkOpComplete) && redo_valid_q &&
              (done_vec[redo_idx_q] || offered[redo_idx_q]) |-> op.idx == redo_idx_q,
              clk_i, rst_ni)

  // oldest first against a reference count of cycles
`ifndef SYNTHESIS
  logic [31:0]                  cycle_q;
  logic [TrkPerBank-1:0][31:0]  start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      start_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int i = 0; i < TrkPerBank; i++) begin
        if (!aged[i]) begin
          start_q[i] <= cycle_q + 1'b1;
        end
      end
    end
  end

  function automatic logic first_by_start(logic [TrkPerBank-1:0] cand, trk_idx_t idx);
    logic ok;
    ok = cand[idx];
    for (int j = 0; j < TrkPerBank; j++) begin
      if (cand[j] && (trk_idx_t'(j) != idx) &&
          ((start_q[j] < start_q[idx]) || ((start_q[j] == start_q[idx]) && (trk_idx_t'(j) < idx))))
        begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  `HWD_ASSERT(a_sched_urgent_oldest, urgent_pending |->
              urgent_pick_valid && first_by_start(urgent_vec, urgent_pick_idx), clk_i, rst_ni)
  `HWD_ASSERT(a_sched_resend_oldest, rs_pick_urgent |->
              rs_old_valid && first_by_start(rs_parked, rs_old_idx), clk_i, rst_ni)
`endif

  `HWD_ASSERT(a_sched_early_line, |resend_valid_o && (ctl_i[rs_trk_q].state == TrkIssued) |->
              ctl_i[rs_trk_q].parked && arrived[rs_trk_q] && !ctl_i[rs_trk_q].go_err,
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_op_urgent_parked, op_valid_o && op_o.urgent |-> ctl_i[op_o.idx].parked,
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_op_replay_ok, op_valid_o && (op_o.kind == TrkOpReplay) |->
              ctl_i[op_o.idx].state == TrkReplay, clk_i, rst_ni)

  // write replays granted at least four cycles apart
  logic [2:0]            write_fire_hist_q;
  logic [TrkPerBank-1:0] write_replay_wait;

  for (genvar i = 0; i < TrkPerBank; i++) begin : g_write_replay_wait
    assign write_replay_wait[i] = (ctl_i[i].state == TrkReplay) && rec_i[i].write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_fire_hist_q <= '0;
    end else begin
      write_fire_hist_q <= {write_fire_hist_q[1:0], write_replay_fire};
    end
  end

  `HWD_ASSERT(a_sched_write_replay_spaced, write_replay_fire |-> write_fire_hist_q == '0,
              clk_i, rst_ni)
  `HWD_ASSERT(a_sched_write_replay_offer, op_valid_o && (op_o.kind == TrkOpReplay) && op_o.write
              && !$past(op_valid_o && (op_o.kind == TrkOpReplay) && op_o.write && !op_ready_i)
              |-> $past(!(|host_wait) && (load_gap_q == '0)), clk_i, rst_ni)

  `HWD_COVER(c_sched_op_urgent, op_valid_o && op_ready_i && op_o.urgent, clk_i, rst_ni)
  `HWD_COVER(c_sched_op_displace_replay, op_displace && (op.kind == TrkOpReplay), clk_i, rst_ni)
  `HWD_COVER(c_sched_op_displace_complete, op_displace && (op.kind == TrkOpComplete), clk_i,
             rst_ni)
  `HWD_COVER(c_sched_write_replay_held, (|host_wait) && (|write_replay_wait), clk_i, rst_ni)
  `HWD_COVER(c_sched_commit_full, &cb_busy_q, clk_i, rst_ni)
  `HWD_COVER(c_sched_plain_full, !plain_room && |rs_parked, clk_i, rst_ni)
  `HWD_COVER(c_sched_resend_raised_behind, |resend_valid_o && resend_o.urgent &&
             !ctl_i[rs_trk_q].parked, clk_i, rst_ni)
  `HWD_COVER(c_sched_issue_back_to_back, issue_fire_o && $past(issue_fire_o), clk_i, rst_ni)

endmodule

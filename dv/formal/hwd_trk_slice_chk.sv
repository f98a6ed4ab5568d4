// =============================================================================
// hwd_trk_slice_chk.sv : tracker completion, ownership and chain order
// =============================================================================

module hwd_trk_slice_chk
  import hwd_pkg::*;
  import hwd_trk_pkg::*;
#(
  parameter int unsigned LineBits = 1,
  parameter bit          Complete = 1'b1,
  parameter bit          Chain    = 1'b1
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,

  // T2 events
  input logic                                   alloc_valid_i,
  input d2h_req_op_e                            alloc_opcode_i,
  input logic        [LineBits-1:0]             alloc_line_i,
  input logic                                   alloc_has_way_i,
  input logic                                   alloc_write_i,
  input logic                                   alloc_chained_i,
  input trk_idx_t                               alloc_head_i,
  input logic                                   alloc_vb_wait_i,
  input logic                                   alloc_rdcurr_wait_i,
  input trk_idx_t                               alloc_rdcurr_idx_i,
  input logic                                   op_ready_i,
  input logic                                   replay_valid_i,
  input trk_idx_t                               replay_idx_i,
  input replay_e                                replay_outcome_i,
  input logic                                   replay_shared_i,
  input logic                                   park_valid_i,
  input trk_idx_t                               park_idx_i,
  input logic                                   dpark_valid_i,
  input trk_idx_t                               dpark_idx_i,
  input logic                                   retire_valid_i,
  input trk_idx_t                               retire_idx_i,

  // host and neighbours
  input logic                                   d2h_req_ready_i,
  input logic                                   h2d_rsp_valid_i,
  input trk_idx_t                               h2d_rsp_idx_i,
  input mesi_e                                  h2d_rsp_state_i,
  input logic        [NumDataLanes-1:0]         h2d_data_valid_i,
  input trk_idx_t    [NumDataLanes-1:0]         h2d_data_idx_i,
  input logic        [NumDataLanes-1:0]         h2d_data_half_i,
  input logic        [NumDataLanes-1:0]         fill_ready_i,
  input logic        [NumDataLanes-1:0]         fill_done_valid_i,
  input trk_idx_t    [NumDataLanes-1:0]         fill_done_idx_i,
  input logic        [NumDataLanes-1:0]         fill_done_half_i,
  input logic                                   commit_loaded_i,
  input commit_idx_t                            commit_loaded_idx_i,
  input logic        [NumPorts-1:0][NumDataLanes-1:0] rb_fill_ready_i,
  input logic        [NumPorts-1:0]             resend_ready_i,
  input logic                                   vb_release_valid_i
);

  trk_alloc_t                    alloc;
  trk_replay_t                   replay;
  trk_park_t                     park;
  trk_park_t                     dpark;
  h2d_rsp_t                      h2d_rsp;
  h2d_data_t  [NumDataLanes-1:0] h2d_data;
  fill_done_t [NumDataLanes-1:0] fill_done;
  logic                          free_valid;
  trk_idx_t                      free_idx;
  logic                          op_valid;
  trk_op_t                       op;
  logic       [NumDataLanes-1:0] h2d_data_ready;
  line_addr_t                    alloc_addr;

  // Lines of bank 0 only, and few of them. Ways, ports, buffer lines and
  // victim entries are fixed, because no property depends on them.
  assign alloc_addr = line_addr_t'({alloc_line_i, BankW'(0)});

  assign alloc = '{idx:     free_idx,
                   opcode:  alloc_opcode_i,
                   issue:   !alloc_chained_i,
                   addr:    alloc_addr,
                   has_way: alloc_has_way_i,
                   way:     '0,
                   write:   alloc_write_i,
                   full:    (alloc_opcode_i == D2hRdOwnNoData),
                   port:    '0,
                   buf_idx: '0,
                   chained: alloc_chained_i,
                   head:    alloc_head_i,
                   vb_wait: alloc_vb_wait_i,
                   vb_idx:  '0,
                   rdcurr_wait: alloc_rdcurr_wait_i,
                   rdcurr_idx:  alloc_rdcurr_idx_i};

  assign replay = '{idx:     replay_idx_i,
                    outcome: replay_outcome_i,
                    opcode:  replay_shared_i ? D2hRdShared : D2hRdOwn};
  assign park   = '{idx: park_idx_i, slot: '0, opcode: SnpData};
  assign dpark  = '{idx: dpark_idx_i, slot: '0, opcode: SnpData};

  assign h2d_rsp = '{opcode: H2dGo,
                     state:  h2d_rsp_state_i,
                     cqid:   cqid_t'(h2d_rsp_idx_i),
                     uqid:   '0};

  always_comb begin
    for (int l = 0; l < NumDataLanes; l++) begin
      h2d_data[l]  = '{cqid: cqid_t'(h2d_data_idx_i[l]), half: h2d_data_half_i[l], data: '0};
      fill_done[l] = '{trk: fill_done_idx_i[l], half: fill_done_half_i[l]};
    end
  end

  hwd_trk_slice #(
    .BankId (0)
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .free_valid_o        (free_valid),
    .free_idx_o          (free_idx),
    .alloc_valid_i       (alloc_valid_i),
    .alloc_i             (alloc),
    .op_valid_o          (op_valid),
    .op_ready_i          (op_ready_i),
    .op_o                (op),
    .replay_valid_i      (replay_valid_i),
    .replay_i            (replay),
    .query_idx_i         ('0),
    .status_o            (),
    .park_valid_i        (park_valid_i),
    .park_i              (park),
    .probe_addr_i        ('0),
    .probe_hit_o         (),
    .probe_idx_o         (),
    .dpark_valid_i       (dpark_valid_i),
    .dpark_i             (dpark),
    .rdcurr_addr_i       ('0),
    .rdcurr_hit_o        (),
    .rdcurr_idx_o        (),
    .retire_valid_i      (retire_valid_i),
    .retire_idx_i        (retire_idx_i),
    .d2h_req_valid_o     (),
    .d2h_req_ready_i     (d2h_req_ready_i),
    .d2h_req_o           (),
    .h2d_rsp_valid_i     (h2d_rsp_valid_i),
    .h2d_rsp_ready_o     (),
    .h2d_rsp_i           (h2d_rsp),
    .h2d_data_valid_i    (h2d_data_valid_i),
    .h2d_data_ready_o    (h2d_data_ready),
    .h2d_data_i          (h2d_data),
    .fill_valid_o        (),
    .fill_ready_i        (fill_ready_i),
    .fill_o              (),
    .fill_done_valid_i   (fill_done_valid_i),
    .fill_done_i         (fill_done),
    .commit_loaded_i     (commit_loaded_i),
    .commit_loaded_idx_i (commit_loaded_idx_i),
    .rb_fill_valid_o     (),
    .rb_fill_o           (),
    .rb_fill_ready_i     (rb_fill_ready_i),
    .resend_valid_o      (),
    .resend_o            (),
    .resend_ready_i      (resend_ready_i),
    .vb_release_valid_i  (vb_release_valid_i),
    .vb_release_idx_i    ('0),
    .flush_i             ('0),
    .inrange_live_o      (),
    .live_count_o        (),
    .err_o               ()
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Tracker table view
  // ===========================================================================

  trk_state_e [TrkPerBank-1:0] state;
  logic       [TrkPerBank-1:0] live;
  logic       [TrkPerBank-1:0] holds_way;
  logic       [TrkPerBank-1:0] owner;
  logic       [TrkPerBank-1:0] rdcurr;
  logic       [TrkPerBank-1:0] held;
  line_addr_t [TrkPerBank-1:0] addr;

  always_comb begin
    for (int i = 0; i < TrkPerBank; i++) begin
      state[i]     = u_dut.ctl_q[i].state;
      live[i]      = (state[i] != TrkFree);
      addr[i]      = u_dut.rec_q[i].addr;
      holds_way[i] = live[i] && u_dut.rec_q[i].has_way;
      owner[i]     = live[i] && u_dut.ctl_q[i].got_go &&
                     trk_installs(u_dut.rec_q[i].has_way, u_dut.rec_q[i].opcode);
      rdcurr[i]    = live[i] && !u_dut.rec_q[i].has_way && (u_dut.rec_q[i].opcode == D2hRdCurr);
      held[i]      = u_dut.ctl_q[i].rdcurr_wait;
    end
  end

  // ===========================================================================
  // Bank pipeline
  // ===========================================================================

  // kind of the op each tracker has past the arbiter
  logic [TrkPerBank-1:0] op_replay_q;
  logic                  op_fire;

  assign op_fire = op_valid && op_ready_i;

  always_ff @(posedge clk_i) begin
    if (op_fire) begin
      op_replay_q[op.idx] <= (op.kind == TrkOpReplay);
    end
  end

  logic line_busy;
  logic line_live;
  logic line_rdcurr;
  logic head_ok;

  always_comb begin
    line_busy   = 1'b0;
    line_live   = 1'b0;
    line_rdcurr = 1'b0;
    for (int i = 0; i < TrkPerBank; i++) begin
      if (holds_way[i] && (addr[i] == alloc_addr)) begin
        line_busy = 1'b1;
      end
      if (live[i] && (addr[i] == alloc_addr)) begin
        line_live = 1'b1;
      end
      if (rdcurr[i] && (addr[i] == alloc_addr)) begin
        line_rdcurr = 1'b1;
      end
    end
    head_ok = holds_way[alloc_head_i] && (state[alloc_head_i] != TrkChained) &&
              (addr[alloc_head_i] == alloc_addr);
  end

  always_comb begin
    if (rst_ni) begin
      // one T2 event per cycle
      assume (32'(alloc_valid_i) + 32'(retire_valid_i) + 32'(replay_valid_i) +
              32'(park_valid_i) <= 1);

      // An allocation takes the offered free entry. A line that a tracker
      // holds a way for is busy, and a request to a busy line joins the chain
      // of the line's head, whose opcode decides nothing here.
      assume (!alloc_valid_i || free_valid);
      assume (!alloc_valid_i || (alloc_chained_i == line_busy));
      assume (!(alloc_valid_i && alloc_chained_i) || head_ok);
      assume (!alloc_valid_i ||
              (alloc_opcode_i inside {D2hRdCurr, D2hRdShared, D2hRdOwn, D2hRdOwnNoData}));
      assume (!(alloc_valid_i && alloc_write_i) ||
              (alloc_has_way_i && (alloc_opcode_i inside {D2hRdOwn, D2hRdOwnNoData})));
      assume (!(alloc_valid_i && (alloc_opcode_i == D2hRdOwnNoData)) || alloc_write_i);
      assume (!(alloc_valid_i && alloc_chained_i) || alloc_has_way_i);

      // A RdCurr without a way goes only to a line without trackers. The
      // first request after it holds a way and waits for it, and the rest
      // chain behind that one.
      assume (!(alloc_valid_i && (alloc_opcode_i == D2hRdCurr) && !alloc_chained_i) ||
              (alloc_has_way_i == alloc_rdcurr_wait_i));
      assume (!(alloc_valid_i && !alloc_has_way_i) || !line_live);
      assume (!alloc_valid_i || (alloc_rdcurr_wait_i == (line_rdcurr && !line_busy)));
      assume (!(alloc_valid_i && alloc_rdcurr_wait_i) ||
              (alloc_has_way_i && !alloc_vb_wait_i && rdcurr[alloc_rdcurr_idx_i] &&
               (addr[alloc_rdcurr_idx_i] == alloc_addr)));

      // results name a tracker with its op past the arbiter
      assume (!retire_valid_i ||
              ((state[retire_idx_i] == TrkComplete) &&
               (!op_replay_q[retire_idx_i] || !u_dut.rec_q[retire_idx_i].write)));
      assume (!replay_valid_i ||
              ((state[replay_idx_i] == TrkComplete) && op_replay_q[replay_idx_i] &&
               holds_way[replay_idx_i]));
      assume (!(replay_valid_i && (replay_outcome_i == ReplayOwned)) ||
              u_dut.rec_q[replay_idx_i].write);

      // snoops park only on an owning tracker, one per tracker
      assume (!park_valid_i || (live[park_idx_i] && u_dut.ctl_q[park_idx_i].got_go &&
                                !u_dut.ctl_q[park_idx_i].parked));
      assume (!dpark_valid_i || (live[dpark_idx_i] && u_dut.ctl_q[dpark_idx_i].got_go &&
                                 !u_dut.ctl_q[dpark_idx_i].parked));
      assume (!(park_valid_i && dpark_valid_i) || (park_idx_i != dpark_idx_i));

      // halves written and commit lines loaded only once, when expected
      for (int l = 0; l < NumDataLanes; l++) begin
        assume (!fill_done_valid_i[l] ||
                (u_dut.ctl_q[fill_done_idx_i[l]].seen[fill_done_half_i[l]] &&
                 !u_dut.ctl_q[fill_done_idx_i[l]].wr[fill_done_half_i[l]] &&
                 trk_installs(u_dut.rec_q[fill_done_idx_i[l]].has_way,
                              u_dut.rec_q[fill_done_idx_i[l]].opcode)));
      end
      assume (!(fill_done_valid_i[0] && fill_done_valid_i[1]) ||
              (fill_done_idx_i[0] != fill_done_idx_i[1]) ||
              (fill_done_half_i[0] != fill_done_half_i[1]));
      assume (!(h2d_data_valid_i[0] && h2d_data_valid_i[1]) ||
              (h2d_data_idx_i[0] != h2d_data_idx_i[1]) ||
              (h2d_data_half_i[0] != h2d_data_half_i[1]));
      assume (!commit_loaded_i ||
              (u_dut.u_sched.cb_busy_q[commit_loaded_idx_i] &&
               !u_dut.u_sched.cb_loaded_q[commit_loaded_idx_i]));
    end
  end

  // H2D Data lanes hold a half until it is taken
  logic      [NumDataLanes-1:0] data_wait_q;
  h2d_data_t [NumDataLanes-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= '0;
    end else begin
      data_wait_q <= h2d_data_valid_i & ~h2d_data_ready;
    end
  end

  always_ff @(posedge clk_i) data_q <= h2d_data;

  always_comb begin
    if (rst_ni) begin
      for (int l = 0; l < NumDataLanes; l++) begin
        assume (!data_wait_q[l] || (h2d_data_valid_i[l] && (h2d_data[l] == data_q[l])));
      end
    end
  end

  // ===========================================================================
  // Allocation order
  // ===========================================================================

  // earlier_q[i][j] is set while tracker j, allocated before tracker i on
  // the same line, is still live
  logic [TrkPerBank-1:0][TrkPerBank-1:0] earlier_q;
  logic [TrkPerBank-1:0]                 done_q;
  logic [TrkPerBank-1:0]                 alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_q <= '0;
      done_q    <= '0;
      alloc_q   <= '0;
    end else begin
      if (retire_valid_i) begin
        alloc_q[retire_idx_i] <= 1'b0;
      end
      if (alloc_valid_i) begin
        alloc_q[free_idx] <= 1'b1;
      end
      for (int i = 0; i < TrkPerBank; i++) begin
        if (retire_valid_i) begin
          earlier_q[i][retire_idx_i] <= 1'b0;
        end
        if (alloc_valid_i && (free_idx == trk_idx_t'(i))) begin
          done_q[i] <= 1'b0;
          for (int j = 0; j < TrkPerBank; j++) begin
            earlier_q[i][j] <= holds_way[j] && (addr[j] == alloc_addr);
          end
        end else if (op_fire && (op.idx == trk_idx_t'(i)) && (op.kind == TrkOpComplete)) begin
          done_q[i] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // These tie the op stage and the allocation order to the tracker table, so
  // that the properties below are inductive.
  logic ops_match;
  logic kinds_match;
  logic chains_match;

  // live trackers that name each tracker as their successor, on its line
  int unsigned preds [TrkPerBank];

  always_comb begin
    for (int i = 0; i < TrkPerBank; i++) begin
      preds[i] = 0;
      for (int j = 0; j < TrkPerBank; j++) begin
        if (live[j] && u_dut.ctl_q[j].succ_valid && (u_dut.ctl_q[j].succ == trk_idx_t'(i)) &&
            (addr[j] == addr[i])) begin
          preds[i] = preds[i] + 1;
        end
      end
    end
  end

  always_comb begin
    ops_match    = 1'b1;
    kinds_match  = 1'b1;
    chains_match = 1'b1;

    // The offered request and op name trackers that still wait for them.
    if (u_dut.u_sched.slot_valid_q && (state[u_dut.u_sched.slot_idx_q] != TrkReady)) begin
      ops_match = 1'b0;
    end
    if (op_valid) begin
      if (op.kind == TrkOpReplay) begin
        ops_match = ops_match && (state[op.idx] == TrkReplay);
      end else begin
        ops_match = ops_match && (op.kind == TrkOpComplete) &&
                    ((state[op.idx] == TrkIssued) || (state[op.idx] == TrkCommit));
      end
    end

    for (int i = 0; i < TrkPerBank; i++) begin
      // Links name live trackers. A successor waits in TrkChained, and the
      // tail of a chain has no successor yet.
      if (live[i] && u_dut.ctl_q[i].succ_valid &&
          ((u_dut.ctl_q[i].succ == trk_idx_t'(i)) ||
           (state[u_dut.ctl_q[i].succ] != TrkChained))) begin
        ops_match = 1'b0;
      end
      if (live[i] && (state[i] != TrkChained) &&
          (!live[u_dut.ctl_q[i].tail] || u_dut.ctl_q[u_dut.ctl_q[i].tail].succ_valid)) begin
        ops_match = 1'b0;
      end
      if (!live[i] && u_dut.ctl_q[i].succ_valid) begin
        ops_match = 1'b0;
      end
      if (live[i] && !holds_way[i] && (u_dut.ctl_q[i].tail != trk_idx_t'(i))) begin
        ops_match = 1'b0;
      end
      if (live[i] && (state[i] == TrkChained) && (preds[i] != 1)) begin
        ops_match = 1'b0;
      end

      // The tail of a line's chain comes after every other tracker that
      // holds a way for the line.
      if (holds_way[i] && (state[i] != TrkChained)) begin
        for (int j = 0; j < TrkPerBank; j++) begin
          if (holds_way[j] && (addr[j] == addr[i]) &&
              (trk_idx_t'(j) != u_dut.ctl_q[i].tail) &&
              !earlier_q[u_dut.ctl_q[i].tail][j]) begin
            ops_match = 1'b0;
          end
        end
        if (addr[u_dut.ctl_q[i].tail] != addr[i]) begin
          ops_match = 1'b0;
        end
      end

      // a tracker past the arbiter waits for the result of exactly one op
      if (live[i] && (state[i] == TrkComplete) && (done_q[i] == op_replay_q[i])) begin
        kinds_match = 1'b0;
      end
      if (live[i] && (state[i] != TrkComplete) && done_q[i]) begin
        kinds_match = 1'b0;
      end

      // Trackers of one line are ordered by allocation, and only those
      // behind another wait in TrkChained.
      if (live[i] && (state[i] == TrkChained) &&
          (u_dut.ctl_q[i].got_go || u_dut.ctl_q[i].issued || !u_dut.rec_q[i].has_way ||
           (earlier_q[i] == '0))) begin
        chains_match = 1'b0;
      end
      if (live[i] && (state[i] != TrkChained) && (earlier_q[i] != '0)) begin
        chains_match = 1'b0;
      end
      for (int j = 0; j < TrkPerBank; j++) begin
        if (live[i] && earlier_q[i][j] &&
            !(holds_way[j] && (addr[j] == addr[i]) && !earlier_q[j][i] && (i != j))) begin
          chains_match = 1'b0;
        end
        if ((i != j) && holds_way[i] && holds_way[j] && (addr[i] == addr[j]) &&
            !earlier_q[i][j] && !earlier_q[j][i]) begin
          chains_match = 1'b0;
        end
        // the predecessor of a chained tracker is the last one ahead of it
        if (live[j] && u_dut.ctl_q[j].succ_valid && (u_dut.ctl_q[j].succ == trk_idx_t'(i)) &&
            (earlier_q[i] != (earlier_q[j] | (TrkPerBank'(1) << j)))) begin
          chains_match = 1'b0;
        end
      end
    end
  end

  // Every other tracker of a line with a RdCurr without a way is chained or
  // held for that RdCurr.
  logic held_match;

  always_comb begin
    held_match = 1'b1;
    for (int i = 0; i < TrkPerBank; i++) begin
      if (held[i] && ((state[i] != TrkVbWait) || !holds_way[i] ||
                      !rdcurr[u_dut.rec_q[i].rdcurr_idx] ||
                      (addr[u_dut.rec_q[i].rdcurr_idx] != addr[i]))) begin
        held_match = 1'b0;
      end
      for (int j = 0; j < TrkPerBank; j++) begin
        if (rdcurr[i] && live[j] && (i != j) && (addr[j] == addr[i]) &&
            !(holds_way[j] && ((state[j] == TrkChained) ||
                               (held[j] && (u_dut.rec_q[j].rdcurr_idx == trk_idx_t'(i)))))) begin
          held_match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (ops_match);
      assert (kinds_match);
      assert (chains_match);
      assert (held_match);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic owners_apart;
  logic order_kept;
  logic rdcurr_alone;

  always_comb begin
    owners_apart = 1'b1;
    order_kept   = 1'b1;
    rdcurr_alone = 1'b1;
    for (int i = 0; i < TrkPerBank; i++) begin
      // no request of a line is sent while its RdCurr without a way is live
      if (u_dut.issue_fire && rdcurr[i] && (u_dut.issue_idx != trk_idx_t'(i)) &&
          (addr[i] == addr[u_dut.issue_idx])) begin
        rdcurr_alone = 1'b0;
      end
      for (int j = i + 1; j < TrkPerBank; j++) begin
        if (owner[i] && owner[j] && (addr[i] == addr[j])) begin
          owners_apart = 1'b0;
        end
      end
      // a chained tracker is replayed and completed only after every tracker
      // chained ahead of it has retired
      if (op_fire && (op.idx == trk_idx_t'(i)) && (earlier_q[i] != '0)) begin
        order_kept = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // A tracker is live from its allocation to its retire, and a free
      // entry is offered only while it is free.
      if (Complete) begin
        assert (live == alloc_q);
        assert (!free_valid || !live[free_idx]);

        // no op for a tracker that is not allocated or has completed
        assert (!op_fire || (live[op.idx] && !done_q[op.idx]));
      end

      if (Chain) begin
        assert (owners_apart);
        assert (order_kept);
        assert (rdcurr_alone);
      end
    end
  end

endmodule

// =============================================================================
// hwd_bank_arb.sv : stage A arbiter, interlocks and landing credits
// =============================================================================

module hwd_bank_arb
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             init_done_i,

  // candidates
  input  logic        [NumPorts-1:0]       req_valid_i,
  output logic        [NumPorts-1:0]       req_ready_o,
  input  port_req_t   [NumPorts-1:0]       req_i,
  input  logic                             snp_valid_i,
  output logic                             snp_ready_o,
  input  snp_op_t                          snp_i,
  input  logic                             snp_backlog_i,
  output logic                             snp_park_o,
  input  logic                             probe_hit_i,
  input  logic                             trk_op_valid_i,
  output logic                             trk_op_ready_o,
  input  trk_op_t                          trk_op_i,
  input  logic                             flush_valid_i,
  output logic                             flush_ready_o,
  input  set_t                             flush_set_i,

  // interlocks
  input  logic                             tag_write_i,
  input  logic                             fill_stall_i,
  input  logic                             fill_hold_i,

  // landing credits
  input  logic                             credit_ret_valid_i,
  input  port_t                            credit_ret_port_i,
  input  logic        [NumPorts-1:0]       land_pop_i,

  // granted op, or a snoop parked without a slot
  output logic                             park_o,
  output logic                             grant_o,
  output pipe_op_t                         op_o,
  output pipe_wdata_t                      wdata_o
);

  `include "hwd_assert.svh"

  localparam int unsigned StarveSlots = 3;
  localparam int unsigned StarveW     = 2;
  localparam int unsigned RrW         = $clog2(RrSrc);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic        [NumPorts-1:0][LandCntW-1:0] credit_q;
  logic        [NumPorts-1:0][LandCntW-1:0] credit_d;
  logic        [StarveW-1:0]               starve_q;
  logic        [StarveW-1:0]               starve_d;
  logic        [RrW-1:0]                   rr_q;
  logic        [RrW-1:0]                   rr_d;
  logic                                    merge_q;
  logic                                    merge_d;

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic                bubble;
  logic [RrSrc-1:0]    rr_ok;
  logic                snp_ok;
  logic                trk_ok;
  logic                trk_urgent;
  logic                trk_complete;
  logic                trk_replay;
  logic                trk_needs_credit;
  logic [NumPorts-1:0] port_needs_credit;

  assign bubble = !init_done_i || tag_write_i || merge_q || fill_stall_i;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_ok
    assign port_needs_credit[p] = !req_i[p].write;
    assign rr_ok[p] = req_valid_i[p] && (!port_needs_credit[p] || (credit_q[p] != '0));
  end

  assign rr_ok[RrFlush] = flush_valid_i;

  // A snoop to a line whose owning tracker is idle parks on it at once and
  // leaves the slot to another op, even in a bubble.
  assign park_o = init_done_i && snp_valid_i && probe_hit_i;
  assign snp_ok = snp_valid_i && !probe_hit_i;

  assign trk_needs_credit = (trk_op_i.kind == TrkOpReplay) && !trk_op_i.write;
  assign trk_ok = trk_op_valid_i && (!trk_needs_credit || (credit_q[trk_op_i.port] != '0));

  assign trk_urgent   = trk_ok && trk_op_i.urgent;
  assign trk_complete = trk_ok && !trk_op_i.urgent && (trk_op_i.kind == TrkOpComplete);
  assign trk_replay   = trk_ok && !trk_op_i.urgent && (trk_op_i.kind == TrkOpReplay);

  // ===========================================================================
  // Priority
  // ===========================================================================

  logic             complete_turn;
  logic             grant_trk;
  logic             grant_snp;
  logic             grant_rr;
  logic [RrSrc-1:0] rr_mask;
  logic [RrSrc-1:0] rr_grant;
  logic             rr_found;
  logic [RrW-1:0]   rr_winner;

  // every fourth slot goes to a waiting completion unless snoops back up
  assign complete_turn = trk_complete && !snp_backlog_i && (starve_q == StarveW'(StarveSlots));

  always_comb begin
    grant_trk = 1'b0;
    grant_snp = 1'b0;
    grant_rr  = 1'b0;
    if (!bubble) begin
      if (trk_urgent || complete_turn) begin
        grant_trk = 1'b1;
      end else if (snp_ok) begin
        grant_snp = 1'b1;
      end else if (trk_complete || trk_replay) begin
        grant_trk = 1'b1;
      end else begin
        grant_rr = |rr_ok && !fill_hold_i;
      end
    end
  end

  // round robin over the ports and the flush engine
  always_comb begin
    for (int i = 0; i < RrSrc; i++) begin
      rr_mask[i] = (RrW'(i) >= rr_q);
    end
    rr_found  = 1'b0;
    rr_winner = '0;
    for (int i = 0; i < RrSrc; i++) begin
      if (!rr_found && rr_ok[i] && rr_mask[i]) begin
        rr_found  = 1'b1;
        rr_winner = RrW'(i);
      end
    end
    for (int i = 0; i < RrSrc; i++) begin
      if (!rr_found && rr_ok[i]) begin
        rr_found  = 1'b1;
        rr_winner = RrW'(i);
      end
    end
    rr_grant = '0;
    if (grant_rr) begin
      rr_grant[rr_winner] = 1'b1;
    end
  end

  assign req_ready_o    = rr_grant[NumPorts-1:0];
  assign flush_ready_o  = rr_grant[RrFlush];
  assign snp_ready_o    = grant_snp || park_o;
  assign snp_park_o     = park_o;
  assign trk_op_ready_o = grant_trk;
  assign grant_o        = grant_trk || grant_snp || grant_rr;

  // ===========================================================================
  // Granted op
  // ===========================================================================

  always_comb begin
    op_o    = '0;
    wdata_o = '0;
    if (grant_trk) begin
      op_o.kind         = (trk_op_i.kind == TrkOpComplete) ? OpComplete : OpReplay;
      op_o.addr         = trk_op_i.addr;
      op_o.port         = trk_op_i.port;
      op_o.buf_idx      = trk_op_i.buf_idx;
      op_o.write        = trk_op_i.write;
      op_o.full         = trk_op_i.full;
      op_o.alloc        = (trk_op_i.opcode != D2hRdCurr);
      op_o.own          = !trk_op_i.write && (trk_op_i.opcode == D2hRdOwn);
      op_o.owned_replay = trk_op_i.owned_replay;
      op_o.credit       = trk_needs_credit;
      op_o.may_write    = (trk_op_i.kind == TrkOpComplete) && trk_op_i.write;
      op_o.trk          = trk_op_i.idx;
      op_o.go_err       = trk_op_i.go_err;
      op_o.go_state     = trk_op_i.go_state;
      op_o.has_way      = trk_op_i.has_way;
      op_o.way          = trk_op_i.way;
      op_o.commit_idx   = trk_op_i.commit_idx;
    end else if (grant_snp) begin
      op_o.kind    = OpSnoop;
      op_o.addr    = snp_i.addr;
      op_o.slot    = snp_i.slot;
      op_o.snp_op  = snp_i.opcode;
      op_o.sdb_idx = snp_i.sdb_idx;
    end else if (rr_grant[RrFlush]) begin
      op_o.kind = OpFlush;
      op_o.addr = LineAddrW'({flush_set_i, BankW'(BankId)});
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (rr_grant[p]) begin
          op_o.kind      = OpPort;
          op_o.addr      = req_i[p].addr;
          op_o.port      = port_t'(p);
          op_o.buf_idx   = req_i[p].buf_idx;
          op_o.write     = req_i[p].write;
          op_o.alloc     = req_i[p].alloc || req_i[p].write;
          op_o.own       = req_i[p].own && req_i[p].alloc && !req_i[p].write;
          op_o.full      = req_i[p].full;
          op_o.credit    = port_needs_credit[p];
          op_o.may_write = req_i[p].write;
          op_o.may_merge = req_i[p].write && !req_i[p].full;
          wdata_o.be     = req_i[p].be;
          wdata_o.data   = req_i[p].data;
        end
      end
    end
  end

  // ===========================================================================
  // State updates
  // ===========================================================================

  // A partial merge holds its way's macros for a second cycle. Only a port
  // write merges, because every write completion writes a whole line.
  assign merge_d = grant_o && op_o.may_merge;

  always_comb begin
    starve_d = starve_q;
    if (grant_trk && (trk_op_i.kind == TrkOpComplete) && !trk_op_i.urgent) begin
      starve_d = '0;
    end else if (grant_snp && trk_complete) begin
      if (starve_q != StarveW'(StarveSlots)) begin
        starve_d = starve_q + 1'b1;
      end
    end else if (!trk_complete && !trk_urgent) begin
      // An urgent offer keeps the count of the completion it displaced.
      starve_d = '0;
    end
  end

  assign rr_d = grant_rr ? ((rr_winner == RrW'(RrSrc - 1)) ? '0 : rr_winner + 1'b1) : rr_q;

  // landing credits, at most one taken and one given back by T2 per cycle
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      credit_d[p] = credit_q[p];
      if (grant_o && op_o.credit && (op_o.port == port_t'(p))) begin
        credit_d[p] = credit_d[p] - 1'b1;
      end
      if (credit_ret_valid_i && (credit_ret_port_i == port_t'(p))) begin
        credit_d[p] = credit_d[p] + 1'b1;
      end
      if (land_pop_i[p]) begin
        credit_d[p] = credit_d[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        credit_q[p] <= LandCntW'(LandDepth);
      end
      starve_q <= '0;
      rr_q     <= '0;
      merge_q  <= 1'b0;
    end else begin
      credit_q <= credit_d;
      starve_q <= starve_d;
      rr_q     <= rr_d;
      merge_q  <= merge_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_ONEHOT0(a_grant_onehot, {grant_trk, grant_snp, rr_grant}, clk_i, rst_ni)
  `HWD_ASSERT(a_grant_not_in_bubble, bubble |-> !grant_o, clk_i, rst_ni)
  `HWD_ASSERT(a_grant_has_credit,
              grant_o && op_o.credit |-> credit_q[op_o.port] != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_park_no_slot, park_o |-> !grant_snp && snp_ready_o, clk_i, rst_ni)
  `HWD_ASSERT(a_rr_winner_range, grant_rr |-> rr_winner < RrW'(RrSrc), clk_i, rst_ni)

  for (genvar p = 0; p < NumPorts; p++) begin : g_credit_chk
    `HWD_ASSERT(a_credit_range, credit_q[p] <= LandCntW'(LandDepth), clk_i, rst_ni)
    `HWD_ASSERT(a_credit_no_wrap,
                !(credit_q[p] == '0 && grant_o && op_o.credit && op_o.port == port_t'(p)),
                clk_i, rst_ni)
    `HWD_ASSERT_STABLE(a_req_stable, req_valid_i[p], req_ready_o[p], req_i[p], clk_i, rst_ni)
  end

  // the install at T2 relies on the slice folding illegal GO states into go_err
  `HWD_ASSERT(a_complete_go_state,
              trk_op_valid_i && (trk_op_i.kind == TrkOpComplete) && trk_op_i.has_way
              && !trk_op_i.write && !trk_op_i.go_err && (trk_op_i.opcode != D2hRdCurr)
              |-> ((trk_op_i.opcode == D2hRdShared) && (trk_op_i.go_state == MesiS))
                  || ((trk_op_i.opcode == D2hRdOwn)
                      && ((trk_op_i.go_state == MesiE) || (trk_op_i.go_state == MesiM))),
              clk_i, rst_ni)
  `HWD_ASSERT(a_merge_port_only, grant_o && op_o.may_merge |-> grant_rr && (op_o.kind == OpPort),
              clk_i, rst_ni)
  `HWD_ASSERT(a_owned_replay_write,
              trk_op_valid_i && trk_op_i.owned_replay
              |-> (trk_op_i.kind == TrkOpComplete) && trk_op_i.write, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_snp_stable, snp_valid_i, snp_ready_o, snp_i, clk_i, rst_ni)
  `HWD_ASSERT(a_trk_op_held, trk_op_valid_i && !trk_op_ready_o |=> trk_op_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_flush_stable, flush_valid_i, flush_ready_o, flush_set_i, clk_i, rst_ni)

  // A displaced completion is granted within DisplaceBound cycles of its
  // first displacement while the snoop queue holds no backlog. The bound
  // takes 3 snoops, 2 tag write bubbles and a fill stall in five cycles, each
  // at one of its own offers and each followed by an urgent grant.
`ifndef SYNTHESIS
  localparam int unsigned DisplaceBound = 19;
  localparam int unsigned DisplaceW     = $clog2(DisplaceBound + 2);

  logic                 offer_open_q;
  trk_idx_t             offer_idx_q;
  logic                 displaced;
  logic                 disp_valid_q;
  trk_idx_t             disp_idx_q;
  logic [DisplaceW-1:0] disp_age_q;
  logic                 disp_clean_q;
  logic                 disp_grant;

  assign displaced  = offer_open_q && (!trk_op_valid_i || (trk_op_i.idx != offer_idx_q));
  assign disp_grant = grant_trk && (trk_op_i.idx == disp_idx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_open_q <= 1'b0;
      offer_idx_q  <= '0;
      disp_valid_q <= 1'b0;
      disp_idx_q   <= '0;
      disp_age_q   <= '0;
      disp_clean_q <= 1'b0;
    end else begin
      offer_open_q <= trk_op_valid_i && !grant_trk && (trk_op_i.kind == TrkOpComplete) &&
                      !trk_op_i.urgent;
      offer_idx_q  <= trk_op_i.idx;
      if (disp_valid_q) begin
        if (disp_grant) begin
          disp_valid_q <= 1'b0;
        end else begin
          if (disp_age_q != '1) begin
            disp_age_q <= disp_age_q + 1'b1;
          end
          disp_clean_q <= disp_clean_q && !snp_backlog_i;
        end
      end else if (displaced) begin
        disp_valid_q <= 1'b1;
        disp_idx_q   <= offer_idx_q;
        disp_age_q   <= DisplaceW'(1);
        disp_clean_q <= !snp_backlog_i;
      end
    end
  end

  `HWD_ASSERT(a_displaced_granted, disp_valid_q && disp_clean_q && !snp_backlog_i &&
              (disp_age_q >= DisplaceW'(DisplaceBound)) |-> disp_grant, clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// hwd_tb_cover.sv : functional cover points bound into the RTL
// =============================================================================

// Every point is a concurrent cover property. Verilator merges the counts of
// all instances of a module, so a point that must be seen per bank, lane or
// channel is written once for each.

`define HWD_TB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// =============================================================================
// Bank decision at T2
// =============================================================================

module hwd_tb_cover_decide
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic               t2_valid_i,
  input pipe_op_t           t2_op_i,
  input t2_view_t           view_i,
  input logic               hit,
  input mesi_e              hit_mesi,
  input logic               hit_busy,
  input trk_idx_t           head,
  input trk_status_t        trk_status_i,
  input logic               in_flush,
  input logic               refuse,
  input logic               trk_free_valid_i,
  input logic               vic_ok,
  input logic               vic_dirty,
  input logic               vb_free_valid_i,
  input logic               flush_all_i,
  input logic               flush_found,
  input mesi_e              flush_mesi,
  input logic [NumWays-1:0] flush_live,
  input logic [NumWays-1:0] way_busy
);

  import hwd_trk_pkg::*;

  logic snoop;
  logic parks;
  logic stable;
  logic victim;
  logic head_waits;
  logic port;
  logic flush;
  logic flush_busy;
  logic own_nodata_head;

  assign snoop      = t2_valid_i && (t2_op_i.kind == OpSnoop);
  assign parks      = hit_busy && trk_status_i.live && trk_status_i.owned;
  assign stable     = snoop && !parks;
  assign victim     = stable && (hit_mesi == MesiI) && view_i.vb.hit;
  assign head_waits = snoop && hit_busy && trk_status_i.live && !trk_status_i.owned;
  assign port       = t2_valid_i && (t2_op_i.kind == OpPort);
  assign flush      = t2_valid_i && (t2_op_i.kind == OpFlush);
  assign flush_busy = flush && |(flush_live & way_busy);

  // The head tracker's request record sits in the bank's tracker slice.
  assign own_nodata_head = (u_trk.rec_q[head].opcode == D2hRdOwnNoData);

  // ---------------------------------------------------------------------------
  // Snoop against the stable line state
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_snp_data_i, stable && hit_mesi == MesiI && !view_i.vb.hit && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_data_s, stable && hit_mesi == MesiS && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_data_e, stable && hit_mesi == MesiE && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_data_m, stable && hit_mesi == MesiM && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_inv_i,  stable && hit_mesi == MesiI && !view_i.vb.hit && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_inv_s,  stable && hit_mesi == MesiS && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_inv_e,  stable && hit_mesi == MesiE && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_inv_m,  stable && hit_mesi == MesiM && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_cur_i,  stable && hit_mesi == MesiI && !view_i.vb.hit && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_cur_s,  stable && hit_mesi == MesiS && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_cur_e,  stable && hit_mesi == MesiE && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_cur_m,  stable && hit_mesi == MesiM && t2_op_i.snp_op == SnpCur)

  // ---------------------------------------------------------------------------
  // Snoop against a victim entry
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_snp_data_vic_e, victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiE && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_data_vic_m, victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiM && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_data_vic_pulled, victim && view_i.vb.pulled && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_inv_vic_e,  victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiE && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_inv_vic_m,  victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiM && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_inv_vic_pulled, victim && view_i.vb.pulled && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_cur_vic_e,  victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiE && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_cur_vic_m,  victim && !view_i.vb.pulled && !view_i.vb.taken && view_i.vb.state == MesiM && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_cur_vic_pulled, victim && view_i.vb.pulled && t2_op_i.snp_op == SnpCur)

  // ---------------------------------------------------------------------------
  // Snoop against a head tracker without GO
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_snp_data_head_no_go, head_waits && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_inv_head_no_go,  head_waits && t2_op_i.snp_op == SnpInv)
  `HWD_TB_COVER(c_snp_cur_head_no_go,  head_waits && t2_op_i.snp_op == SnpCur)
  `HWD_TB_COVER(c_snp_data_nodata_no_go, head_waits && own_nodata_head && t2_op_i.snp_op == SnpData)
  `HWD_TB_COVER(c_snp_parked_at_t2, snoop && parks)

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_write_hit_e_partial, port && !refuse && t2_op_i.write && !t2_op_i.full && hit && !hit_busy && hit_mesi == MesiE)
  `HWD_TB_COVER(c_write_hit_e_full,    port && !refuse && t2_op_i.write && t2_op_i.full && hit && !hit_busy && hit_mesi == MesiE)
  `HWD_TB_COVER(c_refuse_flush,     port && in_flush)
  `HWD_TB_COVER(c_refuse_trk_full,  port && refuse && !in_flush && !trk_free_valid_i)
  `HWD_TB_COVER(c_refuse_ways_busy, port && refuse && !in_flush && trk_free_valid_i && !hit && !vic_ok)
  `HWD_TB_COVER(c_refuse_vb_full,   port && refuse && !in_flush && trk_free_valid_i && vic_ok && vic_dirty && !vb_free_valid_i)

  // ---------------------------------------------------------------------------
  // Flush walk
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_flush_all_s,      flush && flush_all_i && flush_found && flush_mesi == MesiS)
  `HWD_TB_COVER(c_flush_all_e,      flush && flush_all_i && flush_found && flush_mesi == MesiE)
  `HWD_TB_COVER(c_flush_all_m,      flush && flush_all_i && flush_found && flush_mesi == MesiM)
  `HWD_TB_COVER(c_flush_all_busy,   flush_busy && flush_all_i)
  `HWD_TB_COVER(c_flush_range_s,    flush && !flush_all_i && flush_found && flush_mesi == MesiS)
  `HWD_TB_COVER(c_flush_range_e,    flush && !flush_all_i && flush_found && flush_mesi == MesiE)
  `HWD_TB_COVER(c_flush_range_m,    flush && !flush_all_i && flush_found && flush_mesi == MesiM)
  `HWD_TB_COVER(c_flush_range_busy, flush_busy && !flush_all_i)

endmodule

bind hwd_bank_decide hwd_tb_cover_decide u_tb_cover (.*);

// =============================================================================
// Tracker slice
// =============================================================================

module hwd_tb_cover_slice
  import hwd_pkg::*;
  import hwd_trk_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input trk_ctl_t      [  TrkPerBank-1:0]    ctl_q,
  input trk_rec_t      [  TrkPerBank-1:0]    rec_q,
  input trk_go_evt_t                         go_evt,
  input trk_half_evt_t [NumDataLanes-1:0]    seen_evt,
  input logic                                park_valid_i,
  input trk_park_t                           park_i,
  input logic                                dpark_valid_i,
  input trk_park_t                           dpark_i,
  input logic                                alloc_valid_i,
  input trk_alloc_t                          alloc_i,
  input logic          [     TrkIdxW:0]      live_count_o
);

  logic        park;
  trk_park_t   parked;
  logic [1:0]  park_seen;
  logic [1:0]  go_seen;
  logic [1:0]  lane0_seen;
  logic [1:0]  lane1_seen;
  logic        lane0_go;
  logic        lane1_go;

  assign park       = park_valid_i || dpark_valid_i;
  assign parked     = park_valid_i ? park_i : dpark_i;
  assign park_seen  = ctl_q[parked.idx].seen;
  assign go_seen    = ctl_q[go_evt.idx].seen;
  assign lane0_seen = ctl_q[seen_evt[0].idx].seen;
  assign lane1_seen = ctl_q[seen_evt[1].idx].seen;
  assign lane0_go   = ctl_q[seen_evt[0].idx].got_go;
  assign lane1_go   = ctl_q[seen_evt[1].idx].got_go;

  // ---------------------------------------------------------------------------
  // GO against the halves
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_go_before_halves,  go_evt.valid && rec_q[go_evt.idx].opcode != D2hRdOwnNoData && go_seen == 2'b00)
  `HWD_TB_COVER(c_go_between_halves, go_evt.valid && $onehot(go_seen))
  `HWD_TB_COVER(c_go_after_halves,   go_evt.valid && go_seen == 2'b11)
  `HWD_TB_COVER(c_go_nodata,         go_evt.valid && rec_q[go_evt.idx].opcode == D2hRdOwnNoData)

  // first and second half on each lane, before and after GO
  `HWD_TB_COVER(c_lane0_first_before_go,  seen_evt[0].valid && lane0_seen == 2'b00 && !lane0_go)
  `HWD_TB_COVER(c_lane0_first_after_go,   seen_evt[0].valid && lane0_seen == 2'b00 && lane0_go)
  `HWD_TB_COVER(c_lane0_second_before_go, seen_evt[0].valid && lane0_seen != 2'b00 && !lane0_go)
  `HWD_TB_COVER(c_lane0_second_after_go,  seen_evt[0].valid && lane0_seen != 2'b00 && lane0_go)
  `HWD_TB_COVER(c_lane1_first_before_go,  seen_evt[1].valid && lane1_seen == 2'b00 && !lane1_go)
  `HWD_TB_COVER(c_lane1_first_after_go,   seen_evt[1].valid && lane1_seen == 2'b00 && lane1_go)
  `HWD_TB_COVER(c_lane1_second_before_go, seen_evt[1].valid && lane1_seen != 2'b00 && !lane1_go)
  `HWD_TB_COVER(c_lane1_second_after_go,  seen_evt[1].valid && lane1_seen != 2'b00 && lane1_go)
  `HWD_TB_COVER(c_halves_both_lanes,      seen_evt[0].valid && seen_evt[1].valid && seen_evt[0].idx == seen_evt[1].idx)

  // ---------------------------------------------------------------------------
  // Snoop parked on a tracker
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_park_data_no_half,  park && parked.opcode == SnpData && park_seen == 2'b00)
  `HWD_TB_COVER(c_park_data_one_half, park && parked.opcode == SnpData && $onehot(park_seen))
  `HWD_TB_COVER(c_park_data_halves,   park && parked.opcode == SnpData && park_seen == 2'b11)
  `HWD_TB_COVER(c_park_inv_no_half,   park && parked.opcode == SnpInv && park_seen == 2'b00)
  `HWD_TB_COVER(c_park_inv_one_half,  park && parked.opcode == SnpInv && $onehot(park_seen))
  `HWD_TB_COVER(c_park_inv_halves,    park && parked.opcode == SnpInv && park_seen == 2'b11)
  `HWD_TB_COVER(c_park_cur_no_half,   park && parked.opcode == SnpCur && park_seen == 2'b00)
  `HWD_TB_COVER(c_park_cur_one_half,  park && parked.opcode == SnpCur && $onehot(park_seen))
  `HWD_TB_COVER(c_park_cur_halves,    park && parked.opcode == SnpCur && park_seen == 2'b11)

  // named races
  `HWD_TB_COVER(c_park_exclusive_go_before_halves,
                park && rec_q[parked.idx].opcode == D2hRdOwn && !ctl_q[parked.idx].owned_replay &&
                ctl_q[parked.idx].go_state inside {MesiE, MesiM} && park_seen != 2'b11)
  `HWD_TB_COVER(c_park_nodata_snp_data,
                park && rec_q[parked.idx].opcode == D2hRdOwnNoData && parked.opcode == SnpData)
  `HWD_TB_COVER(c_park_owned_replay, park && ctl_q[parked.idx].owned_replay)

  // ---------------------------------------------------------------------------
  // Chains and occupancy
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_chain_three, alloc_valid_i && alloc_i.chained && ctl_q[alloc_i.head].succ_valid)
  `HWD_TB_COVER(c_slice_full, live_count_o == (TrkIdxW + 1)'(TrkPerBank))

endmodule

bind hwd_trk_slice hwd_tb_cover_slice u_tb_cover (.*);

// =============================================================================
// D2H channels
// =============================================================================

module hwd_tb_cover_d2h
  import hwd_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NumBanks:0]   req_valid,
  input logic                req_credit,
  input logic                snp_rsp_valid_i,
  input logic                rsp_credit,
  input logic                snp_data_valid_i,
  input logic                vb_data_valid_i,
  input logic                data_credit
);

  `HWD_TB_COVER(c_d2h_req_no_credit,  |req_valid && !req_credit)
  `HWD_TB_COVER(c_d2h_rsp_no_credit,  snp_rsp_valid_i && !rsp_credit)
  `HWD_TB_COVER(c_d2h_data_no_credit, (snp_data_valid_i || vb_data_valid_i) && !data_credit)
  `HWD_TB_COVER(c_d2h_data_snoop_and_pull, snp_data_valid_i && vb_data_valid_i)

endmodule

bind hwd_d2h_tx hwd_tb_cover_d2h u_tb_cover (.*);

// =============================================================================
// Error log
// =============================================================================

module hwd_tb_cover_err
  import hwd_pkg::*;
#(
  parameter int unsigned NumSrc = NumErrSrc
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input err_evt_t [NumSrc-1:0] evt_i
);

  logic [NumErrClasses-1:0] seen;

  always_comb begin
    seen = '0;
    for (int s = 0; s < NumSrc; s++) begin
      if (evt_i[s].valid) begin
        seen[evt_i[s].cls] = 1'b1;
      end
    end
  end

  `HWD_TB_COVER(c_err_rsp_cqid,    seen[ErrRspCqid])
  `HWD_TB_COVER(c_err_data_cqid,   seen[ErrDataCqid])
  `HWD_TB_COVER(c_err_dup_go,      seen[ErrDupGo])
  `HWD_TB_COVER(c_err_dup_half,    seen[ErrDupHalf])
  `HWD_TB_COVER(c_err_data_none,   seen[ErrDataNone])
  `HWD_TB_COVER(c_err_go_state,    seen[ErrGoState])
  `HWD_TB_COVER(c_err_pull_order,  seen[ErrPullOrder])
  `HWD_TB_COVER(c_err_cmp_order,   seen[ErrCmpOrder])
  `HWD_TB_COVER(c_err_snp_dup,     seen[ErrSnpDup])
  `HWD_TB_COVER(c_err_req_credit,  seen[ErrReqCredit])
  `HWD_TB_COVER(c_err_rsp_credit,  seen[ErrRspCredit])
  `HWD_TB_COVER(c_err_data_credit, seen[ErrDataCredit])
  `HWD_TB_COVER(c_err_two_classes, !$onehot0(seen))

endmodule

bind hwd_err_log hwd_tb_cover_err #(.NumSrc(NumSrc)) u_tb_cover (.*);

// =============================================================================
// Block ports and occupancy
// =============================================================================

module hwd_tb_cover_top
  import hwd_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic    [NumPorts-1:0]        axi_ar_valid_i,
  input logic    [NumPorts-1:0]        axi_ar_ready_o,
  input axi_ax_t [NumPorts-1:0]        axi_ar_i,
  input logic    [NumPorts-1:0]        axi_aw_valid_i,
  input logic    [NumPorts-1:0]        axi_aw_ready_o,
  input axi_ax_t [NumPorts-1:0]        axi_aw_i,
  input logic    [NumPorts-1:0]        axi_w_valid_i,
  input logic    [NumPorts-1:0]        axi_w_ready_o,
  input logic    [NumPorts-1:0]        axi_r_valid_o,
  input logic    [NumPorts-1:0]        axi_r_ready_i,
  input logic    [NumPorts-1:0]        axi_b_valid_o,
  input logic    [NumPorts-1:0]        axi_b_ready_i,
  input logic    [NumBanks-1:0][TrkIdxW:0] trk_live,
  input logic    [VicIdxW:0]           vb_live,
  input logic    [SnpSlotW:0]          snp_live
);

  localparam int unsigned AllTrackers = NumBanks * TrkPerBank;

  // ---------------------------------------------------------------------------
  // AXI bursts at acceptance
  // ---------------------------------------------------------------------------

  // A WRAP burst is aligned to its size by rule, so its offset case is a
  // start inside the wrap span rather than at its boundary.
  function automatic logic [2:0] burst_cases(axi_ax_t ax, axi_burst_e kind);
    logic [AddrW-1:0] size_mask;
    logic [AddrW-1:0] span_mask;
    logic             narrow;
    logic             offset;
    size_mask = (AddrW'(1) << ax.size) - 1'b1;
    span_mask = ((AddrW'(ax.len) + 1'b1) << ax.size) - 1'b1;
    narrow    = ax.size < 3'd5;
    offset    = (kind == AxiBurstWrap) ? ((ax.addr & span_mask) != '0)
                                       : ((ax.addr & size_mask) != '0);
    return {ax.burst == kind, narrow, offset};
  endfunction

  logic [2:0] rd_incr;
  logic [2:0] rd_wrap;
  logic [2:0] rd_fixed;
  logic [2:0] wr_incr;
  logic [2:0] wr_wrap;
  logic [2:0] wr_fixed;

  always_comb begin
    rd_incr  = '0;
    rd_wrap  = '0;
    rd_fixed = '0;
    wr_incr  = '0;
    wr_wrap  = '0;
    wr_fixed = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_ar_valid_i[p] && axi_ar_ready_o[p]) begin
        rd_incr  |= burst_cases(axi_ar_i[p], AxiBurstIncr);
        rd_wrap  |= burst_cases(axi_ar_i[p], AxiBurstWrap);
        rd_fixed |= burst_cases(axi_ar_i[p], AxiBurstFixed);
      end
      if (axi_aw_valid_i[p] && axi_aw_ready_o[p]) begin
        wr_incr  |= burst_cases(axi_aw_i[p], AxiBurstIncr);
        wr_wrap  |= burst_cases(axi_aw_i[p], AxiBurstWrap);
        wr_fixed |= burst_cases(axi_aw_i[p], AxiBurstFixed);
      end
    end
  end

  `HWD_TB_COVER(c_ar_incr_narrow,    rd_incr[2]  && rd_incr[1])
  `HWD_TB_COVER(c_ar_incr_unaligned, rd_incr[2]  && rd_incr[0])
  `HWD_TB_COVER(c_ar_wrap_narrow,    rd_wrap[2]  && rd_wrap[1])
  `HWD_TB_COVER(c_ar_wrap_unaligned, rd_wrap[2]  && rd_wrap[0])
  `HWD_TB_COVER(c_ar_fixed_narrow,   rd_fixed[2] && rd_fixed[1])
  `HWD_TB_COVER(c_ar_fixed_unaligned, rd_fixed[2] && rd_fixed[0])
  `HWD_TB_COVER(c_aw_incr_narrow,    wr_incr[2]  && wr_incr[1])
  `HWD_TB_COVER(c_aw_incr_unaligned, wr_incr[2]  && wr_incr[0])
  `HWD_TB_COVER(c_aw_wrap_narrow,    wr_wrap[2]  && wr_wrap[1])
  `HWD_TB_COVER(c_aw_wrap_unaligned, wr_wrap[2]  && wr_wrap[0])
  `HWD_TB_COVER(c_aw_fixed_narrow,   wr_fixed[2] && wr_fixed[1])
  `HWD_TB_COVER(c_aw_fixed_unaligned, wr_fixed[2] && wr_fixed[0])

  // ---------------------------------------------------------------------------
  // AXI channels held without ready
  // ---------------------------------------------------------------------------

  `HWD_TB_COVER(c_ar_held, |(axi_ar_valid_i & ~axi_ar_ready_o))
  `HWD_TB_COVER(c_aw_held, |(axi_aw_valid_i & ~axi_aw_ready_o))
  `HWD_TB_COVER(c_w_held,  |(axi_w_valid_i & ~axi_w_ready_o))
  `HWD_TB_COVER(c_r_held,  |(axi_r_valid_o & ~axi_r_ready_i))
  `HWD_TB_COVER(c_b_held,  |(axi_b_valid_o & ~axi_b_ready_i))

  // ---------------------------------------------------------------------------
  // H2D channels without a host credit
  // ---------------------------------------------------------------------------

  // The block frees H2D Response and Data entries at the rate they arrive,
  // so only the request channel can run the host out of credits with legal
  // traffic. A message sent without a credit is seen on every channel.
  `HWD_TB_COVER(c_h2d_req_used_up, $fell(u_chan.u_h2d_req.u_credit.host_q != '0))
  `HWD_TB_COVER(c_h2d_req_no_credit,
                u_chan.u_h2d_req.u_credit.msg_valid_i && !u_chan.u_h2d_req.u_credit.accept_o)
  `HWD_TB_COVER(c_h2d_rsp_no_credit,
                u_chan.u_h2d_rsp.u_credit.msg_valid_i && !u_chan.u_h2d_rsp.u_credit.accept_o)
  `HWD_TB_COVER(c_h2d_data0_no_credit,
                u_chan.g_lane[0].u_h2d_data.u_credit.msg_valid_i &&
                !u_chan.g_lane[0].u_h2d_data.u_credit.accept_o)
  `HWD_TB_COVER(c_h2d_data1_no_credit,
                u_chan.g_lane[1].u_h2d_data.u_credit.msg_valid_i &&
                !u_chan.g_lane[1].u_h2d_data.u_credit.accept_o)

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  logic [TrkIdxW+2:0] live_total;
  logic               all_live_q;

  always_comb begin
    live_total = '0;
    for (int b = 0; b < NumBanks; b++) begin
      live_total += (TrkIdxW + 3)'(trk_live[b]);
    end
  end

  // The reset clears the counts at once, so the count of the cycle before is
  // kept in a register of its own that the reset leaves alone.
  always_ff @(posedge clk_i) begin
    all_live_q <= (live_total == (TrkIdxW + 3)'(AllTrackers));
  end

  `HWD_TB_COVER(c_all_trackers_live, live_total == (TrkIdxW + 3)'(AllTrackers))
  `HWD_TB_COVER(c_snoop_slots_full,  snp_live == (SnpSlotW + 1)'(NumSnpSlots))
  `HWD_TB_COVER(c_victims_full,      vb_live == (VicIdxW + 1)'(NumVictims))

  c_reset_all_live : cover property (@(posedge clk_i) !rst_ni && all_live_q);

endmodule

bind hwd_dcoh hwd_tb_cover_top u_tb_cover (.*);

`undef HWD_TB_COVER

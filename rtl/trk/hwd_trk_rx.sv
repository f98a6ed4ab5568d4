// =============================================================================
// hwd_trk_rx.sv : GO and data half matching, fill outputs
// =============================================================================

module hwd_trk_rx
  import hwd_pkg::*;
  import hwd_trk_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,

  // tracker table
  // verilator lint_off UNUSEDSIGNAL
  // The whole table is offered, and only the matching fields are read here.
  input  trk_ctl_t      [TrkPerBank-1:0]                 ctl_i,
  input  trk_rec_t      [TrkPerBank-1:0]                 rec_i,
  // verilator lint_on UNUSEDSIGNAL
  output trk_go_evt_t                                    go_o,
  output trk_half_evt_t [NumDataLanes-1:0]               seen_o,
  output trk_half_evt_t [NumDataLanes-1:0]               rcv_o,

  // H2D Response and Data
  input  logic                                           h2d_rsp_valid_i,
  output logic                                           h2d_rsp_ready_o,
  input  h2d_rsp_t                                       h2d_rsp_i,
  input  logic          [NumDataLanes-1:0]               h2d_data_valid_i,
  output logic          [NumDataLanes-1:0]               h2d_data_ready_o,
  input  h2d_data_t     [NumDataLanes-1:0]               h2d_data_i,

  // data array fill queue and port read buffers
  output logic          [NumDataLanes-1:0]               fill_valid_o,
  input  logic          [NumDataLanes-1:0]               fill_ready_i,
  output fill_half_t    [NumDataLanes-1:0]               fill_o,
  output logic          [NumDataLanes-1:0]               rb_fill_valid_o,
  output rb_fill_t      [NumDataLanes-1:0]               rb_fill_o,
  input  logic          [    NumPorts-1:0][NumDataLanes-1:0] rb_fill_ready_i,

  // errors
  output err_evt_t      [ ErrPerSlice-1:0]               err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned BankSelW = CqidW - TrkIdxW;
  localparam logic [BankSelW-1:0] OwnBank = BankSelW'(BankId);

  // ===========================================================================
  // GO
  // ===========================================================================

  trk_idx_t    go_idx;
  trk_state_e  go_trk_state;
  logic        go_issued;
  logic        go_seen;
  d2h_req_op_e go_opcode;
  logic        go_fire;
  logic        go_bad_cqid;
  err_evt_t    go_err;
  trk_go_evt_t go_evt;

  // A GO is never back-pressured, so a snoop behind it sees the owner.
  assign h2d_rsp_ready_o = 1'b1;

  assign go_fire     = h2d_rsp_valid_i;
  assign go_idx      = h2d_rsp_i.cqid[TrkIdxW-1:0];
  assign go_trk_state = ctl_i[go_idx].state;
  assign go_issued    = ctl_i[go_idx].issued;
  assign go_seen      = ctl_i[go_idx].got_go;
  assign go_opcode    = rec_i[go_idx].opcode;
  assign go_bad_cqid = (h2d_rsp_i.cqid[CqidW-1:TrkIdxW] != OwnBank) ||
                       (h2d_rsp_i.opcode != H2dGo) ||
                       (go_trk_state == TrkFree) || !go_issued ||
                       (go_opcode == D2hRdCurr);

  always_comb begin
    go_evt       = '0;
    go_evt.idx   = go_idx;
    go_evt.state = h2d_rsp_i.state;
    go_err       = '0;
    go_err.cqid  = h2d_rsp_i.cqid;
    go_err.uqid  = h2d_rsp_i.uqid;

    if (go_fire) begin
      if (go_bad_cqid) begin
        go_err.valid = 1'b1;
        go_err.cls   = ErrRspCqid;
      end else if (go_seen) begin
        go_err.valid = 1'b1;
        go_err.cls   = ErrDupGo;
      end else if (!trk_go_legal(go_opcode, h2d_rsp_i.state)) begin
        go_err.valid = 1'b1;
        go_err.cls   = ErrGoState;
        go_evt.valid = 1'b1;
        go_evt.state = MesiI;
        go_evt.err   = 1'b1;
      end else begin
        go_evt.valid = 1'b1;
        go_evt.err   = (h2d_rsp_i.state == MesiI);
      end
    end
  end

  assign go_o = go_evt;

  // ===========================================================================
  // Data halves
  // ===========================================================================

  // lane stage
  logic     [NumDataLanes-1:0] stage_fill_q;
  logic     [NumDataLanes-1:0] stage_rb_q;
  logic     [NumDataLanes-1:0] stage_write_q;
  trk_idx_t [NumDataLanes-1:0] stage_trk_q;
  logic     [NumDataLanes-1:0] stage_half_q;
  set_t     [NumDataLanes-1:0] stage_set_q;
  way_t     [NumDataLanes-1:0] stage_way_q;
  port_t    [NumDataLanes-1:0] stage_port_q;
  buf_idx_t [NumDataLanes-1:0] stage_buf_q;
  half_t    [NumDataLanes-1:0] stage_data_q;

  logic     [NumDataLanes-1:0] fill_left;
  logic     [NumDataLanes-1:0] rb_left;
  logic     [NumDataLanes-1:0] stage_free;
  logic     [NumDataLanes-1:0] data_fire;
  logic     [NumDataLanes-1:0] data_take;
  trk_idx_t [NumDataLanes-1:0] data_idx;
  trk_ctl_t [NumDataLanes-1:0] data_ctl;
  trk_rec_t [NumDataLanes-1:0] data_rec;
  err_evt_t [NumDataLanes-1:0] data_err;

  // consumers
  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane_out
    assign fill_left[l]  = stage_fill_q[l] && !fill_ready_i[l];
    assign rb_left[l]    = stage_rb_q[l] && !rb_fill_ready_i[stage_port_q[l]][l];
    assign stage_free[l] = !fill_left[l] && !rb_left[l];

    assign h2d_data_ready_o[l] = stage_free[l];
    assign data_fire[l]        = h2d_data_valid_i[l] && stage_free[l];
    assign data_idx[l]         = h2d_data_i[l].cqid[TrkIdxW-1:0];
    assign data_ctl[l]         = ctl_i[data_idx[l]];
    assign data_rec[l]         = rec_i[data_idx[l]];

    assign fill_valid_o[l]      = stage_fill_q[l];
    assign fill_o[l].write      = stage_write_q[l];
    assign fill_o[l].set        = stage_set_q[l];
    assign fill_o[l].way        = stage_way_q[l];
    assign fill_o[l].trk        = stage_trk_q[l];
    assign fill_o[l].half       = stage_half_q[l];
    assign fill_o[l].data       = stage_data_q[l];
    assign rb_fill_valid_o[l]   = stage_rb_q[l];
    assign rb_fill_o[l].port    = stage_port_q[l];
    assign rb_fill_o[l].buf_idx = stage_buf_q[l];
    assign rb_fill_o[l].half    = stage_half_q[l];
    assign rb_fill_o[l].data    = stage_data_q[l];

    // half leaves the stage
    assign rcv_o[l].valid = (stage_fill_q[l] || stage_rb_q[l]) && stage_free[l];
    assign rcv_o[l].idx   = stage_trk_q[l];
    assign rcv_o[l].half  = stage_half_q[l];
  end

  // checks
  always_comb begin
    for (int l = 0; l < NumDataLanes; l++) begin
      logic dup_lane;

      data_take[l]     = 1'b0;
      data_err[l]      = '0;
      data_err[l].cqid = h2d_data_i[l].cqid;

      // the same half on both lanes in one cycle: the lower lane wins
      dup_lane = 1'b0;
      for (int k = 0; k < l; k++) begin
        if (data_take[k] && (data_idx[k] == data_idx[l]) &&
            (h2d_data_i[k].half == h2d_data_i[l].half)) begin
          dup_lane = 1'b1;
        end
      end

      if (data_fire[l]) begin
        if ((h2d_data_i[l].cqid[CqidW-1:TrkIdxW] != OwnBank) ||
            (data_ctl[l].state == TrkFree) || !data_ctl[l].issued) begin
          data_err[l].valid = 1'b1;
          data_err[l].cls   = ErrDataCqid;
        end else if (data_rec[l].opcode == D2hRdOwnNoData) begin
          data_err[l].valid = 1'b1;
          data_err[l].cls   = ErrDataNone;
        end else if (data_ctl[l].seen[h2d_data_i[l].half] || dup_lane) begin
          data_err[l].valid = 1'b1;
          data_err[l].cls   = ErrDupHalf;
        end else begin
          data_take[l] = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane_seen
    assign seen_o[l].valid = data_take[l];
    assign seen_o[l].idx   = data_idx[l];
    assign seen_o[l].half  = h2d_data_i[l].half;
  end

  // stage pending flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_fill_q <= '0;
      stage_rb_q   <= '0;
    end else begin
      for (int l = 0; l < NumDataLanes; l++) begin
        if (data_take[l]) begin
          stage_fill_q[l] <= trk_installs(data_rec[l].has_way, data_rec[l].opcode);
          stage_rb_q[l]   <= !data_rec[l].write;
        end else begin
          stage_fill_q[l] <= fill_left[l];
          stage_rb_q[l]   <= rb_left[l];
        end
      end
    end
  end

  // stage payload
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDataLanes; l++) begin
      if (data_take[l]) begin
        stage_trk_q[l]   <= data_idx[l];
        stage_half_q[l]  <= h2d_data_i[l].half;
        stage_write_q[l] <= data_rec[l].write;
        stage_set_q[l]   <= addr_set(data_rec[l].addr);
        stage_way_q[l]   <= data_rec[l].way;
        stage_port_q[l]  <= data_rec[l].port;
        stage_buf_q[l]   <= data_rec[l].buf_idx;
        stage_data_q[l]  <= h2d_data_i[l].data;
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  err_evt_t [ErrPerSlice-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q[0] <= go_err;
      for (int l = 0; l < NumDataLanes; l++) begin
        err_q[1+l] <= data_err[l];
      end
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane_assert
    `HWD_ASSERT(a_rx_stage_known, !$isunknown({stage_fill_q[l], stage_rb_q[l]}), clk_i, rst_ni)
    `HWD_ASSERT(a_rx_stage_used, stage_fill_q[l] || stage_rb_q[l] |->
                !$isunknown({stage_trk_q[l], stage_half_q[l]}), clk_i, rst_ni)
    `HWD_ASSERT_STABLE(a_rx_fill_stable, fill_valid_o[l], fill_ready_i[l], fill_o[l], clk_i,
                       rst_ni)
    `HWD_ASSERT_STABLE(a_rx_rb_stable, rb_fill_valid_o[l], rb_fill_ready_i[rb_fill_o[l].port][l],
                       rb_fill_o[l], clk_i, rst_ni)
    `HWD_ASSERT(a_rx_take_one_error, !(data_take[l] && data_err[l].valid), clk_i, rst_ni)
    `HWD_ASSERT(a_rx_take_fresh, data_take[l] |-> !data_ctl[l].seen[h2d_data_i[l].half],
                clk_i, rst_ni)
    `HWD_ASSERT(a_rx_take_has_sink, data_take[l] |-> data_rec[l].has_way || !data_rec[l].write,
                clk_i, rst_ni)
  end

  `HWD_ASSERT(a_rx_go_fresh, go_evt.valid |-> !go_seen && go_issued, clk_i, rst_ni)
  `HWD_ASSERT(a_rx_go_or_error, go_fire |-> go_evt.valid || go_err.valid, clk_i, rst_ni)

endmodule

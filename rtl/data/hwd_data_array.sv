// =============================================================================
// hwd_data_array.sv : bank data macros, host halves and commit lines
// =============================================================================

module hwd_data_array
  import hwd_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // D1 access and D2 line out
  input  logic                                  op_valid_i,
  input  data_op_t                              op_i,
  output logic                                  out_valid_o,
  output data_out_t                             out_o,

  // host half read, one cycle ahead of the op
  input  logic                                  host_rd_valid_i,
  input  trk_idx_t                              host_rd_idx_i,

  // fill halves
  input  logic         [NumDataLanes-1:0]       fill_valid_i,
  output logic         [NumDataLanes-1:0]       fill_ready_o,
  input  fill_half_t   [NumDataLanes-1:0]       fill_i,
  output logic         [NumDataLanes-1:0]       fill_done_valid_o,
  output fill_done_t   [NumDataLanes-1:0]       fill_done_o,
  output logic                                  fill_stall_o,
  output logic                                  fill_hold_o,

  // commit buffer
  input  logic         [NumPorts-1:0]           resend_valid_i,
  input  resend_line_t [NumPorts-1:0]           resend_i,
  output logic                                  commit_loaded_o,
  output commit_idx_t                           commit_loaded_idx_o
);

  `include "hwd_assert.svh"

  localparam int unsigned NumHalves = LineW / HalfW;
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillWait  = 4;
  localparam int unsigned FillGap   = 12;

  typedef logic [LaneW-1:0] lane_t;

  typedef struct packed {
    data_op_e  op;
    set_t      set;
    way_t      way;
    data_dst_e dst;
    port_t     port;
    buf_idx_t  buf_idx;
    sdb_idx_t  sdb_idx;
    vic_idx_t  vic_idx;
    trk_idx_t  host_idx;
    line_be_t  be;
    line_t     data;
  } d1_op_t;

  typedef struct packed {
    line_be_t be;
    line_t    data;
  } commit_line_t;

  // ===========================================================================
  // Commit buffer
  // ===========================================================================

  commit_line_t [CommitDepth-1:0] commit_q;
  logic         [CommitDepth-1:0] commit_full_q;
  resend_line_t                   resend_sel;
  logic                           resend_any;
  logic                           commit_loaded_q;
  commit_idx_t                    commit_loaded_idx_q;
  logic                           commit_use;

  always_comb begin
    resend_sel = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (resend_valid_i[p]) begin
        resend_sel = resend_sel | resend_i[p];
      end
    end
  end

  assign resend_any = |resend_valid_i;
  assign commit_use = op_valid_i && op_i.use_commit && (op_i.op != DataRead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_loaded_q     <= 1'b0;
      commit_loaded_idx_q <= '0;
      commit_full_q       <= '0;
    end else begin
      commit_loaded_q <= resend_any;
      if (resend_any) begin
        commit_loaded_idx_q <= resend_sel.commit_idx;
      end
      if (commit_use) begin
        commit_full_q[op_i.commit_idx] <= 1'b0;
      end
      if (resend_any) begin
        commit_full_q[resend_sel.commit_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resend_any) begin
      commit_q[resend_sel.commit_idx] <= '{be: resend_sel.be, data: resend_sel.data};
    end
  end

  assign commit_loaded_o     = commit_loaded_q;
  assign commit_loaded_idx_o = commit_loaded_idx_q;

  // ===========================================================================
  // Fill queue
  // ===========================================================================

  logic       [NumDataLanes-1:0] fill_write;
  fill_half_t [NumDataLanes-1:0] fill_half;
  logic       [NumWays-1:0]      way_busy;
  logic       [NumWays-1:0]      way_port_busy;
  logic                          host_load_q;
  logic       [NumDataLanes-1:0] host_busy;
  trk_idx_t                      host_load_idx_q;
  data_out_t                     out_q;

  hwd_fill_queue #(
    .Depth     (FillDepth),
    .StallWait (FillWait),
    .PairGap   (FillGap)
  ) u_fill (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fill_valid_i  (fill_valid_i),
    .fill_ready_o  (fill_ready_o),
    .fill_i        (fill_i),
    .busy_i        (way_busy),
    .port_busy_i   (way_port_busy),
    .host_busy_i   (host_busy),
    .write_valid_o (fill_write),
    .write_o       (fill_half),
    .done_valid_o  (fill_done_valid_o),
    .done_o        (fill_done_o),
    .stall_o       (fill_stall_o),
    .hold_o        (fill_hold_o)
  );

  // ===========================================================================
  // Host half array
  // ===========================================================================

  // One regfile per lane and half, so both lanes can write halves of the
  // same position in one cycle. A select bit per tracker and half names the
  // lane that holds it. A line loaded by a replay on E or M goes into the
  // lane 0 regfiles from the D2 register, and lane 0 is held in that cycle.
  half_t [NumDataLanes-1:0][NumHalves-1:0] host_rdata;
  line_t                                   host_line;
  lane_t [TrkPerBank-1:0][NumHalves-1:0]   host_lane_q;
  lane_t [NumHalves-1:0]                   host_rd_lane_q;

  assign host_busy = NumDataLanes'(host_load_q);

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_host_lane
    for (genvar h = 0; h < NumHalves; h++) begin : g_host_half
      logic     we;
      trk_idx_t waddr;
      half_t    wdata;

      always_comb begin
        we    = fill_write[l] && fill_half[l].write && (fill_half[l].half == 1'(h));
        waddr = fill_half[l].trk;
        wdata = fill_half[l].data;
        if ((l == 0) && host_load_q) begin
          we    = 1'b1;
          waddr = host_load_idx_q;
          wdata = out_q.data[h*HalfW+:HalfW];
        end
      end

      hwd_rf_1r1w #(
        .Depth (TrkPerBank),
        .Width (HalfW)
      ) u_rf (
        .clk_i   (clk_i),
        .we_i    (we),
        .waddr_i (waddr),
        .wdata_i (wdata),
        .wmask_i ('1),
        .re_i    (host_rd_valid_i),
        .raddr_i (host_rd_idx_i),
        .rdata_o (host_rdata[l][h])
      );
    end
  end

  // lane select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_lane_q    <= '0;
      host_rd_lane_q <= '0;
    end else begin
      for (int l = 0; l < NumDataLanes; l++) begin
        if (fill_write[l] && fill_half[l].write) begin
          host_lane_q[fill_half[l].trk][fill_half[l].half] <= lane_t'(l);
        end
      end
      if (host_load_q) begin
        host_lane_q[host_load_idx_q] <= '0;
      end
      if (host_rd_valid_i) begin
        host_rd_lane_q <= host_lane_q[host_rd_idx_i];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      host_line[h*HalfW+:HalfW] = host_rdata[host_rd_lane_q[h]][h];
    end
  end

  // ===========================================================================
  // T2 op decode
  // ===========================================================================

  // A commit line write takes the resent bytes where they are enabled and
  // the host halves read at T1 elsewhere.
  commit_line_t          commit_sel;
  logic                  op_write;
  logic                  op_d1;
  line_t                 op_data;
  line_be_t              op_be;
  line_t                 op_line;
  logic    [NumWays-1:0] op_way_hit;

  assign commit_sel = commit_q[op_i.commit_idx];
  assign op_write   = op_valid_i && (op_i.op == DataWrite);
  assign op_d1      = op_valid_i && ((op_i.op != DataWrite) || (op_i.dst != DstNone));
  assign op_data    = op_i.use_commit ? commit_sel.data : op_i.data;
  assign op_be      = op_i.use_commit ? commit_sel.be : op_i.be;

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      op_line[i*8+:8] = (op_be[i] || !op_i.use_commit) ? op_data[i*8+:8] : host_line[i*8+:8];
    end
  end

  always_comb begin
    op_way_hit = '0;
    if (op_valid_i) begin
      op_way_hit[op_i.way] = 1'b1;
    end
  end

  // ===========================================================================
  // D1 stage
  // ===========================================================================

  // The line to merge or to forward is copied into D1 with the op, so a
  // reload of the commit line right after the completion cannot change it.
  logic                  d1_valid_q;
  d1_op_t                d1_op_q;
  logic                  d1_merge;
  logic                  d1_out;
  logic                  d1_host;
  logic    [NumWays-1:0] wb_way_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= op_d1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_d1) begin
      d1_op_q.op       <= op_i.op;
      d1_op_q.set      <= op_i.set;
      d1_op_q.way      <= op_i.way;
      d1_op_q.dst      <= op_i.dst;
      d1_op_q.port     <= op_i.port;
      d1_op_q.buf_idx  <= op_i.buf_idx;
      d1_op_q.sdb_idx  <= op_i.sdb_idx;
      d1_op_q.vic_idx  <= op_i.vic_idx;
      d1_op_q.host_idx <= op_i.host_idx;
    end
    if (op_d1 && (op_i.op == DataMerge)) begin
      d1_op_q.be   <= op_be;
      d1_op_q.data <= op_data;
    end
    if (op_d1 && (op_i.op == DataWrite)) begin
      d1_op_q.be   <= '1;
      d1_op_q.data <= op_line;
    end
  end

  assign d1_merge = d1_valid_q && (d1_op_q.op == DataMerge);
  assign d1_out   = d1_valid_q && (d1_op_q.dst != DstNone) && (d1_op_q.dst != DstHost);
  assign d1_host  = d1_valid_q && (d1_op_q.dst == DstHost);

  always_comb begin
    wb_way_hit = '0;
    if (d1_merge) begin
      wb_way_hit[d1_op_q.way] = 1'b1;
    end
  end

  assign way_busy = op_way_hit | wb_way_hit;

  // Ops a port request or flush op can leave at T2. A read replay looks the
  // same as a port read here, which only sets a hold that cannot help.
  logic op_port_kind;

  assign op_port_kind  = (op_i.op == DataMerge) || (op_i.dst == DstPort) || (op_i.dst == DstVictim)
                         || ((op_i.op == DataWrite) && !op_i.use_commit);
  assign way_port_busy = (op_port_kind ? op_way_hit : '0) | wb_way_hit;

  // ===========================================================================
  // Macros
  // ===========================================================================

  half_t [NumWays-1:0][NumHalves-1:0] mac_rdata;
  line_t                              rd_line;
  line_t                              merged;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      logic  ce;
      logic  we;
      set_t  addr;
      half_t wdata;

      // pipeline op, merge write-back, then fill lanes
      always_comb begin
        ce    = 1'b0;
        we    = 1'b0;
        addr  = op_i.set;
        wdata = op_line[h*HalfW+:HalfW];
        if (op_way_hit[w]) begin
          ce = 1'b1;
          we = op_write;
        end else if (wb_way_hit[w]) begin
          ce    = 1'b1;
          we    = 1'b1;
          addr  = d1_op_q.set;
          wdata = merged[h*HalfW+:HalfW];
        end else begin
          for (int l = NumDataLanes - 1; l >= 0; l--) begin
            if (fill_write[l] && !fill_half[l].write && (fill_half[l].way == way_t'(w))
                && (fill_half[l].half == 1'(h))) begin
              ce    = 1'b1;
              we    = 1'b1;
              addr  = fill_half[l].set;
              wdata = fill_half[l].data;
            end
          end
        end
      end

      hwd_sram_sp #(
        .Depth (NumSets),
        .Width (HalfW)
      ) u_sram (
        .clk_i   (clk_i),
        .ce_i    (ce),
        .we_i    (we),
        .addr_i  (addr),
        .wdata_i (wdata),
        .rdata_o (mac_rdata[w][h])
      );
    end
  end

  // ===========================================================================
  // Way select and merge
  // ===========================================================================

  assign rd_line = mac_rdata[d1_op_q.way];

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      merged[i*8+:8] = d1_op_q.be[i] ? d1_op_q.data[i*8+:8] : rd_line[i*8+:8];
    end
  end

  // ===========================================================================
  // D2 line out and host half load
  // ===========================================================================

  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      host_load_q     <= 1'b0;
      host_load_idx_q <= '0;
    end else begin
      out_valid_q <= d1_out;
      host_load_q <= d1_host;
      if (d1_host) begin
        host_load_idx_q <= d1_op_q.host_idx;
      end
    end
  end

  // a host half load uses the line register with out_valid_q low
  always_ff @(posedge clk_i) begin
    if (d1_out || d1_host) begin
      out_q.dst     <= d1_op_q.dst;
      out_q.port    <= d1_op_q.port;
      out_q.buf_idx <= d1_op_q.buf_idx;
      out_q.sdb_idx <= d1_op_q.sdb_idx;
      out_q.vic_idx <= d1_op_q.vic_idx;
      unique case (d1_op_q.op)
        DataRead:  out_q.data <= rd_line;
        DataMerge: out_q.data <= merged;
        default:   out_q.data <= d1_op_q.data;
      endcase
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_bank_id, BankId < NumBanks, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_op_valid_known, op_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_op_known, op_valid_i ? op_i.op : DataRead, clk_i, rst_ni)
  `HWD_ASSERT(a_op_legal, op_valid_i |-> op_i.op != 2'd3, clk_i, rst_ni)
  `HWD_ASSERT(a_merge_wb_free, op_valid_i && d1_merge |-> op_i.way != d1_op_q.way, clk_i,
              rst_ni)
  `HWD_ASSERT_ONEHOT0(a_resend_onehot, resend_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_commit_loaded_before_use, commit_use |-> commit_full_q[op_i.commit_idx], clk_i,
              rst_ni)
  `HWD_ASSERT(a_commit_load_free, resend_any |-> !commit_full_q[resend_sel.commit_idx], clk_i,
              rst_ni)
  `HWD_ASSERT(a_host_read_before_write,
              op_valid_i && op_i.use_commit && (op_i.op == DataWrite) && !(&op_be)
              |-> $past(host_rd_valid_i), clk_i, rst_ni)
  `HWD_ASSERT(a_out_write_is_forward,
              d1_out && (d1_op_q.op != DataRead) |-> d1_op_q.dst == DstSnoop, clk_i, rst_ni)
  `HWD_ASSERT(a_host_lanes_apart,
              !(fill_write[0] && fill_write[1] && fill_half[0].write && fill_half[1].write
                && (fill_half[0].half == fill_half[1].half)
                && (fill_half[0].trk == fill_half[1].trk)), clk_i, rst_ni)
  `HWD_ASSERT(a_host_load_is_read, d1_host |-> d1_op_q.op == DataRead, clk_i, rst_ni)
  `HWD_ASSERT(a_host_load_alone, host_load_q |-> !(fill_write[0] && fill_half[0].write), clk_i,
              rst_ni)
  `HWD_ASSERT(a_host_load_other_entry,
              host_load_q && fill_write[NumDataLanes-1] && fill_half[NumDataLanes-1].write
              |-> fill_half[NumDataLanes-1].trk != host_load_idx_q, clk_i, rst_ni)

  // Host half entries written since their last read. An entry read while a
  // half of its tracker still waits in the fill queue is caught here.
  logic [TrkPerBank-1:0][NumHalves-1:0] host_written_q;
  logic [2:0]                           load_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_written_q <= '0;
      load_hist_q    <= '0;
    end else begin
      load_hist_q <= {load_hist_q[1:0], host_load_q};
      if (host_rd_valid_i) begin
        host_written_q[host_rd_idx_i] <= '0;
      end
      for (int l = 0; l < NumDataLanes; l++) begin
        if (fill_write[l] && fill_half[l].write) begin
          host_written_q[fill_half[l].trk][fill_half[l].half] <= 1'b1;
        end
      end
      if (host_load_q) begin
        host_written_q[host_load_idx_q] <= '1;
      end
    end
  end

  `HWD_ASSERT(a_host_read_written, host_rd_valid_i |-> &host_written_q[host_rd_idx_i],
              clk_i, rst_ni)
  `HWD_ASSERT(a_host_load_spaced, host_load_q |-> load_hist_q == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_host_read_after_load,
              host_rd_valid_i |-> !(d1_host && (d1_op_q.host_idx == host_rd_idx_i))
              && !(host_load_q && (host_load_idx_q == host_rd_idx_i)), clk_i, rst_ni)
  // The host line a completion merges must match the last halves written
  // for its tracker, whatever lane select picked them.
`ifndef SYNTHESIS
  line_t [TrkPerBank-1:0] host_model_q;
  line_t                  host_model_rd_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDataLanes; l++) begin
      if (fill_write[l] && fill_half[l].write) begin
        host_model_q[fill_half[l].trk][fill_half[l].half*HalfW+:HalfW] <= fill_half[l].data;
      end
    end
    if (host_load_q) begin
      host_model_q[host_load_idx_q] <= out_q.data;
    end
    if (host_rd_valid_i) begin
      host_model_rd_q <= host_model_q[host_rd_idx_i];
    end
  end

  `HWD_ASSERT(a_host_line_lane,
              op_valid_i && op_i.use_commit && (op_i.op == DataWrite) && !(&op_be)
              |-> host_line == host_model_rd_q, clk_i, rst_ni)
`endif

  // The arbiter sees the hold at A, two cycles ahead of T2. Port writes,
  // evictions and flush reads are the port and flush ops that T2 can tell.
`ifndef SYNTHESIS
  logic port_op;

  assign port_op = op_valid_i && ((op_i.op == DataMerge) || (op_i.dst == DstVictim) ||
                                  ((op_i.op == DataWrite) && !op_i.use_commit));

  `HWD_ASSERT(a_hold_port_free, $past(fill_hold_o, 2) |-> !port_op, clk_i, rst_ni)
`endif

  `HWD_COVER(c_commit_all_full, &commit_full_q, clk_i, rst_ni)
  `HWD_ASSERT(a_out_has_dst, out_valid_o |-> out_o.dst != DstNone, clk_i, rst_ni)

endmodule

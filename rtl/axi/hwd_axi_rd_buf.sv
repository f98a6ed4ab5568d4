// =============================================================================
// hwd_axi_rd_buf.sv : read buffer, landing registers and R channel
// =============================================================================

module hwd_axi_rd_buf
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
#(
  parameter int unsigned PortId = 0
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // reservation
  output logic                                        free_valid_o,
  output buf_idx_t                                    free_idx_o,
  input  logic                                        alloc_i,
  input  rd_line_t                                    alloc_line_i,

  input  logic       [NumBanks-1:0]                   done_valid_i,
  input  bank_done_t [NumBanks-1:0]                   done_i,

  // lines and halves
  input  logic       [NumBanks-1:0]                   line_valid_i,
  input  data_out_t  [NumBanks-1:0]                   line_i,
  output logic       [NumBanks-1:0]                   land_pop_o,
  input  logic       [NumBanks-1:0][NumDataLanes-1:0] fill_valid_i,
  input  rb_fill_t   [NumBanks-1:0][NumDataLanes-1:0] fill_i,
  output logic       [NumDataLanes-1:0]               fill_ready_o,

  output logic                                        r_valid_o,
  input  logic                                        r_ready_i,
  output axi_r_t                                      r_o
);

  `include "hwd_assert.svh"

  // FIFO fill levels are left open where nothing uses them
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned NumSrc    = NumBanks + NumDataLanes;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned SrcW      = $clog2(NumSrc);
  localparam int unsigned RCountW   = $clog2(RQueueDepth + 1);
  localparam int unsigned LandPopW  = $clog2(LandDepth + 1) + 1;

  // ===========================================================================
  // Line records
  // ===========================================================================

  logic     [RdBufLines-1:0] busy;
  logic     [RdBufLines-1:0] release_lines;
  rd_line_t                  line_q [RdBufLines];
  logic     [RdBufLines-1:0] low_q;
  logic     [RdBufLines-1:0] high_q;
  logic     [RdBufLines-1:0] done_q;
  logic     [RdBufLines-1:0] err_q;
  logic     [RdBufLines-1:0] hit_q;
  logic     [RdBufLines-1:0] sent_q;
  logic     [RdBufLines-1:0] sendable;

  hwd_axi_free #(
    .NumEntries (RdBufLines)
  ) u_free (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc_i),
    .release_i    (release_lines),
    .free_valid_o (free_valid_o),
    .free_idx_o   (free_idx_o),
    .busy_o       (busy)
  );

  // A D2 line only ever answers a request that finished without error, so
  // it is sent without waiting for its done.
  assign sendable      = busy & low_q & high_q & (done_q | hit_q) & ~sent_q;
  assign release_lines = busy & sent_q & done_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_idx_o] <= alloc_line_i;
    end
  end

  // ===========================================================================
  // Landing registers
  // ===========================================================================

  logic       [NumBanks-1:0]     line_mine;
  logic       [NumBanks-1:0]     bypass;
  logic       [NumBanks-1:0]     land_push;
  logic       [NumBanks-1:0]     land_valid;
  logic       [NumBanks-1:0]     land_pop;
  land_line_t [NumBanks-1:0]     land_head;
  logic       [NumDataLanes-1:0] half_valid;
  logic       [NumDataLanes-1:0] half_pop;
  rb_fill_t   [NumDataLanes-1:0] half_head;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      line_mine[b] = line_valid_i[b] && (line_i[b].dst == DstPort) &&
                     (line_i[b].port == port_t'(PortId));
    end
  end

  assign land_push = line_mine & ~bypass;

  for (genvar b = 0; b < NumBanks; b++) begin : g_land
    logic land_ready;

    hwd_fifo #(
      .Depth (LandDepth),
      .T     (land_line_t)
    ) u_land (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (land_push[b]),
      .push_ready_o (land_ready),
      .push_i       ({line_i[b].buf_idx, line_i[b].data}),
      .pop_valid_o  (land_valid[b]),
      .pop_ready_i  (land_pop[b]),
      .pop_o        (land_head[b]),
      .count_o      ()
    );

    `HWD_ASSERT(a_land_credit, land_push[b] |-> land_ready, clk_i, rst_ni)
  end

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane
    rb_fill_t [NumBanks-1:0] lane_fill;
    logic     [NumBanks-1:0] lane_valid;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign lane_fill[b]  = fill_i[b][l];
      assign lane_valid[b] = fill_valid_i[b][l];
    end

    hwd_axi_fill_land #(
      .PortId (PortId),
      .Depth  (FillLand)
    ) u_land (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fill_valid_i (lane_valid),
      .fill_i       (lane_fill),
      .fill_ready_o (fill_ready_o[l]),
      .pop_valid_o  (half_valid[l]),
      .pop_ready_i  (half_pop[l]),
      .pop_o        (half_head[l])
    );
  end

  // ===========================================================================
  // Read buffer write, one landing entry per cycle
  // ===========================================================================

  logic                    write_valid;
  logic [SrcW-1:0]         write_src;
  logic                    write_en;
  buf_idx_t                write_idx;
  logic [LineW-1:0]        write_data;
  logic [NumHalves-1:0]    write_halves;
  logic                    write_hit;

  hwd_rr_arb #(
    .NumReq (NumSrc)
  ) u_write_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   ({half_valid, land_valid}),
    .take_i  (write_valid),
    .valid_o (write_valid),
    .gnt_o   (),
    .idx_o   (write_src)
  );

  logic [LaneW-1:0] write_lane;

  assign write_lane = LaneW'(write_src - SrcW'(NumBanks));

  always_comb begin
    land_pop     = '0;
    half_pop     = '0;
    write_en     = write_valid;
    write_idx    = '0;
    write_data   = '0;
    write_halves = '0;
    write_hit    = 1'b0;
    if (32'(write_src) < NumBanks) begin
      land_pop[write_src[BankW-1:0]] = write_valid;
      write_idx    = land_head[write_src[BankW-1:0]].buf_idx;
      write_data   = land_head[write_src[BankW-1:0]].data;
      write_halves = '1;
      write_hit    = 1'b1;
    end else begin
      half_pop[write_lane] = write_valid;
      write_idx  = half_head[write_lane].buf_idx;
      write_data = {NumHalves{half_head[write_lane].data}};
      write_halves[half_head[write_lane].half] = 1'b1;
    end
  end

  // ===========================================================================
  // Read buffer
  // ===========================================================================

  // Each half of a line has its own register file, written whole with its
  // own enable. A bit mask would take one select to all 512 mask pins.
  logic             buf_read;
  buf_idx_t         buf_read_idx;
  logic [LineW-1:0] buf_data;

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    hwd_rf_1r1w #(
      .Depth (RdBufLines),
      .Width (HalfW)
    ) u_buf (
      .clk_i   (clk_i),
      .we_i    (write_en && write_halves[h]),
      .waddr_i (write_idx),
      .wdata_i (write_data[h*HalfW+:HalfW]),
      .wmask_i ('1),
      .re_i    (buf_read),
      .raddr_i (buf_read_idx),
      .rdata_o (buf_data[h*HalfW+:HalfW])
    );
  end

  // ===========================================================================
  // Per-ID line order
  // ===========================================================================

  logic     [NumIds-1:0] list_valid;
  buf_idx_t [NumIds-1:0] list_head;
  logic     [NumIds-1:0] head_ready;
  logic                  list_pop;
  axi_id_t               list_pop_id;
  logic                  list_pop_q;
  axi_id_t               list_pop_id_q;

  hwd_axi_order #(
    .NumEntries (RdBufLines)
  ) u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (alloc_i),
    .push_id_i    (alloc_line_i.id),
    .push_idx_i   (free_idx_o),
    .pop_i        (list_pop_q),
    .pop_id_i     (list_pop_id_q),
    .head_valid_o (list_valid),
    .head_idx_o   (list_head)
  );

  always_comb begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      head_ready[i] = list_valid[i] && sendable[list_head[i]];
    end
  end

  // ===========================================================================
  // R beat issue
  // ===========================================================================

  // Lines of one ID leave in AR order, and IDs interleave at line boundaries.
  logic                   ctx_active_q;
  buf_idx_t               ctx_idx_q;
  axi_id_t                ctx_id_q;
  logic [2:0]             ctx_size_q;
  line_off_t              ctx_wrap_mask_q;
  logic                   ctx_last_q;
  line_off_t              ctx_offset_q;
  logic [AxiLenW-1:0]     ctx_left_q;
  logic                   ctx_err_q;
  logic                   ctx_bypass_q;
  logic                   beat_valid_q;
  r_beat_t                beat_q;
  line_t                  bypass_line_q;
  axi_r_t [RQueueDepth-1:0] rq_q;
  logic   [RCountW-1:0]     rq_count_q;

  logic                   room;
  logic                   pick_valid;
  axi_id_t                pick_id;
  buf_idx_t               pick_idx;
  rd_line_t               pick_line;
  logic                   pick;
  logic                   step;
  logic                   issue;
  r_beat_t                issue_beat;
  logic                   issue_done;

  assign room      = (32'(rq_count_q) + 32'(beat_valid_q)) < RQueueDepth;
  assign pick_idx  = list_head[pick_id];
  assign pick_line = line_q[pick_idx];

  // a line arriving at D2 for an idle R channel goes straight out
  logic     bypass_any;
  bank_t    bypass_bank;
  buf_idx_t bypass_idx;
  rd_line_t bypass_rec;

  always_comb begin
    bypass      = '0;
    bypass_any  = 1'b0;
    bypass_bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (line_mine[b] && list_valid[line_q[line_i[b].buf_idx].id] &&
          (list_head[line_q[line_i[b].buf_idx].id] == line_i[b].buf_idx)) begin
        bypass_any  = 1'b1;
        bypass_bank = bank_t'(b);
      end
    end
    bypass_any = bypass_any && !ctx_active_q && !beat_valid_q &&
                 (rq_count_q < RCountW'(RQueueDepth));
    if (bypass_any) begin
      bypass[bypass_bank] = 1'b1;
    end
  end

  assign bypass_idx = line_i[bypass_bank].buf_idx;
  assign bypass_rec = line_q[bypass_idx];

  hwd_rr_arb #(
    .NumReq (NumIds)
  ) u_r_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (head_ready),
    .take_i  (pick),
    .valid_o (pick_valid),
    .gnt_o   (),
    .idx_o   (pick_id)
  );

  assign pick  = !ctx_active_q && !bypass_any && room && pick_valid;
  assign step  = ctx_active_q && room;
  assign issue = pick || step;

  assign list_pop    = pick || bypass_any;
  assign list_pop_id = bypass_any ? bypass_rec.id : pick_id;

  // The list head moves one cycle after its line is taken, to keep the D2
  // bypass off the list update. In that cycle the old head is already sent
  // or held by the beat context, so it can be neither picked nor bypassed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_pop_q    <= 1'b0;
      list_pop_id_q <= '0;
    end else begin
      list_pop_q <= list_pop;
      if (list_pop) begin
        list_pop_id_q <= list_pop_id;
      end
    end
  end

  always_comb begin
    issue_beat = '0;
    issue_done = 1'b0;
    if (pick) begin
      issue_beat.id     = pick_line.id;
      issue_beat.half   = pick_line.offset[LineOffW-1];
      issue_beat.last   = (pick_line.beats == '0) && pick_line.last;
      issue_beat.err    = err_q[pick_idx];
      issue_beat.bypass = 1'b0;
      issue_done        = (pick_line.beats == '0);
    end else begin
      issue_beat.id     = ctx_id_q;
      issue_beat.half   = ctx_offset_q[LineOffW-1];
      issue_beat.last   = (ctx_left_q == AxiLenW'(1)) && ctx_last_q;
      issue_beat.err    = ctx_err_q;
      issue_beat.bypass = ctx_bypass_q;
      issue_done        = (ctx_left_q == AxiLenW'(1));
    end
  end

  assign buf_read     = issue && !issue_beat.bypass;
  assign buf_read_idx = pick ? pick_idx : ctx_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q <= 1'b0;
      ctx_idx_q    <= '0;
      ctx_id_q        <= '0;
      ctx_size_q      <= '0;
      ctx_wrap_mask_q <= '0;
      ctx_last_q      <= 1'b0;
      ctx_offset_q <= '0;
      ctx_left_q   <= '0;
      ctx_err_q    <= 1'b0;
      ctx_bypass_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= issue;
      if (issue) begin
        beat_q <= issue_beat;
      end
      if (bypass_any) begin
        ctx_active_q <= (bypass_rec.beats != '0);
        ctx_idx_q    <= bypass_idx;
        ctx_id_q        <= bypass_rec.id;
        ctx_size_q      <= bypass_rec.size;
        ctx_wrap_mask_q <= bypass_rec.wrap_mask;
        ctx_last_q      <= bypass_rec.last;
        ctx_offset_q <= next_offset(bypass_rec.offset, bypass_rec.size, bypass_rec.wrap_mask);
        ctx_left_q   <= bypass_rec.beats;
        ctx_err_q    <= 1'b0;
        ctx_bypass_q <= 1'b1;
      end else if (pick) begin
        ctx_active_q <= !issue_done;
        ctx_idx_q    <= pick_idx;
        ctx_id_q        <= pick_line.id;
        ctx_size_q      <= pick_line.size;
        ctx_wrap_mask_q <= pick_line.wrap_mask;
        ctx_last_q      <= pick_line.last;
        ctx_offset_q <= next_offset(pick_line.offset, pick_line.size, pick_line.wrap_mask);
        ctx_left_q   <= pick_line.beats;
        ctx_err_q    <= err_q[pick_idx];
        ctx_bypass_q <= 1'b0;
      end else if (step) begin
        ctx_active_q <= !issue_done;
        ctx_offset_q <= next_offset(ctx_offset_q, ctx_size_q, ctx_wrap_mask_q);
        ctx_left_q   <= ctx_left_q - AxiLenW'(1);
      end
    end
  end

  // payload only, held while the bypassed line still has beats to send
  always_ff @(posedge clk_i) begin
    if (bypass_any) begin
      bypass_line_q <= line_i[bypass_bank].data;
    end
  end

  // ===========================================================================
  // R queue, head is the R register
  // ===========================================================================

  logic   rq_push;
  axi_r_t rq_in;
  logic   rq_pop;
  half_t  beat_data;
  line_t  beat_line;

  assign beat_line = beat_q.bypass ? bypass_line_q : buf_data;
  assign beat_data = beat_q.half ? beat_line[HalfW+:HalfW] : beat_line[0+:HalfW];

  always_comb begin
    rq_push = 1'b0;
    rq_in   = '0;
    if (bypass_any) begin
      rq_push    = 1'b1;
      rq_in.id   = bypass_rec.id;
      rq_in.data = bypass_rec.offset[LineOffW-1] ? line_i[bypass_bank].data[HalfW+:HalfW] :
                                                   line_i[bypass_bank].data[0+:HalfW];
      rq_in.resp = AxiRespOkay;
      rq_in.last = (bypass_rec.beats == '0) && bypass_rec.last;
    end else if (beat_valid_q) begin
      rq_push    = 1'b1;
      rq_in.id   = beat_q.id;
      rq_in.data = beat_data;
      rq_in.resp = beat_q.err ? AxiRespSlvErr : AxiRespOkay;
      rq_in.last = beat_q.last;
    end
  end

  assign rq_pop    = r_valid_o && r_ready_i;
  assign r_valid_o = (rq_count_q != '0);
  assign r_o       = rq_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_count_q <= '0;
    end else begin
      rq_count_q <= rq_count_q + RCountW'(rq_push) - RCountW'(rq_pop);
    end
  end

  logic [RQueueDepth-1:0] rq_fill;

  // the pushed beat lands behind the entries left after the pop
  always_comb begin
    for (int unsigned i = 0; i < RQueueDepth; i++) begin
      rq_fill[i] = rq_push && ((RCountW'(i) + RCountW'(rq_pop)) == rq_count_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RQueueDepth; i++) begin
      if (rq_fill[i]) begin
        rq_q[i] <= rq_in;
      end else if (rq_pop && (i < RQueueDepth - 1)) begin
        rq_q[i] <= rq_q[i+1];
      end
    end
  end

  // ===========================================================================
  // Line flags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
      done_q <= '0;
      err_q  <= '0;
      hit_q  <= '0;
      sent_q <= '0;
    end else begin
      if (alloc_i) begin
        low_q[free_idx_o]  <= 1'b0;
        high_q[free_idx_o] <= 1'b0;
        done_q[free_idx_o] <= 1'b0;
        err_q[free_idx_o]  <= 1'b0;
        hit_q[free_idx_o]  <= 1'b0;
        sent_q[free_idx_o] <= 1'b0;
      end
      if (write_en) begin
        low_q[write_idx]  <= low_q[write_idx] || write_halves[0];
        high_q[write_idx] <= high_q[write_idx] || write_halves[1];
        hit_q[write_idx]  <= hit_q[write_idx] || write_hit;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (done_valid_i[b] && !done_i[b].write) begin
          done_q[done_i[b].buf_idx] <= 1'b1;
          err_q[done_i[b].buf_idx]  <= done_i[b].err;
        end
      end
      if (bypass_any) begin
        low_q[bypass_idx]  <= 1'b1;
        high_q[bypass_idx] <= 1'b1;
        hit_q[bypass_idx]  <= 1'b1;
        sent_q[bypass_idx] <= (bypass_rec.beats == '0);
      end
      if (issue && issue_done) begin
        sent_q[buf_read_idx] <= 1'b1;
      end
      for (int unsigned i = 0; i < RdBufLines; i++) begin
        if (release_lines[i]) begin
          sent_q[i] <= 1'b0;
          done_q[i] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Landing credits back to the banks
  // ===========================================================================

  // a bypass and a drain from one bank in the same cycle give two credits
  logic [NumBanks-1:0][LandPopW-1:0] pop_count_q;
  logic [NumBanks-1:0][LandPopW-1:0] pop_total;
  logic [NumBanks-1:0]               pop_pulse;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      pop_total[b] = pop_count_q[b] + LandPopW'(land_pop[b]) + LandPopW'(bypass[b]);
      pop_pulse[b] = (pop_total[b] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_count_q <= '0;
      land_pop_o  <= '0;
    end else begin
      land_pop_o <= pop_pulse;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        pop_count_q[b] <= pop_total[b] - LandPopW'(pop_pulse[b]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_STABLE(a_r_stable, r_valid_o, r_ready_i, r_o, clk_i, rst_ni)
  `HWD_ASSERT(a_rq_no_overflow, rq_push |-> (rq_count_q < RCountW'(RQueueDepth)) || rq_pop,
              clk_i, rst_ni)
  `HWD_ASSERT(a_write_reserved, write_en |-> busy[write_idx], clk_i, rst_ni)
  `HWD_ASSERT(a_bypass_reserved, bypass_any |-> busy[bypass_idx] && !sent_q[bypass_idx], clk_i,
              rst_ni)
  `HWD_ASSERT(a_stale_head_not_picked, list_pop_q && pick |-> pick_id != list_pop_id_q, clk_i,
              rst_ni)
  `HWD_ASSERT(a_stale_head_not_bypassed,
              list_pop_q && bypass_any |-> bypass_rec.id != list_pop_id_q, clk_i, rst_ni)
  `HWD_ASSERT(a_hit_never_err, (hit_q & err_q & done_q) == '0, clk_i, rst_ni)

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `HWD_ASSERT(a_line_reserved, line_mine[b] |-> busy[line_i[b].buf_idx], clk_i, rst_ni)
    `HWD_ASSERT(a_done_reserved, done_valid_i[b] && !done_i[b].write |-> busy[done_i[b].buf_idx],
                clk_i, rst_ni)
    `HWD_ASSERT(a_pop_bound, pop_count_q[b] <= LandPopW'(LandDepth), clk_i, rst_ni)
  end

endmodule

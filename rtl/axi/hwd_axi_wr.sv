// =============================================================================
// hwd_axi_wr.sv : AW and W collection, write buffer and B order
// =============================================================================

module hwd_axi_wr
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 init_done_i,

  input  logic                                 aw_valid_i,
  output logic                                 aw_ready_o,
  input  axi_ax_t                              aw_i,
  input  logic                                 w_valid_i,
  output logic                                 w_ready_o,
  input  axi_w_t                               w_i,
  output logic                                 b_valid_o,
  input  logic                                 b_ready_i,
  output axi_b_t                               b_o,

  // complete lines to their banks, never held back
  output logic                                 line_valid_o,
  output bank_t                                line_bank_o,
  output line_req_t                            line_o,

  input  logic       [NumBanks-1:0]            done_valid_i,
  input  bank_done_t [NumBanks-1:0]            done_i,

  // write buffer read port, data the cycle after
  input  logic                                 rd_valid_i,
  input  buf_idx_t                             rd_idx_i,
  output line_t                                rd_data_o,
  output line_be_t                             rd_be_o
);

  `include "hwd_assert.svh"

  // FIFO fill levels are left open where nothing uses them
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned AwDepth = 2;
  localparam int unsigned HeldW   = $clog2(WrBursts + 1);
  localparam int unsigned AwCntW  = $clog2(AwDepth + 1);

  // ===========================================================================
  // AW queue
  // ===========================================================================

  logic              aw_push_ready;
  logic              aw_take;
  logic [AwCntW-1:0] aw_count;
  logic [HeldW-1:0]  held_q;
  logic              head_valid;
  logic              head_pop;
  // every write allocates, and lock and prot do not change how it is served
  // verilator lint_off UNUSEDSIGNAL
  axi_ax_t head;
  // verilator lint_on UNUSEDSIGNAL

  // AW is refused at the burst limit even with room in the FIFO. A burst is
  // held from its AW handshake to its B handshake, and the FIFO sits in front
  // of the burst table, so the free table entries alone would let two more in.
  assign aw_ready_o = aw_push_ready && init_done_i && (held_q != HeldW'(WrBursts));
  assign aw_take    = aw_valid_i && aw_ready_o;

  hwd_fifo #(
    .Depth (AwDepth),
    .T     (axi_ax_t)
  ) u_aw_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (aw_take),
    .push_ready_o (aw_push_ready),
    .push_i       (aw_i),
    .pop_valid_o  (head_valid),
    .pop_ready_i  (head_pop),
    .pop_o        (head),
    .count_o      (aw_count)
  );

  // ===========================================================================
  // Buffer line and burst entry allocation
  // ===========================================================================

  logic                  wb_free_valid;
  buf_idx_t              wb_free_idx;
  logic                  wb_alloc;
  logic [WrBufLines-1:0] wb_release;
  logic                  bt_free_valid;
  burst_idx_t            bt_free_idx;
  logic                  bt_alloc;
  logic [WrBursts-1:0]   bt_release;
  logic [WrBufLines-1:0] wb_busy;
  logic [WrBursts-1:0]   bt_busy;

  hwd_axi_free #(
    .NumEntries (WrBufLines)
  ) u_wb_free (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (wb_alloc),
    .release_i    (wb_release),
    .free_valid_o (wb_free_valid),
    .free_idx_o   (wb_free_idx),
    .busy_o       (wb_busy)
  );

  hwd_axi_free #(
    .NumEntries (WrBursts)
  ) u_bt_free (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (bt_alloc),
    .release_i    (bt_release),
    .free_valid_o (bt_free_valid),
    .free_idx_o   (bt_free_idx),
    .busy_o       (bt_busy)
  );

  // ===========================================================================
  // Beat walk
  // ===========================================================================

  logic                burst_open_q;
  burst_idx_t          burst_q;
  logic [AddrW-1:0]    addr_q;
  logic [BeatCntW-1:0] left_q;
  logic                line_open_q;
  buf_idx_t            line_idx_q;
  line_addr_t          line_addr_q;
  logic [BeatCntW-1:0] line_left_q;
  line_off_t           offset_q;
  line_off_t           wrap_mask_q;

  logic [AddrW-1:0]    start_addr;
  logic [BeatCntW-1:0] start_left;
  logic [BeatCntW-1:0] step_beats;
  line_off_t           step_wrap_mask;
  logic [AddrW-1:0]    step_next;
  logic                opening;
  buf_idx_t            idx;
  burst_idx_t          burst;
  line_addr_t          line_addr;
  line_off_t           offset;
  line_off_t           wrap_mask;
  logic [BeatCntW-1:0] line_left;
  logic [BeatCntW-1:0] burst_left;
  logic                line_last;
  logic                burst_last;
  logic                beat;

  assign start_addr = burst_open_q ? addr_q : head.addr;
  assign start_left = burst_open_q ? left_q : BeatCntW'(head.len) + BeatCntW'(1);

  hwd_axi_step u_step (
    .addr_i      (start_addr),
    .left_i      (start_left),
    .size_i      (head.size),
    .burst_i     (head.burst),
    .wrap_len_i  (head.len[3:0]),
    .beats_o     (step_beats),
    .wrap_mask_o (step_wrap_mask),
    .next_addr_o (step_next)
  );

  assign opening    = !line_open_q;
  assign idx        = opening ? wb_free_idx : line_idx_q;
  assign burst      = burst_open_q ? burst_q : bt_free_idx;
  assign line_addr  = opening ? start_addr[AddrW-1:LineOffW] : line_addr_q;
  assign offset     = opening ? start_addr[LineOffW-1:0] : offset_q;
  assign wrap_mask  = opening ? step_wrap_mask : wrap_mask_q;
  assign line_left  = opening ? step_beats : line_left_q;
  assign burst_left = opening ? (start_left - step_beats) : left_q;
  assign line_last  = (line_left == BeatCntW'(1));
  assign burst_last = line_last && (burst_left == '0);

  // W waits for its AW and a free line at a line start
  assign w_ready_o = init_done_i && head_valid &&
                     (!opening || wb_free_valid) &&
                     (burst_open_q || bt_free_valid);
  assign beat      = w_valid_i && w_ready_o;
  assign wb_alloc  = beat && opening;
  assign bt_alloc  = beat && !burst_open_q;
  assign head_pop  = beat && burst_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      burst_q      <= '0;
      addr_q       <= '0;
      left_q       <= '0;
      line_open_q  <= 1'b0;
      line_idx_q   <= '0;
      line_addr_q  <= '0;
      line_left_q  <= '0;
      offset_q     <= '0;
      wrap_mask_q  <= '0;
    end else if (beat) begin
      burst_open_q <= !burst_last;
      burst_q      <= burst;
      line_open_q  <= !line_last;
      line_idx_q   <= idx;
      line_addr_q  <= line_addr;
      line_left_q  <= line_left - BeatCntW'(1);
      offset_q     <= next_offset(offset, head.size, wrap_mask);
      wrap_mask_q  <= wrap_mask;
      if (opening) begin
        addr_q <= step_next;
        left_q <= start_left - step_beats;
      end
    end
  end

  assign line_valid_o   = beat && line_last;
  assign line_bank_o    = addr_bank(line_addr);
  assign line_o.write   = 1'b1;
  assign line_o.alloc   = 1'b1;
  assign line_o.own     = 1'b0;
  assign line_o.buf_idx = idx;
  assign line_o.addr    = line_addr;

  // ===========================================================================
  // Write buffer, data in regfiles and strobes in flops
  // ===========================================================================

  logic                       half;
  logic     [LineW-1:0]       wmask;
  line_be_t                   strobe_q [WrBufLines];
  line_be_t                   beat_strobe;
  logic     [HalfW-1:0]       strobe_bits;

  assign half = offset[LineOffW-1];

  always_comb begin
    for (int unsigned i = 0; i < AxiStrbW; i++) begin
      strobe_bits[8*i+:8] = {8{w_i.strb[i]}};
    end
  end

  assign wmask       = half ? {strobe_bits, HalfW'(0)} : {HalfW'(0), strobe_bits};
  assign beat_strobe = half ? {w_i.strb, AxiStrbW'(0)} : {AxiStrbW'(0), w_i.strb};

  hwd_rf_1r1w #(
    .Depth (WrBufLines),
    .Width (LineW)
  ) u_buf (
    .clk_i   (clk_i),
    .we_i    (beat),
    .waddr_i (idx),
    .wdata_i ({w_i.data, w_i.data}),
    .wmask_i (wmask),
    .re_i    (rd_valid_i),
    .raddr_i (rd_idx_i),
    .rdata_o (rd_data_o)
  );

  // payload only, the first beat of a line overwrites the old strobes
  always_ff @(posedge clk_i) begin
    if (beat) begin
      strobe_q[idx] <= (opening ? '0 : strobe_q[idx]) | beat_strobe;
    end
    if (rd_valid_i) begin
      rd_be_o <= strobe_q[rd_idx_i];
    end
  end

  // ===========================================================================
  // Burst table
  // ===========================================================================

  burst_idx_t                  line_burst_q [WrBufLines];
  logic [WrBursts-1:0]         closed_q;
  logic [WrBursts-1:0]         err_q;
  logic [LineCntW-1:0]         pending_q [WrBursts];
  axi_id_t                     burst_id_q [WrBursts];
  logic [NumBanks-1:0]         write_done;
  burst_idx_t [NumBanks-1:0]   done_burst;

  always_ff @(posedge clk_i) begin
    if (wb_alloc) begin
      line_burst_q[idx] <= burst;
    end
    if (bt_alloc) begin
      burst_id_q[burst] <= head.id;
    end
  end

  always_comb begin
    wb_release = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      write_done[b] = done_valid_i[b] && done_i[b].write;
      done_burst[b] = line_burst_q[done_i[b].buf_idx];
      if (write_done[b]) begin
        wb_release[done_i[b].buf_idx] = 1'b1;
      end
    end
  end

  // lines still open per burst, up to four dones a cycle
  logic [LineCntW-1:0] pending_d [WrBursts];
  logic [WrBursts-1:0] err_d;

  always_comb begin
    for (int unsigned e = 0; e < WrBursts; e++) begin
      pending_d[e] = pending_q[e];
      err_d[e]     = err_q[e] && !(bt_alloc && (burst == burst_idx_t'(e)));
      if (wb_alloc && (burst == burst_idx_t'(e))) begin
        pending_d[e] = pending_d[e] + LineCntW'(1);
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (write_done[b] && (done_burst[b] == burst_idx_t'(e))) begin
          pending_d[e] = pending_d[e] - LineCntW'(1);
          err_d[e]     = err_d[e] || done_i[b].err;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      err_q    <= '0;
      for (int unsigned e = 0; e < WrBursts; e++) begin
        pending_q[e] <= '0;
      end
    end else begin
      err_q <= err_d;
      for (int unsigned e = 0; e < WrBursts; e++) begin
        pending_q[e] <= pending_d[e];
        if (bt_alloc && (burst == burst_idx_t'(e))) begin
          closed_q[e] <= 1'b0;
        end
        if (head_pop && (burst == burst_idx_t'(e))) begin
          closed_q[e] <= 1'b1;
        end
        if (bt_release[e]) begin
          closed_q[e] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // B in ID order
  // ===========================================================================

  logic       [NumIds-1:0]              head_ready;
  logic       [NumIds-1:0]              list_valid;
  burst_idx_t [NumIds-1:0]              list_head;
  logic                                 pick_valid;
  axi_id_t                              pick_id;
  burst_idx_t                           pick_burst;
  logic                                 b_load;

  hwd_axi_order #(
    .NumEntries (WrBursts)
  ) u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (bt_alloc),
    .push_id_i    (head.id),
    .push_idx_i   (burst),
    .pop_i        (b_load),
    .pop_id_i     (pick_id),
    .head_valid_o (list_valid),
    .head_idx_o   (list_head)
  );

  always_comb begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      head_ready[i] = list_valid[i] && closed_q[list_head[i]] && (pending_q[list_head[i]] == '0);
    end
  end

  hwd_rr_arb #(
    .NumReq (NumIds)
  ) u_b_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (head_ready),
    .take_i  (b_load),
    .valid_o (pick_valid),
    .gnt_o   (),
    .idx_o   (pick_id)
  );

  assign pick_burst = list_head[pick_id];
  assign b_load     = pick_valid && (!b_valid_o || b_ready_i);

  always_comb begin
    bt_release = '0;
    if (b_load) begin
      bt_release[pick_burst] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_o <= 1'b0;
      b_o       <= '0;
    end else if (b_load) begin
      b_valid_o <= 1'b1;
      b_o.id    <= burst_id_q[pick_burst];
      b_o.resp  <= err_q[pick_burst] ? AxiRespSlvErr : AxiRespOkay;
    end else if (b_ready_i) begin
      b_valid_o <= 1'b0;
    end
  end

  // ===========================================================================
  // Bursts held
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(aw_take) - HeldW'(b_valid_o && b_ready_i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_aw_size_legal, aw_valid_i && aw_ready_o |-> aw_i.size <= 3'd5, clk_i, rst_ni)
  `HWD_ASSERT(a_aw_burst_legal, aw_valid_i && aw_ready_o |-> aw_i.burst != 2'b11, clk_i, rst_ni)
  `HWD_ASSERT(a_w_last_matches, beat |-> (w_i.last == burst_last), clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_aw_stable, aw_valid_i, aw_ready_o, aw_i, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_w_stable, w_valid_i, w_ready_o, w_i, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_b_stable, b_valid_o, b_ready_i, b_o, clk_i, rst_ni)
  `HWD_ASSERT(a_b_burst_closed, b_load |-> closed_q[pick_burst], clk_i, rst_ni)
  `HWD_ASSERT(a_b_burst_busy, b_load |-> bt_busy[pick_burst], clk_i, rst_ni)
  `HWD_ASSERT(a_resend_busy, rd_valid_i |-> wb_busy[rd_idx_i], clk_i, rst_ni)

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `HWD_ASSERT(a_done_busy, write_done[b] |-> wb_busy[done_i[b].buf_idx] &&
                                              bt_busy[done_burst[b]], clk_i, rst_ni)
  end

  // held bursts are queued AWs, table entries and the B register, less the
  // open burst that sits in both the queue and the table
  `HWD_ASSERT(a_bursts_held_limit, held_q <= HeldW'(WrBursts), clk_i, rst_ni)
  `HWD_ASSERT(a_bursts_held_count,
              32'(held_q) == 32'($countones(bt_busy)) + 32'(aw_count) + 32'(b_valid_o) -
                             32'(burst_open_q), clk_i, rst_ni)

  `HWD_ASSERT(a_line_beats, beat |-> (line_left != '0), clk_i, rst_ni)

endmodule

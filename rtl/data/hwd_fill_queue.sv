// =============================================================================
// hwd_fill_queue.sv : per-bank queue of fill halves
// =============================================================================

module hwd_fill_queue
  import hwd_pkg::*;
#(
  parameter int unsigned Depth     = 4,
  parameter int unsigned StallWait = 4,
  parameter int unsigned PairGap   = 12,
  parameter int unsigned HoldLimit = 12,
  parameter int unsigned HoldRest  = 4
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // halves from the tracker slice
  input  logic       [NumDataLanes-1:0]       fill_valid_i,
  output logic       [NumDataLanes-1:0]       fill_ready_o,
  input  fill_half_t [NumDataLanes-1:0]       fill_i,

  // macro and host half array writes
  input  logic       [NumWays-1:0]            busy_i,
  input  logic       [NumWays-1:0]            port_busy_i,
  input  logic       [NumDataLanes-1:0]       host_busy_i,
  output logic       [NumDataLanes-1:0]       write_valid_o,
  output fill_half_t [NumDataLanes-1:0]       write_o,

  // written halves, stall request and port hold
  output logic       [NumDataLanes-1:0]       done_valid_o,
  output fill_done_t [NumDataLanes-1:0]       done_o,
  output logic                                stall_o,
  output logic                                hold_o
);

  `include "hwd_assert.svh"

  localparam int unsigned AgeW   = 5;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned GapW   = $clog2(PairGap);
  localparam int unsigned RunW   = $clog2(HoldLimit + 1);
  localparam int unsigned RestW  = $clog2(HoldRest);

  localparam logic [AgeW-1:0] AgeMax   = '1;
  localparam logic [AgeW-1:0] AgeStall = AgeW'(StallWait);

  // head wait limits, host halves for a line load and read halves for two
  // stall pairs
  localparam logic [AgeW-1:0] HostWaitMax = AgeW'(1);
  localparam logic [AgeW-1:0] ReadWaitMax = AgeW'(2 * PairGap - 1);

  logic       [NumDataLanes-1:0]             head_valid;
  fill_half_t [NumDataLanes-1:0]             head;
  logic       [NumDataLanes-1:0]             head_free;
  logic       [NumDataLanes-1:0]             write;
  logic       [NumDataLanes-1:0][AgeW-1:0]   age_q;
  logic       [NumDataLanes-1:0][AgeW-1:0]   age_d;
  logic       [NumDataLanes-1:0]             done_valid_q;
  fill_done_t [NumDataLanes-1:0]             done_q;
  logic                                      stall_q;
  logic                                      pair_q;
  logic       [GapW-1:0]                     gap_q;
  logic                                      stall_want;
  logic                                      stall_start;
  logic       [NumDataLanes-1:0][CountW-1:0] count;
  logic                                      port_wait;
  logic                                      lane_backed;
  logic                                      hold_q;
  logic                                      hold_d;
  logic                                      hold_want;
  logic       [RunW-1:0]                     hold_run_q;
  logic       [RestW-1:0]                    hold_rest_q;

  // ===========================================================================
  // Lane queues
  // ===========================================================================

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_lane
    hwd_fifo #(
      .Depth (Depth),
      .T     (fill_half_t)
    ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (fill_valid_i[l]),
      .push_ready_o (fill_ready_o[l]),
      .push_i       (fill_i[l]),
      .pop_valid_o  (head_valid[l]),
      .pop_ready_i  (write[l]),
      .pop_o        (head[l]),
      .count_o      (count[l])
    );

    `HWD_ASSERT_STABLE(a_fill_in_held, fill_valid_i[l], fill_ready_o[l], fill_i[l], clk_i, rst_ni)
    `HWD_ASSERT(a_fill_count, count[l] <= CountW'(Depth), clk_i, rst_ni)
    `HWD_ASSERT(a_host_head_wait, head_valid[l] && head[l].write && !write[l] |->
                age_q[l] < HostWaitMax, clk_i, rst_ni)
    `HWD_ASSERT(a_read_head_wait, head_valid[l] && !head[l].write && !write[l] |->
                age_q[l] < ReadWaitMax, clk_i, rst_ni)
  end

  // ===========================================================================
  // Write selection
  // ===========================================================================

  // Each lane has host half regfiles of its own, so host halves wait only
  // for a line load. Two read heads on the same macro: the one that has
  // waited longer goes first, the lower lane on a tie.
  typedef struct packed {
    logic write;
    way_t way;
    logic half;
  } target_t;

  target_t [NumDataLanes-1:0] target;

  function automatic logic same_target(target_t a, target_t b);
    return !a.write && !b.write && (a.half == b.half) && (a.way == b.way);
  endfunction

  always_comb begin
    for (int l = 0; l < NumDataLanes; l++) begin
      target[l]    = '{write: head[l].write, way: head[l].way, half: head[l].half};
      head_free[l] = head_valid[l] && (head[l].write ? !host_busy_i[l] : !busy_i[head[l].way]);
    end

    for (int l = 0; l < NumDataLanes; l++) begin
      write[l] = head_free[l];
      for (int k = 0; k < NumDataLanes; k++) begin
        if (k != l && head_free[k] && same_target(target[k], target[l]) &&
            ((age_q[k] > age_q[l]) || (age_q[k] == age_q[l] && k < l))) begin
          write[l] = 1'b0;
        end
      end
    end
  end

  assign write_valid_o = write;
  assign write_o       = head;

  // ===========================================================================
  // Head age and stall
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < NumDataLanes; l++) begin
      if (!head_valid[l] || write[l]) begin
        age_d[l] = '0;
      end else if (age_q[l] != AgeMax) begin
        age_d[l] = age_q[l] + 1'b1;
      end else begin
        age_d[l] = age_q[l];
      end
    end
  end

  // Bubbles come in pairs. A merge granted just before the first bubble
  // writes its way back in the cycle that bubble frees, so only the second
  // one is sure to free every macro.
  always_comb begin
    stall_want = 1'b0;
    for (int l = 0; l < NumDataLanes; l++) begin
      if (age_d[l] >= AgeStall) begin
        stall_want = 1'b1;
      end
    end
  end

  assign stall_start = stall_want && (gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q   <= '0;
      stall_q <= 1'b0;
      pair_q  <= 1'b0;
      gap_q   <= '0;
    end else begin
      age_q   <= age_d;
      stall_q <= stall_start || pair_q;
      pair_q  <= stall_start;
      if (stall_start) begin
        gap_q <= GapW'(PairGap - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  assign stall_o = stall_q;

  // ===========================================================================
  // Port hold
  // ===========================================================================

  // Only port requests and flush ops are held, so the hold costs no snoop or
  // completion a grant. It starts only when a port op took the waiting head's
  // macro, and outlasts the wait while a read head has halves behind it, so
  // those find their macros already free of port ops. Every run is at most
  // HoldLimit cycles long and is followed by HoldRest clear cycles, which
  // keeps the ports going when snoops hold the macro instead.
  //
  // A run is kept for a second cycle even when its head is written in the
  // first. After a one-cycle run the op granted just before it reaches T2 in
  // the first clear cycle, and with the ops of the clear cycles it keeps the
  // next read half of that macro waiting past its bound.
  always_comb begin
    port_wait   = 1'b0;
    lane_backed = 1'b0;
    for (int l = 0; l < NumDataLanes; l++) begin
      if (head_valid[l] && !head[l].write && !write[l] && port_busy_i[head[l].way]) begin
        port_wait = 1'b1;
      end
      if (head_valid[l] && !head[l].write && (count[l] >= CountW'(2))) begin
        lane_backed = 1'b1;
      end
    end
  end

  assign hold_want = port_wait || (hold_q && (lane_backed || hold_run_q == RunW'(1)));
  assign hold_d    = hold_want && (hold_rest_q == '0) && (hold_run_q != RunW'(HoldLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_run_q  <= '0;
      hold_rest_q <= '0;
    end else begin
      hold_q <= hold_d;
      if (hold_d) begin
        hold_run_q <= hold_run_q + 1'b1;
      end else begin
        hold_run_q <= '0;
      end
      if (hold_q && !hold_d) begin
        hold_rest_q <= RestW'(HoldRest - 1);
      end else if (hold_rest_q != '0) begin
        hold_rest_q <= hold_rest_q - 1'b1;
      end
    end
  end

  assign hold_o = hold_q;

  // ===========================================================================
  // Written halves
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
    end else begin
      done_valid_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDataLanes; l++) begin
      if (write[l]) begin
        done_q[l].trk  <= head[l].trk;
        done_q[l].half <= head[l].half;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_stall_wait_range, StallWait > 0 && StallWait <= 32'(AgeMax), clk_i, rst_ni)
  `HWD_ASSERT(a_read_wait_range, 2 * PairGap - 1 <= 32'(AgeMax) && PairGap >= 3, clk_i, rst_ni)
  `HWD_ASSERT(a_write_free, (write & ~head_valid) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_lane_target_unique, !(write[0] && write[1] && same_target(target[0], target[1])),
              clk_i, rst_ni)
  for (genvar l = 0; l < NumDataLanes; l++) begin : g_host_assert
    `HWD_ASSERT(a_host_only_load, head_valid[l] && head[l].write && !write[l] |->
                host_busy_i[l], clk_i, rst_ni)
    `HWD_ASSERT(a_host_load_holds_lane, host_busy_i[l] |-> !(write[l] && head[l].write), clk_i,
                rst_ni)
  end
  `HWD_COVER(c_host_half_held, host_busy_i[0] && head_valid[0] && head[0].write, clk_i, rst_ni)
  `HWD_COVER(c_host_same_half, write[0] && write[1] && head[0].write && head[1].write &&
             (head[0].half == head[1].half), clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_hold_known, hold_o, clk_i, rst_ni)
  `HWD_ASSERT(a_hold_limits, HoldLimit >= 2 * Depth + 4 && HoldRest >= 2, clk_i, rst_ni)

  // stall history
`ifndef SYNTHESIS
  logic [PairGap-2:0] stall_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_hist_q <= '0;
    end else begin
      stall_hist_q <= {stall_hist_q[PairGap-3:0], stall_q};
    end
  end

  `HWD_ASSERT(a_stall_rate, $countones({stall_hist_q, stall_q}) <= 2, clk_i, rst_ni)

  // hold window
  localparam int unsigned HoldWindow = HoldLimit + HoldRest;

  logic [HoldWindow-2:0] hold_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_hist_q <= '0;
    end else begin
      hold_hist_q <= {hold_hist_q[HoldWindow-3:0], hold_q};
    end
  end

  `HWD_ASSERT(a_hold_window, $countones({hold_hist_q, hold_q}) <= HoldLimit, clk_i, rst_ni)

  // Port part of the drain bound. A head counts the cycles in which a port
  // op took its macro before the hold could act. A head that a snoop,
  // completion or replay kept waiting is outside the bound and left out. A
  // port-kind op at T2 two cycles into an acting hold can only be a replay,
  // while in the first such cycle it may be the write-back of a merge.
  localparam int unsigned PortWaitMax = HoldRest;

  logic [NumDataLanes-1:0][AgeW-1:0] port_count_q;
  logic [NumDataLanes-1:0]           other_wait_q;

  for (genvar l = 0; l < NumDataLanes; l++) begin : g_drain_check
    logic waiting;
    logic counted;
    logic other;

    assign waiting = head_valid[l] && !head[l].write && !write[l] && busy_i[head[l].way];
    assign counted = waiting && port_busy_i[head[l].way] && !hold_hist_q[1];
    assign other   = waiting && (!port_busy_i[head[l].way] || (hold_hist_q[1] && hold_hist_q[2]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_count_q[l] <= '0;
        other_wait_q[l] <= 1'b0;
      end else if (!head_valid[l] || write[l]) begin
        port_count_q[l] <= '0;
        other_wait_q[l] <= 1'b0;
      end else begin
        if (counted && (port_count_q[l] != AgeMax)) begin
          port_count_q[l] <= port_count_q[l] + 1'b1;
        end
        if (other) begin
          other_wait_q[l] <= 1'b1;
        end
      end
    end

    `HWD_ASSERT(a_drain_port_wait, !other_wait_q[l] |-> port_count_q[l] <= AgeW'(PortWaitMax),
                clk_i, rst_ni)
  end
  `HWD_ASSERT(a_stall_pair, stall_q && !stall_hist_q[0] |=> stall_q, clk_i, rst_ni)
  `HWD_COVER(c_stall_pair, stall_q && stall_hist_q[0], clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// hwd_fill_queue_tb.sv : fill queue unit testbench
// =============================================================================

module hwd_fill_queue_tb;
  import hwd_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Depth     = 4;
  localparam int unsigned StallWait = 4;
  localparam int unsigned PairGap   = 12;

  localparam int unsigned CycleLimit = 100000;
  localparam int unsigned IdleLimit  = 2000;

  // bounds of the fill queue plan: F1, F2 and F3
  localparam int HostWaitLimit  = 1;
  localparam int ReadWaitLimit  = 23;
  localparam int DrainHeadLimit = 5;
  localparam int DrainLoseLimit = 6;
  localparam int StallWindow    = 12;
  localparam int StallLimit     = 2;
  localparam int HoldRunLimit   = 12;
  localparam int HoldRestMin    = 4;

  localparam way_t BusyWay = way_t'(3);

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic       [NumDataLanes-1:0]        fill_valid;
  logic       [NumDataLanes-1:0]        fill_ready;
  fill_half_t [NumDataLanes-1:0]        fill;
  logic       [     NumWays-1:0]        busy;
  logic       [     NumWays-1:0]        port_busy;
  logic       [NumDataLanes-1:0]        host_busy;
  logic       [NumDataLanes-1:0]        write_valid;
  fill_half_t [NumDataLanes-1:0]        write_half;
  logic       [NumDataLanes-1:0]        done_valid;
  fill_done_t [NumDataLanes-1:0]        done;
  logic                                 stall;
  logic                                 hold;

  hwd_fill_queue #(
    .Depth     (Depth),
    .StallWait (StallWait),
    .PairGap   (PairGap)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .fill_valid_i  (fill_valid),
    .fill_ready_o  (fill_ready),
    .fill_i        (fill),
    .busy_i        (busy),
    .port_busy_i   (port_busy),
    .host_busy_i   (host_busy),
    .write_valid_o (write_valid),
    .write_o       (write_half),
    .done_valid_o  (done_valid),
    .done_o        (done),
    .stall_o       (stall),
    .hold_o        (hold)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  string   test_name;
  int      seed;
  int      errors;
  longint  cycle;
  longint  last_progress;

  // pipeline model knobs
  int      port_pct;
  int      merge_pct;
  int      port_way_pct;
  bit      storm;
  int      load_pct;

  // measured figures
  int      worst_read_wait;
  int      worst_host_wait;
  int      worst_stalls;
  longint  held_grants;
  longint  port_grants;

  // halves sent and written, by tag
  typedef struct {
    fill_half_t half;
    int         lane;
    longint     head_at;
    longint     written_at;
  } sent_t;

  sent_t   sent[$];
  int      lane_queue[NumDataLanes][$];
  fill_half_t send_queue[NumDataLanes][$];

  function automatic void fail(string what);
    $display("[%0d] ERROR %s", cycle, what);
    errors++;
  endfunction

  // ===========================================================================
  // Clock and pipeline model
  // ===========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A grants a port op unless held, stalled or behind a merge. The op uses
  // its way at T2 two cycles later, and a merge also in the cycle after.
  // During a storm A grants a snoop on the busy way instead, which no hold
  // stops.
  logic       t1_valid_q;
  logic       t1_port_q;
  logic       t1_merge_q;
  way_t       t1_way_q;
  logic       t2_valid_q;
  logic       t2_port_q;
  logic       t2_merge_q;
  way_t       t2_way_q;
  logic       wb_valid_q;
  way_t       wb_way_q;
  logic       merge_bubble_q;
  logic       grant;
  logic       grant_merge;
  way_t       grant_way;
  logic       port_want;
  int         load_gap;

  // scripted grants at A, taken ahead of the random ones
  typedef struct {
    bit   want;
    way_t way;
    bit   merge;
  } grant_plan_t;

  grant_plan_t plan[$];

  always_comb begin
    port_busy = '0;
    busy      = '0;
    if (t2_valid_q) busy[t2_way_q] = 1'b1;
    if (t2_valid_q && t2_port_q) port_busy[t2_way_q] = 1'b1;
    if (wb_valid_q) begin
      busy[wb_way_q]      = 1'b1;
      port_busy[wb_way_q] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_q     <= 1'b0;
      t2_valid_q     <= 1'b0;
      wb_valid_q     <= 1'b0;
      merge_bubble_q <= 1'b0;
      host_busy      <= '0;
      load_gap = 0;
    end else begin
      port_want   = ($urandom_range(99) < port_pct);
      grant_merge = ($urandom_range(99) < merge_pct);
      grant_way   = ($urandom_range(99) < port_way_pct) ? BusyWay : way_t'($urandom_range(NumWays - 1));
      if (plan.size() != 0) begin
        port_want   = plan[0].want;
        grant_merge = plan[0].merge;
        grant_way   = plan[0].way;
        void'(plan.pop_front());
      end
      grant       = port_want && !hold && !stall && !merge_bubble_q && !storm;
      if (port_want && hold && !stall && !merge_bubble_q && !storm) held_grants++;
      if (grant) port_grants++;
      t1_valid_q     <= grant || (storm && !stall && !merge_bubble_q);
      t1_port_q      <= grant;
      t1_merge_q     <= grant && grant_merge;
      t1_way_q       <= grant ? grant_way : BusyWay;
      t2_valid_q     <= t1_valid_q;
      t2_port_q      <= t1_port_q;
      t2_merge_q     <= t1_merge_q;
      t2_way_q       <= t1_way_q;
      wb_valid_q     <= t2_valid_q && t2_merge_q;
      wb_way_q       <= t2_way_q;
      merge_bubble_q <= grant && grant_merge;
      host_busy <= '0;
      if (load_gap > 0) load_gap--;
      else if ($urandom_range(99) < load_pct) begin
        host_busy[0] <= 1'b1;
        load_gap = 3;
      end
    end
  end

  // ===========================================================================
  // Lanes in, writes and done pulses out
  // ===========================================================================

  // lane inputs change only between edges
  function automatic void drive_lanes();
    for (int l = 0; l < NumDataLanes; l++) begin
      fill_valid[l] = (send_queue[l].size() != 0);
      fill[l]       = fill_valid[l] ? send_queue[l][0] : '0;
    end
  endfunction

  always @(posedge clk) begin
    #2;
    drive_lanes();
  end

  fill_half_t done_expected[NumDataLanes][$];
  logic [PairGap-1:0] stall_history;
  fill_half_t written;
  int         tag;
  int         wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      stall_history <= {stall_history[PairGap-2:0], stall};
      if ($countones({stall_history[PairGap-2:0], stall}) > worst_stalls)
        worst_stalls = $countones({stall_history[PairGap-2:0], stall});

      for (int l = 0; l < NumDataLanes; l++) begin
        // a half becomes the head when the lane's earlier ones are written
        if (lane_queue[l].size() != 0 && sent[lane_queue[l][0]].head_at < 0 && u_dut.head_valid[l])
          sent[lane_queue[l][0]].head_at = cycle;

        if (done_valid[l]) begin
          if (done_expected[l].size() == 0) fail($sformatf("lane %0d done with no write", l));
          else begin
            written = done_expected[l].pop_front();
            if (done[l].trk != written.trk || done[l].half != written.half)
              fail($sformatf("lane %0d done for %0d.%0d, written %0d.%0d", l, done[l].trk,
                             done[l].half, written.trk, written.half));
          end
        end

        if (write_valid[l]) begin
          tag           = lane_queue[l].pop_front();
          wait_cycles   = int'(cycle - sent[tag].head_at);
          last_progress = cycle;
          if (write_half[l] != sent[tag].half) fail($sformatf("lane %0d wrote out of order", l));
          if (!write_half[l].write && busy[write_half[l].way])
            fail($sformatf("lane %0d wrote a busy macro", l));
          if (write_half[l].write && host_busy[l])
            fail($sformatf("lane %0d wrote a host half during a load", l));
          sent[tag].written_at = cycle;
          done_expected[l].push_back(write_half[l]);
          if (write_half[l].write) begin
            if (wait_cycles > worst_host_wait) worst_host_wait = wait_cycles;
          end else if (wait_cycles > worst_read_wait) worst_read_wait = wait_cycles;
        end

        if (fill_valid[l] && fill_ready[l]) void'(send_queue[l].pop_front());
      end
      if (write_valid[0] && write_valid[1] && !write_half[0].write && !write_half[1].write &&
          write_half[0].way == write_half[1].way && write_half[0].half == write_half[1].half)
        fail("both lanes wrote one macro");
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int next_trk;

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic int send(int lane, bit write, way_t way, bit half);
    fill_half_t h;
    h.write = write;
    h.set   = set_t'($urandom_range(NumSets - 1));
    h.way   = way;
    h.trk   = trk_idx_t'(next_trk);
    h.half  = half;
    h.data  = {HalfW / 32{$urandom()}};
    next_trk = (next_trk + 1) % TrkPerBank;
    sent.push_back('{half: h, lane: lane, head_at: -1, written_at: -1});
    lane_queue[lane].push_back(sent.size() - 1);
    send_queue[lane].push_back(h);
    drive_lanes();
    return sent.size() - 1;
  endfunction

  task automatic wait_drained();
    int n = 0;
    while (send_queue[0].size() + send_queue[1].size() + lane_queue[0].size() +
           lane_queue[1].size() != 0) begin
      tick();
      if (++n > 5000) begin
        fail("halves did not drain");
        return;
      end
    end
    tick(4);
  endtask

  // Read halves of one macro behind port ops that use its way in every
  // cycle. The first is written within 5 cycles of becoming the head and the
  // k-th behind it within 5 + k cycles of the first becoming the head.
  task automatic drain_round(int lanes, int per_lane);
    int tags[$];
    longint first_head;

    port_pct     = 100;
    port_way_pct = 100;
    tick(20);
    for (int i = 0; i < per_lane; i++)
      for (int l = 0; l < lanes; l++) tags.push_back(send(l, 1'b0, BusyWay, 1'b0));
    wait_drained();

    first_head = sent[tags[0]].head_at;
    foreach (tags[i]) if (sent[tags[i]].head_at < first_head) first_head = sent[tags[i]].head_at;
    tags.sort() with (sent[item].written_at);
    foreach (tags[k]) begin
      int limit = (k == 0) ? DrainHeadLimit : DrainHeadLimit + k;
      int took  = int'(sent[tags[k]].written_at - first_head);
      if (took > limit)
        fail($sformatf("%0d-th read half of the macro written %0d cycles after the first head, limit %0d",
                       k, took, limit));
    end
    if (lanes == 2 && int'(sent[tags[1]].written_at - first_head) > DrainLoseLimit)
      fail("the losing head of two on one macro waited past its limit");
  endtask

  task automatic test_drain_one();
    merge_pct = 0;
    for (int r = 0; r < 20; r++) drain_round(1, 1 + r % Depth);
    merge_pct = 40;
    for (int r = 0; r < 40; r++) drain_round(1, 1 + r % Depth);
  endtask

  task automatic test_drain_two();
    merge_pct = 0;
    for (int r = 0; r < 20; r++) drain_round(2, 1 + r % Depth);
    merge_pct = 40;
    for (int r = 0; r < 40; r++) drain_round(2, 1 + r % Depth);
  endtask

  // The head meets a port op in its first cycle and is written in the next,
  // so a hold that acts only on that head lasts one cycle. The next read half
  // of the macro becomes a head while port ops on the macro go on, one cycle
  // later or in the same cycle as the first on the other lane. It must still
  // be written within 5 + 1 cycles of the first head and within 5 (6 on a
  // tie) of its own.
  task automatic next_round(int lane, bit merge, bit tie);
    int first;
    int second;
    int took;

    port_pct = 0;
    tick(20);

    // A in cycles c to c+2: the op that blocks the first head, a free slot
    // for its write, then an op that blocks the second
    plan.push_back('{want: 1'b1, way: BusyWay, merge: 1'b0});
    plan.push_back('{want: 1'b0, way: BusyWay, merge: 1'b0});
    plan.push_back('{want: 1'b1, way: BusyWay, merge: merge});
    tick();
    first = send(0, 1'b0, BusyWay, 1'b1);
    if (tie) second = send(1, 1'b0, BusyWay, 1'b1);
    port_pct     = 100;
    port_way_pct = 100;
    merge_pct    = 0;
    tick(2);
    if (!tie) second = send(lane, 1'b0, BusyWay, 1'b1);
    wait_drained();

    if (sent[first].written_at != sent[first].head_at + 1)
      fail($sformatf("first head written %0d cycles after it became the head, setup wants 1",
                     sent[first].written_at - sent[first].head_at));
    if (!tie && sent[second].head_at != sent[first].written_at + 1)
      fail("second half did not become the head right after the first was written");

    took = int'(sent[second].written_at - sent[first].head_at);
    if (took > DrainHeadLimit + 1)
      fail($sformatf("second half written %0d cycles after the first head, limit %0d", took,
                     DrainHeadLimit + 1));
    took = int'(sent[second].written_at - sent[second].head_at);
    if (took > (tie ? DrainLoseLimit : DrainHeadLimit))
      fail($sformatf("second half written %0d cycles after its own head, limit %0d", took,
                     tie ? DrainLoseLimit : DrainHeadLimit));
  endtask

  task automatic test_drain_next();
    for (int r = 0; r < 12; r++) next_round(r % 2, r / 2 % 2, r / 4 == 2);
  endtask

  // Host halves wait only for a load and never hold the ports.
  task automatic test_host_only();
    port_pct     = 100;
    port_way_pct = 30;
    merge_pct    = 20;
    load_pct     = 20;
    for (int n = 0; n < 400; n++) begin
      for (int l = 0; l < NumDataLanes; l++)
        if (send_queue[l].size() < 2) void'(send(l, 1'b1, way_t'($urandom_range(NumWays - 1)),
                                                  1'($urandom_range(1))));
      if (hold) fail("host halves held the ports");
      tick();
    end
    wait_drained();
    if (worst_host_wait > HostWaitLimit)
      fail($sformatf("a host half waited %0d cycles at the head", worst_host_wait));
  endtask

  // Snoops take the macro in every cycle, so only the pairs free it, and
  // the hold set by the port ops before them runs into its limit.
  task automatic test_storm();
    port_pct     = 100;
    port_way_pct = 100;
    merge_pct    = 20;
    for (int r = 0; r < 10; r++) begin
      storm = 1'b0;
      tick(10);
      for (int i = 0; i < Depth; i++)
        for (int l = 0; l < NumDataLanes; l++) void'(send(l, 1'b0, BusyWay, 1'(i % 2)));
      tick(3);
      storm = 1'b1;
      wait_drained();
    end
    storm = 1'b0;
    if (worst_stalls == 0) fail("no fill stall was taken");
    if (longest_hold < HoldRunLimit) fail("the storm never reached the hold limit");
  endtask

  // Random halves, ways and port traffic.
  task automatic test_random();
    for (int n = 0; n < 20000; n++) begin
      if (n % 500 == 0) begin
        port_pct     = $urandom_range(100);
        port_way_pct = $urandom_range(100);
        merge_pct    = $urandom_range(50);
        load_pct     = $urandom_range(20);
        storm        = ($urandom_range(9) == 0);
      end
      for (int l = 0; l < NumDataLanes; l++)
        if (send_queue[l].size() < 3 && $urandom_range(99) < 60)
          void'(send(l, ($urandom_range(99) < 40), ($urandom_range(99) < 50) ? BusyWay :
                     way_t'($urandom_range(NumWays - 1)), 1'($urandom_range(1))));
      tick();
    end
    storm = 1'b0;
    wait_drained();
  endtask

  // ===========================================================================
  // Checks in every test
  // ===========================================================================

  logic last_hold;
  logic last_read_wait;
  int   hold_run;
  int   free_run;
  bit   hold_was_cut;
  int   longest_hold;

  always @(negedge clk) begin
    if (rst_n && hold && !last_hold && !last_read_wait)
      fail("hold set with no read half waiting");
    if (rst_n && hold && hold_run != 1 && u_dut.head_valid == '0)
      fail("hold set with both lanes empty past the second cycle of its run");
    if (rst_n && hold) begin
      if (!last_hold && hold_was_cut && free_run < HoldRestMin)
        fail($sformatf("hold set again %0d cycles after a run, rest %0d", free_run, HoldRestMin));
      hold_run++;
      free_run = 0;
      if (hold_run > longest_hold) longest_hold = hold_run;
      if (hold_run > HoldRunLimit) fail($sformatf("hold set %0d cycles in a row", hold_run));
    end else begin
      if (last_hold) hold_was_cut = 1'b1;
      hold_run = 0;
      free_run++;
    end
    last_hold      = rst_n && hold;
    last_read_wait = rst_n && u_dut.port_wait;
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "drain_one";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors          = 0;
    cycle           = 0;
    last_progress   = 0;
    port_pct        = 0;
    merge_pct       = 0;
    port_way_pct    = 0;
    storm           = 1'b0;
    load_pct        = 0;
    worst_read_wait = 0;
    worst_host_wait = 0;
    worst_stalls    = 0;
    held_grants     = 0;
    port_grants     = 0;
    next_trk        = 0;
    stall_history   = '0;
    last_hold       = 1'b0;
    last_read_wait  = 1'b0;
    hold_run        = 0;
    free_run        = 0;
    hold_was_cut    = 1'b0;
    longest_hold    = 0;
    fill_valid      = '0;
    fill            = '0;

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "drain_one":  test_drain_one();
      "drain_two":  test_drain_two();
      "drain_next": test_drain_next();
      "host_only":  test_host_only();
      "storm":      test_storm();
      "random":     test_random();
      default:      fail({"unknown test ", test_name});
    endcase

    tick(10);
    if (worst_read_wait > ReadWaitLimit)
      fail($sformatf("a read half waited %0d cycles at the head, limit %0d", worst_read_wait,
                     ReadWaitLimit));
    if (worst_stalls > StallLimit)
      fail($sformatf("%0d fill stalls in %0d cycles, limit %0d", worst_stalls, StallWindow,
                     StallLimit));
    if (sent.size() == 0) fail("no half was sent");
    if (errors == 0)
      $display("PASS data %s seed %0d halves %0d worst read head %0d host head %0d %s", test_name,
               seed, sent.size(), worst_read_wait, worst_host_wait,
               $sformatf("stalls %0d in %0d, port grants %0d held %0d, longest hold %0d",
                         worst_stalls, StallWindow, port_grants, held_grants, longest_hold));
    else $display("FAIL data %s seed %0d errors %0d", test_name, seed, errors);
    $finish;
  end

  always @(negedge clk) begin
    if (cycle > CycleLimit || (rst_n && cycle - last_progress > IdleLimit && cycle > IdleLimit)) begin
      $display("FAIL data %s seed %0d watchdog at cycle %0d", test_name, seed, cycle);
      $finish;
    end
  end

endmodule

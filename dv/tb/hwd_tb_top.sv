// =============================================================================
// hwd_tb_top.sv : top-level testbench around hwd_dcoh
// =============================================================================

module hwd_tb_top;
  import hwd_pkg::*;
  import hwd_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================

  logic clk;
  logic rst_n;

  logic      [NumPorts-1:0]     axi_ar_valid;
  logic      [NumPorts-1:0]     axi_ar_ready;
  axi_ax_t   [NumPorts-1:0]     axi_ar;
  logic      [NumPorts-1:0]     axi_aw_valid;
  logic      [NumPorts-1:0]     axi_aw_ready;
  axi_ax_t   [NumPorts-1:0]     axi_aw;
  logic      [NumPorts-1:0]     axi_w_valid;
  logic      [NumPorts-1:0]     axi_w_ready;
  axi_w_t    [NumPorts-1:0]     axi_w;
  logic      [NumPorts-1:0]     axi_r_valid;
  logic      [NumPorts-1:0]     axi_r_ready;
  axi_r_t    [NumPorts-1:0]     axi_r;
  logic      [NumPorts-1:0]     axi_b_valid;
  logic      [NumPorts-1:0]     axi_b_ready;
  axi_b_t    [NumPorts-1:0]     axi_b;

  logic                         d2h_req_valid;
  d2h_req_t                     d2h_req;
  logic                         d2h_req_credit;
  logic                         d2h_rsp_valid;
  d2h_rsp_t                     d2h_rsp;
  logic                         d2h_rsp_credit;
  logic                         d2h_data_valid;
  d2h_data_t                    d2h_data;
  logic                         d2h_data_credit;
  logic                         h2d_req_valid;
  h2d_req_t                     h2d_req;
  logic                         h2d_req_credit;
  logic                         h2d_rsp_valid;
  h2d_rsp_t                     h2d_rsp;
  logic                         h2d_rsp_credit;
  logic      [NumDataLanes-1:0] h2d_data_valid;
  h2d_data_t [NumDataLanes-1:0] h2d_data;
  logic      [NumDataLanes-1:0] h2d_data_credit;

  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic      [ApbAddrW-1:0]     apb_paddr;
  logic      [31:0]             apb_pwdata;
  logic      [31:0]             apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // DUT
  // ===========================================================================

  hwd_dcoh u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .axi_ar_valid_i    (axi_ar_valid),
    .axi_ar_ready_o    (axi_ar_ready),
    .axi_ar_i          (axi_ar),
    .axi_aw_valid_i    (axi_aw_valid),
    .axi_aw_ready_o    (axi_aw_ready),
    .axi_aw_i          (axi_aw),
    .axi_w_valid_i     (axi_w_valid),
    .axi_w_ready_o     (axi_w_ready),
    .axi_w_i           (axi_w),
    .axi_r_valid_o     (axi_r_valid),
    .axi_r_ready_i     (axi_r_ready),
    .axi_r_o           (axi_r),
    .axi_b_valid_o     (axi_b_valid),
    .axi_b_ready_i     (axi_b_ready),
    .axi_b_o           (axi_b),
    .d2h_req_valid_o   (d2h_req_valid),
    .d2h_req_o         (d2h_req),
    .d2h_req_credit_i  (d2h_req_credit),
    .d2h_rsp_valid_o   (d2h_rsp_valid),
    .d2h_rsp_o         (d2h_rsp),
    .d2h_rsp_credit_i  (d2h_rsp_credit),
    .d2h_data_valid_o  (d2h_data_valid),
    .d2h_data_o        (d2h_data),
    .d2h_data_credit_i (d2h_data_credit),
    .h2d_req_valid_i   (h2d_req_valid),
    .h2d_req_i         (h2d_req),
    .h2d_req_credit_o  (h2d_req_credit),
    .h2d_rsp_valid_i   (h2d_rsp_valid),
    .h2d_rsp_i         (h2d_rsp),
    .h2d_rsp_credit_o  (h2d_rsp_credit),
    .h2d_data_valid_i  (h2d_data_valid),
    .h2d_data_i        (h2d_data),
    .h2d_data_credit_o (h2d_data_credit),
    .apb_psel_i        (apb_psel),
    .apb_penable_i     (apb_penable),
    .apb_pwrite_i      (apb_pwrite),
    .apb_paddr_i       (apb_paddr),
    .apb_pwdata_i      (apb_pwdata),
    .apb_prdata_o      (apb_prdata),
    .apb_pready_o      (apb_pready),
    .apb_pslverr_o     (apb_pslverr),
    .irq_o             (irq)
  );

  // ===========================================================================
  // Agents
  // ===========================================================================

  hwd_tb_host u_host (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .d2h_req_valid_i   (d2h_req_valid),
    .d2h_req_i         (d2h_req),
    .d2h_req_credit_o  (d2h_req_credit),
    .d2h_rsp_valid_i   (d2h_rsp_valid),
    .d2h_rsp_i         (d2h_rsp),
    .d2h_rsp_credit_o  (d2h_rsp_credit),
    .d2h_data_valid_i  (d2h_data_valid),
    .d2h_data_i        (d2h_data),
    .d2h_data_credit_o (d2h_data_credit),
    .h2d_req_valid_o   (h2d_req_valid),
    .h2d_req_o         (h2d_req),
    .h2d_req_credit_i  (h2d_req_credit),
    .h2d_rsp_valid_o   (h2d_rsp_valid),
    .h2d_rsp_o         (h2d_rsp),
    .h2d_rsp_credit_i  (h2d_rsp_credit),
    .h2d_data_valid_o  (h2d_data_valid),
    .h2d_data_o        (h2d_data),
    .h2d_data_credit_i (h2d_data_credit)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_axi
    hwd_tb_axi #(
      .PortId (p)
    ) u_axi (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ar_valid_o (axi_ar_valid[p]),
      .ar_ready_i (axi_ar_ready[p]),
      .ar_o       (axi_ar[p]),
      .aw_valid_o (axi_aw_valid[p]),
      .aw_ready_i (axi_aw_ready[p]),
      .aw_o       (axi_aw[p]),
      .w_valid_o  (axi_w_valid[p]),
      .w_ready_i  (axi_w_ready[p]),
      .w_o        (axi_w[p]),
      .r_valid_i  (axi_r_valid[p]),
      .r_ready_o  (axi_r_ready[p]),
      .r_i        (axi_r[p]),
      .b_valid_i  (axi_b_valid[p]),
      .b_ready_o  (axi_b_ready[p]),
      .b_i        (axi_b[p])
    );
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  string  test_name;
  bit     test_started;
  int     seed;
  longint cycle_limit;
  longint stall_limit;

  always @(posedge clk) begin
    if (cycle > cycle_limit) finish_test($sformatf("cycle limit %0d reached", cycle_limit));
    if (cycle - last_progress > stall_limit)
      finish_test($sformatf("no progress for %0d cycles", stall_limit));
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  bit test_finished;

  // A test may end from its own program and from a watchdog in the same
  // cycle, so only the first call decides the result.
  task automatic finish_test(string reason);
    int ref_errors;
    if (test_finished) return;
    test_finished = 1'b1;
    ref_errors = ref_final();
    $display("%0d cycles simulated", cycle);
    if (reason == "" && error_count == 0 && ref_errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
      return;
    end
    if (reason == "") reason = (error_count != 0) ? first_error
                             : $sformatf("%0d reference model errors", ref_errors);
    u_host.report_open();
    g_axi[0].u_axi.report_open();
    g_axi[1].u_axi.report_open();
    g_axi[2].u_axi.report_open();
    g_axi[3].u_axi.report_open();
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "test failed");
  endtask

  function automatic void check(bit ok, string msg);
    if (!ok) tb_error(msg);
  endfunction

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_idle();
    bit idle = u_host.quiet();
    idle &= g_axi[0].u_axi.idle();
    idle &= g_axi[1].u_axi.idle();
    idle &= g_axi[2].u_axi.idle();
    idle &= g_axi[3].u_axi.idle();
    return idle;
  endfunction

  task automatic wait_idle(int limit = 100000);
    int n = 0;
    clocks(2);
    while (!all_idle()) begin
      clocks(1);
      n++;
      if (n > limit) finish_test("traffic did not drain");
    end
    clocks(20);
  endtask

  function automatic burst_t mk(int id, longint addr, int len = 1, int size = 5,
                                axi_burst_e kind = AxiBurstIncr, logic [3:0] cache = 4'b1111);
    burst_t b;
    b.id    = AxiIdW'(id);
    b.addr  = addr;
    b.len   = len;
    b.size  = size;
    b.burst = kind;
    b.cache = cache;
    b.write = 1'b0;
    return b;
  endfunction

  function automatic void read(int port, burst_t b);
    case (port)
      0: g_axi[0].u_axi.push_read(b);
      1: g_axi[1].u_axi.push_read(b);
      2: g_axi[2].u_axi.push_read(b);
      default: g_axi[3].u_axi.push_read(b);
    endcase
  endfunction

  function automatic void write(int port, burst_t b, bit partial);
    case (port)
      0: g_axi[0].u_axi.push_write(b, partial);
      1: g_axi[1].u_axi.push_write(b, partial);
      2: g_axi[2].u_axi.push_write(b, partial);
      default: g_axi[3].u_axi.push_write(b, partial);
    endcase
  endfunction

  // one whole line, two full beats
  task automatic read_line(int port, longint line, logic [3:0] cache = 4'b1111);
    read(port, mk(1, line * LineBytes, 1, 5, AxiBurstIncr, cache));
    wait_idle();
  endtask

  task automatic write_line(int port, longint line, bit partial);
    write(port, mk(2, line * LineBytes), partial);
    wait_idle();
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= addr;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    data = apb_prdata;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_access(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  // Asserts the reset `offset` time units after a clock edge, holds it, and
  // re-bases the reference model on host memory, which is all a reset keeps.
  // Returns on the edge that releases rst_n.
  task automatic reset_block(int low_cycles, int offset);
    #(offset);
    rst_n = 1'b0;
    clocks(low_cycles);
    ref_rebase(cycle);
    foreach (u_host.mem[line]) ref_rebase_line(line, u_host.mem[line], cycle);
    rst_n <= 1'b1;
  endtask

  task automatic all_ports_quiet();
    g_axi[0].u_axi.gap_pct = 0;
    g_axi[1].u_axi.gap_pct = 0;
    g_axi[2].u_axi.gap_pct = 0;
    g_axi[3].u_axi.gap_pct = 0;
    g_axi[0].u_axi.r_ready_pct = 100;
    g_axi[1].u_axi.r_ready_pct = 100;
    g_axi[2].u_axi.r_ready_pct = 100;
    g_axi[3].u_axi.r_ready_pct = 100;
    g_axi[0].u_axi.b_ready_pct = 100;
    g_axi[1].u_axi.b_ready_pct = 100;
    g_axi[2].u_axi.b_ready_pct = 100;
    g_axi[3].u_axi.b_ready_pct = 100;
  endtask

  `include "hwd_tb_tests.svh"
  `include "hwd_tb_tests_race.svh"
  `include "hwd_tb_tests_periph.svh"
  `include "hwd_tb_tests_own.svh"
  `include "hwd_tb_tests_bound.svh"
  `include "hwd_tb_tests_ways.svh"
  `include "hwd_tb_tests_resend.svh"
  `include "hwd_tb_tests_axi.svh"
  `include "hwd_tb_tests_sweep.svh"
  `include "hwd_tb_tests_wait.svh"
  `include "hwd_tb_tests_edge.svh"
  `include "hwd_tb_tests_cover.svh"
  `include "hwd_tb_tests_drain.svh"
  `include "hwd_tb_tests_stream.svh"
  `include "hwd_tb_tests_slow.svh"
  `include "hwd_tb_tests_queue.svh"
  `include "hwd_tb_tests_order.svh"
  `include "hwd_tb_tests_mixed.svh"
  `include "hwd_tb_tests_queue_order.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "read_miss_hit";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) cycle_limit = 30000;
    if (!$value$plusargs("STALL=%d", stall_limit)) stall_limit = 20000;
    void'($urandom(seed));
    u_host.trace = $test$plusargs("TRACE");
    ref_reset();
    cycle         = 0;
    last_progress = 0;
    error_count   = 0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    apb_pwrite    = 1'b0;
    apb_paddr     = '0;
    apb_pwdata    = '0;
    // Start high so the reset has a falling edge whatever the random initial state.
    rst_n         = 1'b1;
    #2;
    rst_n         = 1'b0;
    clocks(10);
    rst_n <= 1'b1;
    clocks(2);
    if (!known_test(test_name)) finish_test($sformatf("unknown test %s", test_name));
    test_started = 1'b1;
  end

  function automatic bit known_test(string name);
    string key   = {" ", name, " "};
    string names = {TestNames, RaceTestNames, PeriphTestNames, OwnTestNames, BoundTestNames,
                    WaysTestNames, ResendTestNames, AxiTestNames, SweepTestNames,
                    WaitTestNames, EdgeTestNames, CoverTestNames, DrainTestNames,
                    StreamTestNames, SlowTestNames, QueueTestNames, OrderTestNames,
                    MixedTestNames, QueueOrderTestNames};
    for (int i = 0; i + key.len() <= names.len(); i++)
      if (names.substr(i, i + key.len() - 1) == key) return 1'b1;
    return 1'b0;
  endfunction

endmodule

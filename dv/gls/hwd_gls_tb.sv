// =============================================================================
// hwd_gls_tb.sv : gate-level testbench of the small configuration
// =============================================================================

`timescale 1ns / 1ps

module hwd_gls_tb;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int NumPorts    = 4;
  localparam int NumLanes    = 2;
  localparam int HalfPeriod  = 5;
  localparam int ResetCycles = 8;
  localparam int InitLimit   = 2000;
  localparam int WaitLimit   = 400;
  localparam int QuietCycles = 64;
  localparam int RunLimit    = 20000;
  localparam int LogDepth    = 16;

  // The host holds the FIFO depth of the small configuration on every H2D
  // channel and lane after initialization, not the product's 32.
  localparam int H2dCredits  = 8;
  localparam int D2hCredits  = 2;

  // A tracker CQID is the bank above the tracker index, and the small
  // configuration has four trackers per bank.
  localparam int TrkIdxW     = 2;

  // ===========================================================================
  // Message formats
  // ===========================================================================

  localparam int AxW      = 77;
  localparam int WW       = 289;
  localparam int RW       = 263;
  localparam int BW       = 6;
  localparam int H2dDataW = 266;

  typedef struct packed {
    logic [3:0]  id;
    logic [51:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } axi_ax_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } axi_w_t;

  typedef struct packed {
    logic [3:0]   id;
    logic [255:0] data;
    logic [1:0]   resp;
    logic         last;
  } axi_r_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [2:0]  opcode;
    logic [8:0]  cqid;
    logic [45:0] addr;
  } d2h_req_t;

  typedef struct packed {
    logic [2:0]  opcode;
    logic [11:0] uqid;
  } d2h_rsp_t;

  typedef struct packed {
    logic [11:0]  uqid;
    logic [63:0]  be;
    logic [511:0] data;
  } d2h_data_t;

  typedef struct packed {
    logic [1:0]  opcode;
    logic [11:0] uqid;
    logic [45:0] addr;
  } h2d_req_t;

  typedef struct packed {
    logic [1:0]  opcode;
    logic [1:0]  state;
    logic [8:0]  cqid;
    logic [11:0] uqid;
  } h2d_rsp_t;

  typedef struct packed {
    logic [8:0]   cqid;
    logic         half;
    logic [255:0] data;
  } h2d_data_t;

  // encodings
  localparam logic [2:0] D2hRdShared  = 3'd2;
  localparam logic [2:0] D2hRdOwn     = 3'd3;
  localparam logic [2:0] RspIHitSE    = 3'd2;
  localparam logic [2:0] RspSFwdM     = 3'd4;
  localparam logic [1:0] SnpData      = 2'd0;
  localparam logic [1:0] SnpInv       = 2'd1;
  localparam logic [1:0] H2dGo        = 2'd0;
  localparam logic [1:0] MesiS        = 2'd1;
  localparam logic [1:0] MesiM        = 2'd3;
  localparam logic [1:0] BurstIncr    = 2'd1;
  localparam logic [1:0] RespOkay     = 2'd0;
  localparam logic [3:0] CacheAlloc   = 4'b1111;
  localparam logic [11:0] RegId       = 12'h000;
  localparam logic [11:0] RegStatus   = 12'h008;
  localparam logic [11:0] RegOccTrk   = 12'h00C;
  localparam logic [11:0] RegOccSnpVb = 12'h010;
  localparam logic [11:0] RegErrStat  = 12'h040;
  localparam logic [31:0] IdValue     = 32'h4844_434F;

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;

  logic [NumPorts-1:0]          ar_valid;
  logic [NumPorts-1:0]          ar_ready;
  logic [NumPorts*AxW-1:0]      ar;
  logic [NumPorts-1:0]          aw_valid;
  logic [NumPorts-1:0]          aw_ready;
  logic [NumPorts*AxW-1:0]      aw;
  logic [NumPorts-1:0]          w_valid;
  logic [NumPorts-1:0]          w_ready;
  logic [NumPorts*WW-1:0]       w;
  logic [NumPorts-1:0]          r_valid;
  logic [NumPorts-1:0]          r_ready;
  logic [NumPorts*RW-1:0]       r;
  logic [NumPorts-1:0]          b_valid;
  logic [NumPorts-1:0]          b_ready;
  logic [NumPorts*BW-1:0]       b;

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
  logic [NumLanes-1:0]          h2d_data_valid;
  logic [NumLanes*H2dDataW-1:0] h2d_data;
  logic [NumLanes-1:0]          h2d_data_credit;

  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic [11:0]                  apb_paddr;
  logic [31:0]                  apb_pwdata;
  logic [31:0]                  apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;

  hwd_dcoh u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .axi_ar_valid_i    (ar_valid),
    .axi_ar_ready_o    (ar_ready),
    .axi_ar_i          (ar),
    .axi_aw_valid_i    (aw_valid),
    .axi_aw_ready_o    (aw_ready),
    .axi_aw_i          (aw),
    .axi_w_valid_i     (w_valid),
    .axi_w_ready_o     (w_ready),
    .axi_w_i           (w),
    .axi_r_valid_o     (r_valid),
    .axi_r_ready_i     (r_ready),
    .axi_r_o           (r),
    .axi_b_valid_o     (b_valid),
    .axi_b_ready_i     (b_ready),
    .axi_b_o           (b),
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
  // Clock and cycle count
  // ===========================================================================

  logic clk_run;
  int   cycle;

  initial begin
    clk = 1'b0;
    wait (clk_run);
    forever #HalfPeriod clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(input string reason);
    $display("GLS FAIL: %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  initial begin
    #(2 * HalfPeriod * RunLimit);
    fail($sformatf("run limit of %0d cycles reached", RunLimit));
  end

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic checking;
  int   unknown_bits;

  task automatic known(input string name, input logic [NumPorts-1:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        unknown_bits++;
        if (checking && width == 1) begin
          fail($sformatf("control output %s is %b", name, value[i]));
        end else if (checking) begin
          fail($sformatf("control output %s[%0d] is %b", name, i, value[i]));
        end
      end
    end
  endtask

  task automatic check_controls();
    unknown_bits = 0;
    known("axi_ar_ready_o", ar_ready, NumPorts);
    known("axi_aw_ready_o", aw_ready, NumPorts);
    known("axi_w_ready_o", w_ready, NumPorts);
    known("axi_r_valid_o", r_valid, NumPorts);
    known("axi_b_valid_o", b_valid, NumPorts);
    known("d2h_req_valid_o", d2h_req_valid, 1);
    known("d2h_rsp_valid_o", d2h_rsp_valid, 1);
    known("d2h_data_valid_o", d2h_data_valid, 1);
    known("h2d_req_credit_o", h2d_req_credit, 1);
    known("h2d_rsp_credit_o", h2d_rsp_credit, 1);
    known("h2d_data_credit_o", h2d_data_credit, NumLanes);
    known("apb_pready_o", apb_pready, 1);
    known("apb_pslverr_o", apb_pslverr, 1);
    known("irq_o", irq, 1);
  endtask

  // ===========================================================================
  // Host credits
  // ===========================================================================

  // H2D credits the host holds, and D2H credits the block holds as the host
  // counts them. A D2H credit is counted from the cycle after its pulse.
  int h2d_req_held;
  int h2d_rsp_held;
  int h2d_lane_held [NumLanes];
  int d2h_held      [3];
  int d2h_owed      [3];

  always @(posedge clk) begin
    #1;
    d2h_req_credit  = d2h_owed[0] > 0;
    d2h_rsp_credit  = d2h_owed[1] > 0;
    d2h_data_credit = d2h_owed[2] > 0;
    for (int c = 0; c < 3; c++) begin
      if (d2h_owed[c] > 0) begin
        d2h_owed[c]--;
      end
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  d2h_req_t  req_log    [LogDepth];
  int        req_count;
  d2h_rsp_t  rsp_log    [LogDepth];
  int        rsp_count;
  int        rsp_cycle  [LogDepth];
  d2h_data_t data_log   [LogDepth];
  int        data_count;
  int        data_cycle [LogDepth];
  axi_r_t    r_log      [NumPorts * LogDepth];
  int        r_count    [NumPorts];
  axi_b_t    b_log      [NumPorts * LogDepth];
  int        b_count    [NumPorts];

  task automatic take_credit(input int channel, input string name);
    if (d2h_held[channel] == 0) begin
      fail($sformatf("%s sent without a credit", name));
    end
    d2h_held[channel]--;
    d2h_owed[channel]++;
  endtask

  always @(negedge clk) begin : monitor
    axi_r_t beat;
    axi_b_t resp;

    check_controls();

    // H2D credit returns
    if (h2d_req_credit) begin
      h2d_req_held++;
    end
    if (h2d_rsp_credit) begin
      h2d_rsp_held++;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (h2d_data_credit[l]) begin
        h2d_lane_held[l]++;
      end
    end
    if (h2d_req_held > H2dCredits || h2d_rsp_held > H2dCredits ||
        h2d_lane_held[0] > H2dCredits || h2d_lane_held[1] > H2dCredits) begin
      fail("the block returned more H2D credits than its FIFO depth");
    end

    // D2H messages
    if (d2h_req_valid) begin
      take_credit(0, "D2H Request");
      if (req_count == LogDepth) begin
        fail("too many D2H requests");
      end
      req_log[req_count] = d2h_req;
      req_count++;
    end
    if (d2h_rsp_valid) begin
      take_credit(1, "D2H Response");
      if (rsp_count == LogDepth) begin
        fail("too many D2H responses");
      end
      rsp_log[rsp_count]   = d2h_rsp;
      rsp_cycle[rsp_count] = cycle;
      rsp_count++;
    end
    if (d2h_data_valid) begin
      take_credit(2, "D2H Data");
      if (data_count == LogDepth) begin
        fail("too many D2H data lines");
      end
      data_log[data_count]   = d2h_data;
      data_cycle[data_count] = cycle;
      data_count++;
    end
    d2h_held[0] += d2h_req_credit;
    d2h_held[1] += d2h_rsp_credit;
    d2h_held[2] += d2h_data_credit;

    // AXI responses
    for (int p = 0; p < NumPorts; p++) begin
      if (r_valid[p] && r_ready[p]) begin
        beat = r[p*RW+:RW];
        if (r_count[p] == LogDepth) begin
          fail($sformatf("too many R beats on port %0d", p));
        end
        r_log[p*LogDepth+r_count[p]] = beat;
        r_count[p]++;
      end
      if (b_valid[p] && b_ready[p]) begin
        resp = b[p*BW+:BW];
        if (b_count[p] == LogDepth) begin
          fail($sformatf("too many B responses on port %0d", p));
        end
        b_log[p*LogDepth+b_count[p]] = resp;
        b_count[p]++;
      end
    end
  end

  // ===========================================================================
  // Line contents
  // ===========================================================================

  // Every byte of a host line differs from the others, so a swapped half or a
  // shifted lane shows up as a wrong byte.
  function automatic logic [511:0] host_line(input logic [45:0] line);
    logic [7:0] value;
    for (int i = 0; i < 64; i++) begin
      value = i * 37 + line[7:0] * 11 + 8'h5A;
      host_line[8*i+:8] = value;
    end
  endfunction

  logic [45:0]  line_addr;
  logic [511:0] memory_line;
  logic [511:0] device_line;

  // ===========================================================================
  // Host
  // ===========================================================================

  task automatic await_credit(input int channel, input string name);
    int waited = 0;
    while ((channel == 0 && h2d_req_held == 0) ||
           (channel == 1 && h2d_rsp_held == 0) ||
           (channel >= 2 && h2d_lane_held[channel-2] == 0)) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("no %s credit within %0d cycles", name, WaitLimit));
      end
    end
  endtask

  task automatic send_snoop(input logic [1:0] opcode, input logic [11:0] uqid);
    h2d_req_t message;
    await_credit(0, "H2D Request");
    h2d_req_held--;
    message.opcode = opcode;
    message.uqid   = uqid;
    message.addr   = line_addr;
    h2d_req        = message;
    h2d_req_valid  = 1'b1;
    tick();
    h2d_req_valid  = 1'b0;
    h2d_req        = '0;
  endtask

  task automatic send_go(input logic [8:0] cqid, input logic [1:0] state);
    h2d_rsp_t message;
    await_credit(1, "H2D Response");
    h2d_rsp_held--;
    message.opcode = H2dGo;
    message.state  = state;
    message.cqid   = cqid;
    message.uqid   = 12'h3C1;
    h2d_rsp        = message;
    h2d_rsp_valid  = 1'b1;
    tick();
    h2d_rsp_valid  = 1'b0;
    h2d_rsp        = '0;
  endtask

  task automatic send_half(input int lane, input logic [8:0] cqid, input logic half);
    h2d_data_t message;
    await_credit(2 + lane, $sformatf("H2D Data lane %0d", lane));
    h2d_lane_held[lane]--;
    message.cqid   = cqid;
    message.half   = half;
    message.data   = memory_line[256*half+:256];
    h2d_data[lane*H2dDataW+:H2dDataW] = message;
    h2d_data_valid[lane] = 1'b1;
    tick();
    h2d_data_valid[lane] = 1'b0;
    h2d_data[lane*H2dDataW+:H2dDataW] = '0;
  endtask

  // ===========================================================================
  // D2H checks
  // ===========================================================================

  task automatic expect_request(input logic [2:0] opcode, output logic [8:0] cqid);
    d2h_req_t message;
    int       index = req_count;
    int       waited = 0;
    while (req_count == index) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("no D2H request %0d within %0d cycles", index, WaitLimit));
      end
    end
    message = req_log[index];
    if (message.opcode !== opcode || message.addr !== line_addr) begin
      fail($sformatf("D2H request %0d is opcode %0d line %h, expected opcode %0d line %h",
                     index, message.opcode, message.addr, opcode, line_addr));
    end
    if ((message.cqid >> TrkIdxW) !== 9'(line_addr[1:0])) begin
      fail($sformatf("D2H request %0d carries CQID %h, not a tracker of bank %0d",
                     index, message.cqid, line_addr[1:0]));
    end
    cqid = message.cqid;
  endtask

  task automatic expect_response(input logic [2:0] opcode, input logic [11:0] uqid);
    d2h_rsp_t message;
    int       index = rsp_count;
    int       waited = 0;
    while (rsp_count == index) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("no D2H response %0d within %0d cycles", index, WaitLimit));
      end
    end
    message = rsp_log[index];
    if (message.opcode !== opcode || message.uqid !== uqid) begin
      fail($sformatf("D2H response %0d is opcode %0d UQID %h, expected opcode %0d UQID %h",
                     index, message.opcode, message.uqid, opcode, uqid));
    end
  endtask

  task automatic expect_data(input logic [11:0] uqid);
    d2h_data_t    message;
    logic [511:0] line;
    int        index = data_count;
    int        waited = 0;
    while (data_count == index) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("no D2H data line %0d within %0d cycles", index, WaitLimit));
      end
    end
    message = data_log[index];
    if (message.uqid !== uqid || message.be !== {64{1'b1}}) begin
      fail($sformatf("D2H data %0d has UQID %h and byte enables %h", index, message.uqid,
                     message.be));
    end
    if (data_cycle[index] <= rsp_cycle[rsp_count-1]) begin
      fail($sformatf("D2H data %0d was sent before its response", index));
    end
    line = message.data;
    for (int i = 0; i < 64; i++) begin
      if (line[8*i+:8] !== device_line[8*i+:8]) begin
        fail($sformatf("D2H data %0d byte %0d is %h, expected %h", index, i, line[8*i+:8],
                       device_line[8*i+:8]));
      end
    end
  endtask

  task automatic expect_counts(input int requests, input int responses, input int lines);
    if (req_count != requests || rsp_count != responses || data_count != lines) begin
      fail($sformatf("D2H messages %0d/%0d/%0d (request/response/data), expected %0d/%0d/%0d",
                     req_count, rsp_count, data_count, requests, responses, lines));
    end
  endtask

  task automatic quiet();
    repeat (QuietCycles) tick();
  endtask

  // ===========================================================================
  // AXI master
  // ===========================================================================

  function automatic axi_ax_t burst(input logic [3:0] id, input logic [5:0] offset,
                                    input logic [2:0] size, input logic [7:0] len);
    burst       = '0;
    burst.id    = id;
    burst.addr  = {line_addr, offset};
    burst.len   = len;
    burst.size  = size;
    burst.burst = BurstIncr;
    burst.cache = CacheAlloc;
  endfunction

  // The ready is sampled on the falling edge, where the inputs of the cycle
  // are settled, and the transfer takes place on the next rising edge.
  task automatic await_ready(input int channel, input int port, input string name);
    int waited = 0;
    @(negedge clk);
    while (!(channel == 0 ? ar_ready[port] : channel == 1 ? aw_ready[port] : w_ready[port])) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("%s of port %0d not accepted within %0d cycles", name, port, WaitLimit));
      end
    end
    tick();
  endtask

  task automatic read_line(input int port, input logic [3:0] id);
    axi_r_t       beat;
    logic [255:0] data;
    int           first = r_count[port];
    int           waited = 0;

    ar[port*AxW+:AxW] = burst(id, 6'd0, 3'd5, 8'd1);
    ar_valid[port]    = 1'b1;
    await_ready(0, port, "AR");
    ar_valid[port]    = 1'b0;
    ar[port*AxW+:AxW] = '0;

    while (r_count[port] < first + 2) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("R beats of port %0d missing after %0d cycles", port, WaitLimit));
      end
    end
    for (int k = 0; k < 2; k++) begin
      beat = r_log[port*LogDepth+first+k];
      if (beat.id !== id || beat.resp !== RespOkay || beat.last !== (k == 1)) begin
        fail($sformatf("R beat %0d of port %0d has ID %h resp %b last %b", k, port, beat.id,
                       beat.resp, beat.last));
      end
      data = beat.data;
      for (int j = 0; j < 32; j++) begin
        if (data[8*j+:8] !== device_line[256*k+8*j+:8]) begin
          fail($sformatf("R beat %0d of port %0d byte %0d is %h, expected %h", k, port, j,
                         data[8*j+:8], device_line[256*k+8*j+:8]));
        end
      end
    end
  endtask

  // Sends an INCR burst that starts at an aligned offset of the line. Bytes of
  // the burst that are in the mask get a new value, and every other lane
  // carries the inverse of the line, so a stray strobe shows as a wrong byte.
  task automatic write_burst(input int port, input logic [3:0] id, input logic [5:0] offset,
                             input logic [2:0] size, input logic [7:0] len,
                             input logic [63:0] mask, input logic [7:0] change,
                             output logic [511:0] written);
    axi_w_t       beat;
    logic [255:0] lanes;
    logic [31:0]  strobes;
    int           bytes = 1 << size;
    int           position;

    written = device_line;

    fork
      begin
        aw[port*AxW+:AxW] = burst(id, offset, size, len);
        aw_valid[port]    = 1'b1;
        await_ready(1, port, "AW");
        aw_valid[port]    = 1'b0;
        aw[port*AxW+:AxW] = '0;
      end
      begin
        for (int k = 0; k <= len; k++) begin
          position = offset + k * bytes;
          lanes    = position < 32 ? ~device_line[255:0] : ~device_line[511:256];
          strobes  = '0;
          for (int i = 0; i < bytes; i++) begin
            position = offset + k * bytes + i;
            if (mask[position]) begin
              strobes[position%32]         = 1'b1;
              lanes[8*(position%32)+:8]    = device_line[8*position+:8] ^ change;
              written[8*position+:8]       = device_line[8*position+:8] ^ change;
            end
          end
          beat.data      = lanes;
          beat.strb      = strobes;
          beat.last      = (k == len);
          w[port*WW+:WW] = beat;
          w_valid[port]  = 1'b1;
          await_ready(2, port, $sformatf("W beat %0d", k));
        end
        w_valid[port]  = 1'b0;
        w[port*WW+:WW] = '0;
      end
    join
  endtask

  task automatic expect_b(input int port, input logic [3:0] id, input int count);
    axi_b_t resp;
    int     waited = 0;
    while (b_count[port] < count) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("no B on port %0d within %0d cycles", port, WaitLimit));
      end
    end
    resp = b_log[port*LogDepth+count-1];
    if (resp.id !== id || resp.resp !== RespOkay) begin
      fail($sformatf("B of port %0d has ID %h resp %b", port, resp.id, resp.resp));
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] value);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = addr;
    tick();
    apb_penable = 1'b1;
    @(negedge clk);
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0) begin
      fail($sformatf("APB read of %h: pready %b pslverr %b", addr, apb_pready, apb_pslverr));
    end
    value = apb_prdata;
    tick();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_paddr   = '0;
  endtask

  task automatic expect_register(input logic [11:0] addr, input logic [31:0] mask,
                                 input logic [31:0] expected, input string name);
    logic [31:0] value;
    apb_read(addr, value);
    if ((value & mask) !== expected) begin
      fail($sformatf("%s reads %h, expected %h under mask %h", name, value, expected, mask));
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  localparam int            ControlBits = 30;
  localparam logic [45:0]   TestLine    = 46'h2697_0C79_C12A;
  localparam logic [63:0]   OwnMask     = 64'h8001_0001_8000_F00F;
  localparam logic [63:0]   HitMask     = 64'h0000_0AFF_F000_0000;
  localparam logic [11:0]   DataUqid    = 12'h5A3;
  localparam logic [11:0]   InvUqid     = 12'h0F6;

  initial begin : test
    logic [8:0]   cqid;
    logic [511:0] written;
    int           waited;

    // idle inputs
    clk_run         = 1'b0;
    checking        = 1'b0;
    rst_n           = 1'b1;
    ar_valid        = '0;
    ar              = '0;
    aw_valid        = '0;
    aw              = '0;
    w_valid         = '0;
    w               = '0;
    r_ready         = '1;
    b_ready         = '1;
    d2h_req_credit  = 1'b0;
    d2h_rsp_credit  = 1'b0;
    d2h_data_credit = 1'b0;
    h2d_req_valid   = 1'b0;
    h2d_req         = '0;
    h2d_rsp_valid   = 1'b0;
    h2d_rsp         = '0;
    h2d_data_valid  = '0;
    h2d_data        = '0;
    apb_psel        = 1'b0;
    apb_penable     = 1'b0;
    apb_pwrite      = 1'b0;
    apb_paddr       = '0;
    apb_pwdata      = '0;
    line_addr       = TestLine;
    memory_line     = host_line(TestLine);
    device_line     = memory_line;

    // power-up state, no clock yet
    #1;
    check_controls();
    $display("GLS: %0d of %0d control output bits unknown before reset", unknown_bits,
             ControlBits);

    // reset, checked from its second cycle on
    rst_n   = 1'b0;
    clk_run = 1'b1;
    repeat (2) tick();
    checking = 1'b1;
    repeat (ResetCycles - 2) tick();
    rst_n = 1'b1;

    // initialization ends with the full H2D credit return
    waited = 0;
    while (h2d_req_held < H2dCredits || h2d_rsp_held < H2dCredits ||
           h2d_lane_held[0] < H2dCredits || h2d_lane_held[1] < H2dCredits) begin
      tick();
      waited++;
      if (waited > InitLimit) begin
        fail($sformatf("H2D credits %0d/%0d/%0d/%0d after %0d cycles, expected %0d each",
                       h2d_req_held, h2d_rsp_held, h2d_lane_held[0], h2d_lane_held[1],
                       InitLimit, H2dCredits));
      end
    end
    $display("GLS: initialization and credit return took %0d cycles after reset", waited);
    expect_register(RegId, 32'hFFFF_FFFF, IdValue, "ID");
    expect_register(RegStatus, 32'h0000_0001, 32'h1, "STATUS.init_done");
    for (int c = 0; c < 3; c++) begin
      d2h_owed[c] += D2hCredits;
    end

    // read miss, GO between the halves
    fork
      read_line(1, 4'h5);
      begin
        expect_request(D2hRdShared, cqid);
        send_half(0, cqid, 1'b1);
        send_go(cqid, MesiS);
        send_half(1, cqid, 1'b0);
      end
    join
    expect_counts(1, 0, 0);
    $display("GLS: read miss passed");

    // read hit
    read_line(1, 4'h6);
    quiet();
    expect_counts(1, 0, 0);
    $display("GLS: read hit passed");

    // partial write to the S line
    fork
      write_burst(2, 4'h9, 6'd0, 3'd5, 8'd1, OwnMask, 8'hA5, written);
      begin
        expect_request(D2hRdOwn, cqid);
        send_go(cqid, MesiM);
        fork
          send_half(0, cqid, 1'b0);
          send_half(1, cqid, 1'b1);
        join
      end
    join
    expect_b(2, 4'h9, 1);
    device_line = written;
    read_line(3, 4'h3);
    expect_counts(2, 0, 0);
    $display("GLS: write upgrade passed");

    // narrow write hit on M across the halves
    write_burst(0, 4'h2, 6'd28, 3'd2, 8'd3, HitMask, 8'h5A, written);
    expect_b(0, 4'h2, 1);
    device_line = written;
    quiet();
    expect_counts(2, 0, 0);

    read_line(3, 4'h1);
    expect_counts(2, 0, 0);
    $display("GLS: write hit and merged read passed");

    // snoops
    send_snoop(SnpData, DataUqid);
    expect_response(RspSFwdM, DataUqid);
    expect_data(DataUqid);
    memory_line = device_line;
    send_snoop(SnpInv, InvUqid);
    expect_response(RspIHitSE, InvUqid);
    quiet();
    expect_counts(2, 2, 1);
    $display("GLS: snoops passed");

    // read miss of the invalidated line, GO after both halves
    fork
      read_line(1, 4'h7);
      begin
        expect_request(D2hRdShared, cqid);
        fork
          send_half(0, cqid, 1'b1);
          send_half(1, cqid, 1'b0);
        join
        repeat (3) tick();
        send_go(cqid, MesiS);
      end
    join
    $display("GLS: read miss after the snoops passed");

    // nothing left over
    quiet();
    expect_counts(3, 2, 1);
    for (int p = 0; p < NumPorts; p++) begin
      if (r_count[p] != (p == 1 ? 6 : p == 3 ? 4 : 0)) begin
        fail($sformatf("port %0d returned %0d R beats", p, r_count[p]));
      end
      if (b_count[p] != (p == 0 || p == 2 ? 1 : 0)) begin
        fail($sformatf("port %0d returned %0d B responses", p, b_count[p]));
      end
    end
    if (h2d_req_held != H2dCredits || h2d_rsp_held != H2dCredits ||
        h2d_lane_held[0] != H2dCredits || h2d_lane_held[1] != H2dCredits) begin
      fail($sformatf("H2D credits %0d/%0d/%0d/%0d at the end, expected %0d each",
                     h2d_req_held, h2d_rsp_held, h2d_lane_held[0], h2d_lane_held[1],
                     H2dCredits));
    end
    expect_register(RegErrStat, 32'hFFFF_FFFF, 32'h0, "ERR_STATUS");
    expect_register(RegOccTrk, 32'hFFFF_FFFF, 32'h0, "OCC_TRK");
    expect_register(RegOccSnpVb, 32'hFFFF_FFFF, 32'h0, "OCC_SNP_VB");

    $display("GLS PASS: %0d cycles, 3 D2H requests, 2 responses, 1 data line, 10 R beats, 2 B",
             cycle);
    $finish;
  end

endmodule

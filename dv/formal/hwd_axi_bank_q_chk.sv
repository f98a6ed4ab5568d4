// =============================================================================
// hwd_axi_bank_q_chk.sv : bank queue retry list never overflows
// =============================================================================

module hwd_axi_bank_q_chk
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
#(
  parameter  int unsigned AddrBits = 2,
  parameter  int unsigned IdxBits  = 4,
  localparam int unsigned NumIdx   = 1 << IdxBits,
  localparam int unsigned AtBankW  = $clog2(RetryDepth + 2)
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                rd_valid_i,
  input logic                rd_alloc_i,
  input logic                rd_own_i,
  input logic [IdxBits-1:0]  rd_idx_i,
  input logic [AddrBits-1:0] rd_addr_i,
  input logic                wr_valid_i,
  input logic                wr_alloc_i,
  input logic [IdxBits-1:0]  wr_idx_i,
  input logic [AddrBits-1:0] wr_addr_i,
  input logic                wb_rd_gnt_i,
  input logic                req_ready_i,
  input logic                ack_valid_i,
  input logic                ack_refused_i,
  input logic                retry_kick_i
);

  line_req_t rd_req;
  line_req_t wr_req;
  logic      rd_ready;
  logic      wr_ready;
  logic      wb_rd_req;
  buf_idx_t  wb_rd_idx;
  logic      req_valid;
  port_req_t req;
  bank_ack_t ack;

  // Addresses and buffer indices are narrowed to a few values, which is
  // enough for same-line hits and for every list to fill.
  assign rd_req = '{write: 1'b0, alloc: rd_alloc_i, own: rd_own_i,
                    buf_idx: buf_idx_t'(rd_idx_i), addr: line_addr_t'(rd_addr_i)};
  assign wr_req = '{write: 1'b1, alloc: wr_alloc_i, own: 1'b0,
                    buf_idx: buf_idx_t'(wr_idx_i), addr: line_addr_t'(wr_addr_i)};

  hwd_axi_bank_q u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_valid_i   (rd_valid_i),
    .rd_ready_o   (rd_ready),
    .rd_i         (rd_req),
    .wr_valid_i   (wr_valid_i),
    .wr_ready_o   (wr_ready),
    .wr_i         (wr_req),
    .wb_rd_req_o  (wb_rd_req),
    .wb_rd_idx_o  (wb_rd_idx),
    .wb_rd_gnt_i  (wb_rd_gnt_i),
    .wb_rd_data_i ('0),
    .wb_rd_be_i   ('0),
    .req_valid_o  (req_valid),
    .req_ready_i  (req_ready_i),
    .req_o        (req),
    .ack_valid_i  (ack_valid_i),
    .ack_i        (ack),
    .retry_kick_i (retry_kick_i)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Bank side
  // ===========================================================================

  // The bank acks the requests it accepted in order, one per ack, each from
  // an earlier cycle. Refusal, ready and kick are free.
  logic                 write_q [RetryDepth + 1];
  logic [IdxBits-1:0]   idx_q   [RetryDepth + 1];
  logic [AtBankW-1:0]   at_bank_q;
  logic                 accept;

  assign accept      = req_valid && req_ready_i;
  assign ack.write   = write_q[0];
  assign ack.refused = ack_refused_i;
  assign ack.buf_idx = buf_idx_t'(idx_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_bank_q <= '0;
    end else begin
      at_bank_q <= at_bank_q + AtBankW'(accept) - AtBankW'(ack_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if (ack_valid_i) begin
        write_q[i] <= write_q[i+1];
        idx_q[i]   <= idx_q[i+1];
      end
    end
    if (accept && (at_bank_q <= AtBankW'(RetryDepth))) begin
      write_q[at_bank_q - AtBankW'(ack_valid_i)] <= req.write;
      idx_q[at_bank_q - AtBankW'(ack_valid_i)]   <= IdxBits'(req.buf_idx);
    end
  end

  always_comb if (rst_ni) assume (!ack_valid_i || (at_bank_q != '0));

  // ===========================================================================
  // Request side
  // ===========================================================================

  // A buffer index stays with one request from its hand-over to its last ack.
  logic [NumIdx-1:0] rd_live_q;
  logic [NumIdx-1:0] wr_live_q;
  logic              done;

  assign done = ack_valid_i && !ack_refused_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q <= '0;
      wr_live_q <= '0;
    end else begin
      if (done && !ack.write) begin
        rd_live_q[idx_q[0]] <= 1'b0;
      end
      if (done && ack.write) begin
        wr_live_q[idx_q[0]] <= 1'b0;
      end
      if (rd_valid_i && rd_ready) begin
        rd_live_q[rd_idx_i] <= 1'b1;
      end
      if (wr_valid_i && wr_ready) begin
        wr_live_q[wr_idx_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!rd_valid_i || !rd_live_q[rd_idx_i]);
      assume (!wr_valid_i || !wr_live_q[wr_idx_i]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // never more requests at the bank than retry slots
      assert (at_bank_q <= AtBankW'(RetryDepth));

      // Every refusal found a slot. No port shows the list, so its count is
      // read from inside the block.
      assert (u_dut.retry_count_q <= RetryDepth);
    end
  end

endmodule

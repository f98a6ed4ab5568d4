// =============================================================================
// hwd_axi_rd_split.sv : AR queue and read burst to line split
// =============================================================================

module hwd_axi_rd_split
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                init_done_i,
  input  logic                own_read_i,

  input  logic                ar_valid_i,
  output logic                ar_ready_o,
  input  axi_ax_t             ar_i,

  // read buffer reservation
  input  logic                rb_free_valid_i,
  input  buf_idx_t            rb_free_idx_i,
  output logic                rb_alloc_o,
  output rd_line_t            rb_line_o,

  // line to its bank, never held back
  output logic                line_valid_o,
  output bank_t               line_bank_o,
  output line_req_t           line_o
);

  `include "hwd_assert.svh"

  // FIFO fill levels are left open where nothing uses them
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned ArDepth = 2;

  // ===========================================================================
  // AR queue
  // ===========================================================================

  logic      ar_push_ready;
  logic      head_valid;
  logic      head_pop;
  ar_entry_t ar_entry;
  ar_entry_t head_entry;
  // lock, prot and the buffering hint do not change how a read is served
  // verilator lint_off UNUSEDSIGNAL
  axi_ax_t   head;
  // verilator lint_on UNUSEDSIGNAL
  logic      alloc;

  assign ar_ready_o   = ar_push_ready && init_done_i;
  assign ar_entry.own = own_read_i;
  assign ar_entry.ax  = ar_i;

  hwd_fifo #(
    .Depth (ArDepth),
    .T     (ar_entry_t)
  ) u_ar_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (ar_valid_i && ar_ready_o),
    .push_ready_o (ar_push_ready),
    .push_i       (ar_entry),
    .pop_valid_o  (head_valid),
    .pop_ready_i  (head_pop),
    .pop_o        (head_entry),
    .count_o      ()
  );

  // ownership applies only to allocating reads
  assign head  = head_entry.ax;
  assign alloc = head.cache[1] && (head.cache[3:2] != 2'b00);

  // ===========================================================================
  // Line walk
  // ===========================================================================

  logic                started_q;
  logic [AddrW-1:0]    addr_q;
  logic [BeatCntW-1:0] left_q;
  logic [AddrW-1:0]    addr;
  logic [BeatCntW-1:0] left;
  logic [BeatCntW-1:0] beats;
  line_off_t           wrap_mask;
  logic [AddrW-1:0]    next_addr;
  logic                last;
  logic                take;

  assign addr = started_q ? addr_q : head.addr;
  assign left = started_q ? left_q : BeatCntW'(head.len) + BeatCntW'(1);
  assign last = (beats == left);

  hwd_axi_step u_step (
    .addr_i      (addr),
    .left_i      (left),
    .size_i      (head.size),
    .burst_i     (head.burst),
    .wrap_len_i  (head.len[3:0]),
    .beats_o     (beats),
    .wrap_mask_o (wrap_mask),
    .next_addr_o (next_addr)
  );

  assign line_valid_o   = head_valid && rb_free_valid_i;
  assign line_bank_o    = addr_bank(addr[AddrW-1:LineOffW]);
  assign line_o.write   = 1'b0;
  assign line_o.alloc   = alloc;
  assign line_o.own     = alloc && head_entry.own;
  assign line_o.buf_idx = rb_free_idx_i;
  assign line_o.addr    = addr[AddrW-1:LineOffW];

  assign take     = line_valid_o;
  assign head_pop = take && last;

  assign rb_alloc_o          = take;
  assign rb_line_o.id        = head.id;
  assign rb_line_o.offset    = addr[LineOffW-1:0];
  assign rb_line_o.size      = head.size;
  assign rb_line_o.wrap_mask = wrap_mask;
  assign rb_line_o.beats     = AxiLenW'(beats - BeatCntW'(1));
  assign rb_line_o.last      = last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      addr_q    <= '0;
      left_q    <= '0;
    end else if (take) begin
      started_q <= !last;
      addr_q    <= next_addr;
      left_q    <= left - beats;
    end
  end

  `HWD_ASSERT(a_ar_size_legal, ar_valid_i && ar_ready_o |-> ar_i.size <= 3'd5, clk_i, rst_ni)
  `HWD_ASSERT(a_ar_burst_legal, ar_valid_i && ar_ready_o |-> ar_i.burst != 2'b11, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_ar_stable, ar_valid_i, ar_ready_o, ar_i, clk_i, rst_ni)
  `HWD_ASSERT(a_own_alloc, line_valid_o && line_o.own |-> line_o.alloc, clk_i, rst_ni)
  `HWD_ASSERT(a_split_beats, line_valid_o |-> (beats != '0) && (beats <= left), clk_i, rst_ni)

endmodule

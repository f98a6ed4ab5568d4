// =============================================================================
// hwd_axi_bank_q.sv : per-bank request queues, retry list and issue
// =============================================================================

module hwd_axi_bank_q
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,

  // new line requests
  input  logic      rd_valid_i,
  output logic      rd_ready_o,
  input  line_req_t rd_i,
  input  logic      wr_valid_i,
  output logic      wr_ready_o,
  input  line_req_t wr_i,

  // write buffer read port
  output logic      wb_rd_req_o,
  output buf_idx_t  wb_rd_idx_o,
  input  logic      wb_rd_gnt_i,
  input  line_t     wb_rd_data_i,
  input  line_be_t  wb_rd_be_i,

  // bank
  output logic      req_valid_o,
  input  logic      req_ready_i,
  output port_req_t req_o,
  input  logic      ack_valid_i,
  input  bank_ack_t ack_i,
  input  logic      retry_kick_i
);

  `include "hwd_assert.svh"

  // FIFO fill levels are left open where nothing uses them
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned SlotW   = $clog2(RetryDepth);
  localparam int unsigned CountW  = $clog2(RetryDepth + 1);
  localparam int unsigned QCountW = $clog2(BankQDepth + 1);
  localparam int unsigned QIdxW   = $clog2(BankQDepth);

  // ===========================================================================
  // New request queues
  // ===========================================================================

  logic      rdq_valid;
  logic      rdq_pop;
  logic      rdq_push;
  logic      rdq_push_ready;
  line_req_t rdq_head;
  logic      wrq_valid;
  logic      wrq_pop;
  logic      wrq_push;
  line_req_t wrq_head;

  logic [QCountW-1:0] rdq_count;
  logic [QCountW-1:0] wrq_count;

  hwd_fifo #(
    .Depth (BankQDepth),
    .T     (line_req_t)
  ) u_rd_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (rdq_push),
    .push_ready_o (rdq_push_ready),
    .push_i       (rd_i),
    .pop_valid_o  (rdq_valid),
    .pop_ready_i  (rdq_pop),
    .pop_o        (rdq_head),
    .count_o      (rdq_count)
  );

  hwd_fifo #(
    .Depth (BankQDepth),
    .T     (line_req_t)
  ) u_wr_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (wr_valid_i),
    .push_ready_o (wr_ready_o),
    .push_i       (wr_i),
    .pop_valid_o  (wrq_valid),
    .pop_ready_i  (wrq_pop),
    .pop_o        (wrq_head),
    .count_o      (wrq_count)
  );

  // ===========================================================================
  // State
  // ===========================================================================

  retry_entry_t [RetryDepth-1:0] retry_q;
  logic         [CountW-1:0]     retry_count_q;
  flight_t      [RetryDepth-1:0] flight_q;
  logic         [SlotW-1:0]      flight_rd_q;
  logic         [SlotW-1:0]      flight_wr_q;
  logic         [CountW-1:0]     flight_count_q;
  logic                          out_valid_q;
  logic                          out_fetch_q;
  logic                          out_retry_q;
  port_req_t                     out_q;
  logic                          prefer_write_q;

  flight_t   flight_head;
  logic      accept;
  logic      out_busy;
  logic      out_free;
  line_req_t out_line;

  assign flight_head = flight_q[flight_rd_q];
  assign accept      = out_valid_q && req_ready_i;
  assign out_busy    = out_valid_q || out_fetch_q;
  assign out_free    = !out_busy || accept;

  assign out_line.write   = out_q.write;
  assign out_line.alloc   = out_q.alloc;
  assign out_line.own     = out_q.own;
  assign out_line.buf_idx = out_q.buf_idx;
  assign out_line.addr    = out_q.addr;

  // ===========================================================================
  // Room for refusals
  // ===========================================================================

  // Every new request that may still be refused keeps a retry slot in
  // reserve, so an ack never finds the retry list full.
  logic [CountW-1:0] new_outstanding;

  always_comb begin
    new_outstanding = CountW'(out_busy && !out_retry_q);
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if ((CountW'(i) < flight_count_q) &&
          !flight_q[SlotW'(flight_rd_q + SlotW'(i))].from_retry) begin
        new_outstanding = new_outstanding + CountW'(1);
      end
    end
  end

  logic room;
  assign room = (retry_count_q + new_outstanding) < CountW'(RetryDepth);

  // ===========================================================================
  // Same-line checks
  // ===========================================================================

  // a line with a request at the bank or in the output register
  function automatic logic line_busy(line_addr_t addr, logic out_busy_now, line_addr_t out_addr,
                                     flight_t [RetryDepth-1:0] flight,
                                     logic [SlotW-1:0] rd_ptr, logic [CountW-1:0] count);
    logic busy;
    busy = out_busy_now && (out_addr == addr);
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if ((CountW'(i) < count) && (flight[SlotW'(rd_ptr + SlotW'(i))].req.addr == addr)) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  // ===========================================================================
  // Candidate
  // ===========================================================================

  logic             pend_any;
  logic [SlotW-1:0] pend_slot;
  line_req_t        retry_cand;
  logic             older_wait;

  always_comb begin
    pend_any  = 1'b0;
    pend_slot = '0;
    for (int i = RetryDepth - 1; i >= 0; i--) begin
      if ((CountW'(i) < retry_count_q) && (retry_q[i].state == RetryPend)) begin
        pend_any  = 1'b1;
        pend_slot = SlotW'(i);
      end
    end
  end

  assign retry_cand = retry_q[pend_slot].req;

  always_comb begin
    older_wait = 1'b0;
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if ((SlotW'(i) < pend_slot) && (retry_q[i].state == RetryWait) &&
          (retry_q[i].req.addr == retry_cand.addr)) begin
        older_wait = 1'b1;
      end
    end
  end

  logic      rd_cand_valid;
  line_req_t rd_cand;
  logic      pick_write;
  line_req_t new_cand;
  logic      new_valid;
  logic      wait_match;
  logic      rd_blocked;
  logic      wr_blocked;

  // The older of the two heads is never held, so one of them can go.
  assign rd_cand_valid = rdq_valid || rd_valid_i;
  assign rd_cand       = rdq_valid ? rdq_head : rd_i;
  assign pick_write    = wrq_valid &&
                         (!rd_cand_valid || rd_blocked || (prefer_write_q && !wr_blocked));
  assign new_cand      = pick_write ? wrq_head : rd_cand;
  assign new_valid     = rd_cand_valid || wrq_valid;

  always_comb begin
    wait_match = 1'b0;
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if ((CountW'(i) < retry_count_q) && (retry_q[i].state == RetryWait) &&
          (retry_q[i].req.addr == new_cand.addr)) begin
        wait_match = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read and write order
  // ===========================================================================

  // The two queues are picked alternately, so each entry counts the entries
  // of the other queue that entered before it, and a head is held while one
  // of those is to its line. A read that enters together with a write counts
  // as the older one, and a read taken straight from the split is younger
  // than every queued write.
  line_addr_t [BankQDepth-1:0]              rd_addr_q;
  logic       [BankQDepth-1:0][QCountW-1:0] rd_older_q;
  line_addr_t [BankQDepth-1:0]              wr_addr_q;
  logic       [BankQDepth-1:0][QCountW-1:0] wr_older_q;
  logic       [BankQDepth-1:0][QCountW-1:0] rd_older_d;
  logic       [BankQDepth-1:0][QCountW-1:0] wr_older_d;
  logic       [   QCountW-1:0]              rd_left;
  logic       [   QCountW-1:0]              wr_left;
  logic       [   QCountW-1:0]              rd_check;

  assign rd_left  = rdq_count - QCountW'(rdq_pop);
  assign wr_left  = wrq_count - QCountW'(wrq_pop);
  assign rd_check = rdq_valid ? rd_older_q[0] : wrq_count;

  always_comb begin
    rd_blocked = 1'b0;
    wr_blocked = 1'b0;
    for (int unsigned i = 0; i < BankQDepth; i++) begin
      if ((QCountW'(i) < rd_check) && (wr_addr_q[i] == rd_cand.addr)) begin
        rd_blocked = 1'b1;
      end
      if ((QCountW'(i) < wr_older_q[0]) && (rd_addr_q[i] == wrq_head.addr)) begin
        wr_blocked = 1'b1;
      end
    end
  end

  always_comb begin
    rd_older_d = rd_older_q;
    wr_older_d = wr_older_q;
    if (rdq_pop) begin
      rd_older_d = rd_older_q >> QCountW;
    end
    if (wrq_pop) begin
      wr_older_d = wr_older_q >> QCountW;
    end
    for (int unsigned i = 0; i < BankQDepth; i++) begin
      if (wrq_pop && (rd_older_d[i] != '0)) begin
        rd_older_d[i] = rd_older_d[i] - QCountW'(1);
      end
      if (rdq_pop && (wr_older_d[i] != '0)) begin
        wr_older_d[i] = wr_older_d[i] - QCountW'(1);
      end
    end
    if (rdq_push) begin
      rd_older_d[rd_left[QIdxW-1:0]] = wr_left;
    end
    if (wrq_push) begin
      wr_older_d[wr_left[QIdxW-1:0]] = rd_left + QCountW'(rdq_push);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_older_q <= '0;
      wr_older_q <= '0;
    end else begin
      rd_older_q <= rd_older_d;
      wr_older_q <= wr_older_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rdq_pop) begin
      for (int unsigned i = 0; i < BankQDepth - 1; i++) begin
        rd_addr_q[i] <= rd_addr_q[i+1];
      end
    end
    if (wrq_pop) begin
      for (int unsigned i = 0; i < BankQDepth - 1; i++) begin
        wr_addr_q[i] <= wr_addr_q[i+1];
      end
    end
    if (rdq_push) begin
      rd_addr_q[rd_left[QIdxW-1:0]] <= rd_i.addr;
    end
    if (wrq_push) begin
      wr_addr_q[wr_left[QIdxW-1:0]] <= wr_i.addr;
    end
  end

  // ===========================================================================
  // Issue decision
  // ===========================================================================

  line_req_t cand;
  logic      cand_busy;
  logic      load;
  logic      load_retry;
  logic      demote;
  logic      divert;
  logic      new_taken;

  assign cand      = pend_any ? retry_cand : new_cand;
  assign cand_busy = line_busy(cand.addr, out_busy, out_q.addr, flight_q, flight_rd_q,
                               flight_count_q);

  always_comb begin
    wb_rd_req_o = 1'b0;
    load        = 1'b0;
    load_retry  = 1'b0;
    demote      = 1'b0;
    divert      = 1'b0;
    if (pend_any) begin
      if (older_wait) begin
        demote = 1'b1;
      end else if (!cand_busy && out_free) begin
        wb_rd_req_o = cand.write;
        load        = !cand.write || wb_rd_gnt_i;
        load_retry  = load;
      end
    end else if (new_valid && room) begin
      if (wait_match) begin
        divert = 1'b1;
      end else if (!cand_busy && out_free) begin
        wb_rd_req_o = cand.write;
        load        = !cand.write || wb_rd_gnt_i;
      end
    end
  end

  assign wb_rd_idx_o = cand.buf_idx;
  assign new_taken   = !pend_any && (divert || load);
  assign wrq_pop     = new_taken && pick_write;
  assign rdq_pop     = new_taken && !pick_write && rdq_valid;
  // a read taken straight from the split needs an empty queue, so room in
  // the queue is the whole ready and the bank grant stays off this path
  assign wrq_push    = wr_valid_i && wr_ready_o;
  assign rdq_push    = rd_valid_i && !(new_taken && !pick_write && !rdq_valid) && rdq_push_ready;
  assign rd_ready_o  = rdq_push_ready;

  // ===========================================================================
  // Output register
  // ===========================================================================

  assign req_valid_o = out_valid_q;
  assign req_o       = out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_fetch_q    <= 1'b0;
      out_retry_q    <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= !cand.write;
        out_fetch_q <= cand.write;
        out_retry_q <= load_retry;
      end else if (out_fetch_q) begin
        out_valid_q <= 1'b1;
        out_fetch_q <= 1'b0;
      end else if (accept) begin
        out_valid_q <= 1'b0;
      end
      if (wrq_valid && rd_cand_valid) begin
        prefer_write_q <= !prefer_write_q;
      end
    end
  end

  // payload, write data one cycle after the load
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q.write   <= cand.write;
      out_q.alloc   <= cand.alloc;
      out_q.own     <= cand.own;
      out_q.full    <= 1'b0;
      out_q.buf_idx <= cand.buf_idx;
      out_q.addr    <= cand.addr;
      out_q.be      <= '0;
      out_q.data    <= '0;
    end else if (out_fetch_q) begin
      out_q.full <= &wb_rd_be_i;
      out_q.be   <= wb_rd_be_i;
      out_q.data <= wb_rd_data_i;
    end
  end

  // ===========================================================================
  // Requests at the bank
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      flight_rd_q    <= '0;
      flight_wr_q    <= '0;
      flight_count_q <= '0;
    end else begin
      if (retry_kick_i) begin
        for (int unsigned i = 0; i < RetryDepth; i++) begin
          flight_q[i].kicked <= 1'b1;
        end
      end
      if (accept) begin
        flight_q[flight_wr_q].req        <= out_line;
        flight_q[flight_wr_q].from_retry <= out_retry_q;
        flight_q[flight_wr_q].kicked     <= retry_kick_i;
        flight_wr_q                      <= flight_wr_q + SlotW'(1);
      end
      if (ack_valid_i) begin
        flight_rd_q <= flight_rd_q + SlotW'(1);
      end
      flight_count_q <= flight_count_q + CountW'(accept) - CountW'(ack_valid_i);
    end
  end

  // ===========================================================================
  // Retry list
  // ===========================================================================

  // Slots stay in age order. A retried request keeps its slot while at the
  // bank, so a same-line request behind it can never overtake it.
  logic                          ack_refused;
  logic                          ack_from_retry;
  logic                          ack_slot_found;
  logic         [SlotW-1:0]      ack_slot;
  retry_state_e                  back_state;
  retry_entry_t [RetryDepth-1:0] staged;
  retry_entry_t [RetryDepth-1:0] retry_d;
  logic         [CountW-1:0]     retry_count_d;
  logic                          remove;

  assign ack_refused    = ack_valid_i && ack_i.refused;
  assign ack_from_retry = flight_head.from_retry;
  assign back_state     = flight_head.kicked ? RetryPend : RetryWait;
  assign remove         = ack_valid_i && !ack_i.refused && ack_from_retry;

  always_comb begin
    ack_slot_found = 1'b0;
    ack_slot       = '0;
    for (int unsigned i = 0; i < RetryDepth; i++) begin
      if ((CountW'(i) < retry_count_q) && (retry_q[i].state == RetryFly) &&
          (retry_q[i].req.write == ack_i.write) && (retry_q[i].req.buf_idx == ack_i.buf_idx)) begin
        ack_slot_found = 1'b1;
        ack_slot       = SlotW'(i);
      end
    end
  end

  always_comb begin
    // state changes in place
    staged = retry_q;
    if (ack_refused && ack_from_retry) begin
      staged[ack_slot].state = back_state;
    end
    if (load_retry) begin
      staged[pend_slot].state = RetryFly;
    end
    if (demote) begin
      staged[pend_slot].state = RetryWait;
    end

    // drop a slot that was served
    retry_d       = staged;
    retry_count_d = retry_count_q;
    if (remove) begin
      for (int unsigned i = 0; i < RetryDepth - 1; i++) begin
        if (SlotW'(i) >= ack_slot) begin
          retry_d[i] = staged[i+1];
        end
      end
      retry_count_d = retry_count_d - CountW'(1);
    end

    // append, refused request first
    if (ack_refused && !ack_from_retry) begin
      retry_d[SlotW'(retry_count_d)].req   = flight_head.req;
      retry_d[SlotW'(retry_count_d)].state = back_state;
      retry_count_d                        = retry_count_d + CountW'(1);
    end
    if (divert) begin
      retry_d[SlotW'(retry_count_d)].req   = new_cand;
      retry_d[SlotW'(retry_count_d)].state = RetryWait;
      retry_count_d                        = retry_count_d + CountW'(1);
    end

    // a kick wakes every waiting slot
    if (retry_kick_i) begin
      for (int unsigned i = 0; i < RetryDepth; i++) begin
        if (retry_d[i].state == RetryWait) begin
          retry_d[i].state = RetryPend;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q       <= '0;
      retry_count_q <= '0;
    end else begin
      retry_q       <= retry_d;
      retry_count_q <= retry_count_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT_STABLE(a_req_stable, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)
  `HWD_ASSERT(a_ack_expected, ack_valid_i |-> flight_count_q != '0, clk_i, rst_ni)
  `HWD_ASSERT(a_ack_in_order,
              ack_valid_i |-> (ack_i.write == flight_head.req.write) &&
                              (ack_i.buf_idx == flight_head.req.buf_idx),
              clk_i, rst_ni)
  `HWD_ASSERT(a_ack_retry_slot, ack_valid_i && ack_from_retry |-> ack_slot_found, clk_i, rst_ni)
  `HWD_ASSERT(a_flight_bound, flight_count_q <= CountW'(RetryDepth), clk_i, rst_ni)
  `HWD_ASSERT(a_retry_bound, retry_count_q <= CountW'(RetryDepth), clk_i, rst_ni)
  `HWD_ASSERT(a_retry_no_overflow,
              (32'(retry_count_q) + 32'(ack_refused && !ack_from_retry) + 32'(divert)) <=
              RetryDepth, clk_i, rst_ni)
  `HWD_ASSERT(a_flight_no_overflow,
              accept |-> (flight_count_q < CountW'(RetryDepth)) || ack_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_load_when_free, load |-> out_free, clk_i, rst_ni)
  `HWD_ASSERT(a_rd_push_ready, rdq_push |-> rdq_push_ready, clk_i, rst_ni)
  `HWD_ASSERT(a_order_rd_head, rdq_valid |-> (rd_addr_q[0] == rdq_head.addr) &&
              (rd_older_q[0] <= wrq_count), clk_i, rst_ni)
  `HWD_ASSERT(a_order_wr_head, wrq_valid |-> (wr_addr_q[0] == wrq_head.addr) &&
              (wr_older_q[0] <= rdq_count), clk_i, rst_ni)
  `HWD_ASSERT(a_order_pick_free, new_valid |-> !(pick_write ? wr_blocked : rd_blocked),
              clk_i, rst_ni)
  `HWD_COVER(c_order_rd_held, wrq_valid && rd_cand_valid && rd_blocked, clk_i, rst_ni)
  `HWD_COVER(c_order_wr_held, wrq_valid && rd_cand_valid && wr_blocked, clk_i, rst_ni)

endmodule

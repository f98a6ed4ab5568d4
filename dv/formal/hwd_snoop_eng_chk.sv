// =============================================================================
// hwd_snoop_eng_chk.sv : snoop engine answers each snoop once, in time
// =============================================================================

module hwd_snoop_eng_chk
  import hwd_pkg::*;
#(
  parameter  int unsigned AddrBits = 3,
  parameter  bit          Bound    = 1'b0,
  localparam int unsigned CountW   = SnpSlotW + 2,
  localparam int unsigned WaitW    = $clog2(NumSnpSlots + 3)
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               req_valid_i,
  input h2d_req_op_e                        req_opcode_i,
  input logic        [AddrBits-1:0]         req_addr_i,
  input logic                               req_watch_i,
  input logic        [NumBanks-1:0]         op_ready_i,
  input logic        [NumBanks-1:0]         op_park_i,
  input logic        [NumBanks-1:0]         result_valid_i,
  input snp_slot_t   [NumBanks-1:0]         result_slot_i,
  input logic        [NumBanks-1:0]         result_park_i,
  input d2h_rsp_op_e [NumBanks-1:0]         result_rsp_i,
  input logic        [NumBanks-1:0]         result_from_victim_i,
  input logic        [NumBanks-1:0]         line_valid_i,
  input sdb_idx_t    [NumBanks-1:0]         line_idx_i,
  input logic                               vb_line_valid_i,
  input logic                               rsp_ready_i,
  input logic                               data_ready_i
);

  // slot states of the engine
  localparam logic [3:0] SlotFree     = 4'd0;
  localparam logic [3:0] SlotQueued   = 4'd1;
  localparam logic [3:0] SlotOffered  = 4'd2;
  localparam logic [3:0] SlotInPipe   = 4'd3;
  localparam logic [3:0] SlotParked   = 4'd4;
  localparam logic [3:0] SlotRespond  = 4'd5;
  localparam logic [3:0] SlotRspOut   = 4'd6;
  localparam logic [3:0] SlotDataWait = 4'd7;
  localparam logic [3:0] SlotDataOut  = 4'd8;

  // The watched snoop carries UQID 1 and every other snoop UQID 0. The
  // engine only echoes the UQID, so this narrowing loses no behaviour.
  localparam uqid_t WatchedUqid = uqid_t'(1);

  h2d_req_t                   req;
  logic                       req_ready;
  logic                       slot_free;
  snp_result_t [NumBanks-1:0] result;
  data_out_t   [NumBanks-1:0] line;
  vb_line_t                   vb_line;
  logic        [NumBanks-1:0] op_valid;
  snp_op_t     [NumBanks-1:0] op;
  logic                       rsp_valid;
  d2h_rsp_t                   rsp;
  logic                       data_valid;
  d2h_data_t                  data;

  assign req = '{opcode: req_opcode_i,
                 uqid:   req_watch_i ? WatchedUqid : uqid_t'(0),
                 addr:   line_addr_t'(req_addr_i)};

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      result[b] = '{slot:        result_slot_i[b],
                    park:        result_park_i[b],
                    trk:         '0,
                    rsp:         result_rsp_i[b],
                    data:        result_rsp_i[b] inside {RspSFwdM, RspIFwdM, RspVFwdV},
                    from_victim: result_from_victim_i[b],
                    vic_idx:     '0};
      line[b]   = '{dst:     DstSnoop,
                    port:    '0,
                    buf_idx: '0,
                    sdb_idx: line_idx_i[b],
                    vic_idx: '0,
                    data:    '0};
    end
  end

  // Data payloads are constant, because no property reads them.
  assign vb_line = '{valid: vb_line_valid_i, data: '0};

  hwd_snoop_eng u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .h2d_req_valid_i  (req_valid_i),
    .h2d_req_ready_o  (req_ready),
    .h2d_req_i        (req),
    .slot_free_o      (slot_free),
    .op_valid_o       (op_valid),
    .op_ready_i       (op_ready_i),
    .op_o             (op),
    .op_park_i        (op_park_i),
    .backlog_o        (),
    .result_valid_i   (result_valid_i),
    .result_i         (result),
    .retire_valid_i   ('0),
    .retire_idx_i     ('0),
    .line_valid_i     (line_valid_i),
    .line_i           (line),
    .vb_rd_idx_o      (),
    .vb_rd_line_i     (vb_line),
    .d2h_rsp_valid_o  (rsp_valid),
    .d2h_rsp_ready_i  (rsp_ready_i),
    .d2h_rsp_o        (rsp),
    .d2h_data_valid_o (data_valid),
    .d2h_data_ready_i (data_ready_i),
    .d2h_data_o       (data),
    .live_count_o     (),
    .err_o            ()
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // H2D Request FIFO
  // ===========================================================================

  logic     req_wait_q;
  h2d_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= 1'b0;
    end else begin
      req_wait_q <= req_valid_i && !req_ready;
    end
  end

  always_ff @(posedge clk_i) req_q <= req;

  always_comb begin
    if (rst_ni && req_wait_q) begin
      assume (req_valid_i);
      assume (req == req_q);
    end
  end

  // ===========================================================================
  // Bank pipelines
  // ===========================================================================

  // A result names a slot with its op past the bank, or answers a parked
  // slot from its tracker's completion. Lines come only for slots that wait
  // on forwarded cache data and whose buffer line is still empty.
  logic [3:0] result_state [NumBanks];
  logic [3:0] line_state   [NumBanks];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      result_state[b] = u_dut.state_q[result_slot_i[b]];
      line_state[b]   = u_dut.state_q[line_idx_i[b]];
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        assume (!result_valid_i[b] ||
                (((result_state[b] == SlotInPipe) ||
                  ((result_state[b] == SlotParked) && !result_park_i[b])) &&
                 (addr_bank(u_dut.addr_q[result_slot_i[b]]) == bank_t'(b))));
        assume (!line_valid_i[b] ||
                (u_dut.need_data_q[line_idx_i[b]] && !u_dut.from_victim_q[line_idx_i[b]] &&
                 !u_dut.sdb_full[line_idx_i[b]] &&
                 ((line_state[b] == SlotRespond) || (line_state[b] == SlotRspOut) ||
                  (line_state[b] == SlotDataWait)) &&
                 (addr_bank(u_dut.addr_q[line_idx_i[b]]) == bank_t'(b))));
      end
    end
  end

  // ===========================================================================
  // Watched snoop
  // ===========================================================================

  logic                    accept;
  logic                    rsp_take;
  logic                    armed_q;
  logic                    pending_q;
  snp_slot_t               slot_q;
  logic       [CountW-1:0] unanswered_q;
  logic       [CountW-1:0] held_q;

  assign accept   = req_valid_i && req_ready;
  assign rsp_take = rsp_valid && rsp_ready_i;

  always_comb if (rst_ni) assume (!req_watch_i || armed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b1;
      pending_q <= 1'b0;
      slot_q    <= '0;
    end else begin
      if (accept && req_watch_i) begin
        armed_q   <= 1'b0;
        pending_q <= 1'b1;
        slot_q    <= u_dut.accept_slot;
      end else if (rsp_take && (rsp.uqid == WatchedUqid)) begin
        pending_q <= 1'b0;
      end
    end
  end

  // snoops accepted and not yet answered, and not yet given back as credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
      held_q       <= '0;
    end else begin
      unanswered_q <= unanswered_q + CountW'(accept) - CountW'(rsp_take);
      held_q       <= held_q + CountW'(accept) - CountW'(slot_free);
    end
  end

  // ===========================================================================
  // Slot counts
  // ===========================================================================

  // Slots still owing a response, and slots not yet given back as credit,
  // counted from the slot registers. They tie the counts above to the slots
  // so that the properties below are inductive.
  logic [3:0]        watched_state;
  logic [CountW-1:0] owing;
  logic [CountW-1:0] occupied;
  logic              watched_only;
  logic              outputs_match;

  assign watched_state = u_dut.state_q[slot_q];

  always_comb begin
    owing         = '0;
    occupied      = CountW'(u_dut.free_pend_q) + CountW'(slot_free);
    watched_only  = 1'b1;
    outputs_match = 1'b1;
    for (int s = 0; s < NumSnpSlots; s++) begin
      if ((u_dut.state_q[s] >= SlotQueued) && (u_dut.state_q[s] <= SlotRspOut)) begin
        owing = owing + 1'b1;
        if ((u_dut.uqid_q[s] == WatchedUqid) && !(pending_q && (slot_q == snp_slot_t'(s)))) begin
          watched_only = 1'b0;
        end
      end
      if (u_dut.state_q[s] != SlotFree) begin
        occupied = occupied + 1'b1;
      end
      if ((u_dut.state_q[s] > SlotDataOut) ||
          ((u_dut.state_q[s] == SlotRspOut) !=
           (rsp_valid && (u_dut.rsp_slot_q == snp_slot_t'(s)))) ||
          ((u_dut.state_q[s] == SlotDataOut) !=
           (data_valid && (u_dut.data_slot_q == snp_slot_t'(s))))) begin
        outputs_match = 1'b0;
      end
    end
  end

  // live slots are ordered one way and without a cycle, and every offered
  // op names its own slot
  logic ages_ordered;
  logic ops_match;

  always_comb begin
    ages_ordered = 1'b1;
    ops_match    = 1'b1;
    for (int i = 0; i < NumSnpSlots; i++) begin
      if (u_dut.u_age.older_q[i][i]) begin
        ages_ordered = 1'b0;
      end
      for (int j = 0; j < NumSnpSlots; j++) begin
        if ((i != j) && (u_dut.state_q[i] != SlotFree) && (u_dut.state_q[j] != SlotFree) &&
            (u_dut.u_age.older_q[i][j] == u_dut.u_age.older_q[j][i])) begin
          ages_ordered = 1'b0;
        end
        for (int k = 0; k < NumSnpSlots; k++) begin
          if ((u_dut.state_q[k] != SlotFree) && u_dut.u_age.older_q[i][j] &&
              u_dut.u_age.older_q[j][k] && !u_dut.u_age.older_q[i][k]) begin
            ages_ordered = 1'b0;
          end
        end
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (op_valid[b] && ((u_dut.state_q[op[b].slot] != SlotOffered) ||
                          (addr_bank(u_dut.addr_q[op[b].slot]) != bank_t'(b)))) begin
        ops_match = 1'b0;
      end
    end
    for (int s = 0; s < NumSnpSlots; s++) begin
      if ((u_dut.state_q[s] == SlotOffered) &&
          !(op_valid[addr_bank(u_dut.addr_q[s])] &&
            (op[addr_bank(u_dut.addr_q[s])].slot == snp_slot_t'(s)))) begin
        ops_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (ages_ordered);
      assert (ops_match);
      assert (unanswered_q == owing);
      assert (held_q == occupied);
      assert (watched_only);
      assert (!(armed_q && pending_q));
      assert (outputs_match);
      assert (!rsp_valid || (rsp.uqid == u_dut.uqid_q[u_dut.rsp_slot_q]));
    end
  end

  // ===========================================================================
  // Response time
  // ===========================================================================

  // D2H Response credits are available in every cycle. wait_q counts the
  // cycles from the watched snoop's result, which for a parked snoop is the
  // completion of its tracker, and older_owing counts the slots that may
  // still be answered ahead of it.
  logic [WaitW-1:0]  wait_q;
  logic [CountW-1:0] older_owing;

  always_comb if (Bound) assume (rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!pending_q || (accept && req_watch_i)) begin
      wait_q <= '0;
    end else if (u_dut.result_done[slot_q]) begin
      wait_q <= WaitW'(1);
    end else if ((wait_q != '0) && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    older_owing = '0;
    for (int s = 0; s < NumSnpSlots; s++) begin
      if (u_dut.u_age.older_q[slot_q][s] && (u_dut.state_q[s] >= SlotQueued) &&
          (u_dut.state_q[s] <= SlotRespond)) begin
        older_owing = older_owing + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && Bound && pending_q) begin
      // Each cycle in which the watched response is not loaded loads an older
      // one, so the wait and the older slots still owed a response add up to
      // at most the number of slots.
      assert (((watched_state == SlotRespond) || (watched_state == SlotRspOut)) ==
              (wait_q != '0));
      assert ((watched_state != SlotRespond) ||
              ((CountW + 1)'(wait_q) + (CountW + 1)'(older_owing) <= (CountW + 1)'(NumSnpSlots)));

      // response sent at most NumSnpSlots + 1 cycles after the result
      assert (wait_q <= WaitW'(NumSnpSlots + 1));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // no response without an accepted snoop, and none twice
      assert (!rsp_take || (unanswered_q != '0));
      assert (!(rsp_take && (rsp.uqid == WatchedUqid)) || pending_q);

      // The watched snoop keeps its slot until its response is sent.
      assert (!pending_q || ((watched_state >= SlotQueued) && (watched_state <= SlotRspOut) &&
                             (u_dut.uqid_q[slot_q] == WatchedUqid)));

      // a slot is given back only after its snoop was answered
      assert (unanswered_q <= held_q);
      assert (held_q <= CountW'(NumSnpSlots));
    end
  end

endmodule

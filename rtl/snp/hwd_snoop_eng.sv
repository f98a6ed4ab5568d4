// =============================================================================
// hwd_snoop_eng.sv : snoop slots, bank queues and responses
// =============================================================================

module hwd_snoop_eng
  import hwd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // H2D Request
  input  logic                           h2d_req_valid_i,
  output logic                           h2d_req_ready_o,
  input  h2d_req_t                       h2d_req_i,
  output logic                           slot_free_o,

  // bank pipelines
  output logic        [NumBanks-1:0]     op_valid_o,
  input  logic        [NumBanks-1:0]     op_ready_i,
  output snp_op_t     [NumBanks-1:0]     op_o,
  input  logic        [NumBanks-1:0]     op_park_i,
  output logic        [NumBanks-1:0]     backlog_o,
  input  logic        [NumBanks-1:0]     result_valid_i,
  input  snp_result_t [NumBanks-1:0]     result_i,
  input  logic        [NumBanks-1:0]     retire_valid_i,
  input  trk_idx_t    [NumBanks-1:0]     retire_idx_i,

  // snoop data from the data arrays and the victim buffer
  input  logic        [NumBanks-1:0]     line_valid_i,
  input  data_out_t   [NumBanks-1:0]     line_i,
  output vic_idx_t                       vb_rd_idx_o,
  input  vb_line_t                       vb_rd_line_i,

  // D2H Response and Data
  output logic                           d2h_rsp_valid_o,
  input  logic                           d2h_rsp_ready_i,
  output d2h_rsp_t                       d2h_rsp_o,
  output logic                           d2h_data_valid_o,
  input  logic                           d2h_data_ready_i,
  output d2h_data_t                      d2h_data_o,

  // status and errors
  output logic        [SnpSlotW:0]       live_count_o,
  output err_evt_t                       err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned CountW = SnpSlotW + 1;

  // queued per bank, response, data, victim copy
  localparam int unsigned SelQueued = 0;
  localparam int unsigned SelRsp    = NumBanks;
  localparam int unsigned SelData   = SelRsp + 1;
  localparam int unsigned SelVbCopy = SelData + 1;
  localparam int unsigned NumSel    = SelVbCopy + 1;

  typedef enum logic [3:0] {
    SlotFree     = 4'd0,
    SlotQueued   = 4'd1,
    SlotOffered  = 4'd2,
    SlotInPipe   = 4'd3,
    SlotParked   = 4'd4,
    SlotRespond  = 4'd5,
    SlotRspOut   = 4'd6,
    SlotDataWait = 4'd7,
    SlotDataOut  = 4'd8
  } slot_state_e;

  typedef logic [NumSnpSlots-1:0] slot_vec_t;

  function automatic snp_slot_t encode(slot_vec_t vec);
    snp_slot_t idx;
    idx = '0;
    for (int i = 0; i < NumSnpSlots; i++) begin
      if (vec[i]) begin
        idx = idx | snp_slot_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic snp_slot_t first_set(slot_vec_t vec);
    snp_slot_t idx;
    idx = '0;
    for (int i = NumSnpSlots - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = snp_slot_t'(i);
      end
    end
    return idx;
  endfunction

  // ===========================================================================
  // Slot registers
  // ===========================================================================

  slot_state_e state_q      [NumSnpSlots];
  slot_state_e state_d      [NumSnpSlots];
  slot_vec_t   dup_wait_q;
  snp_slot_t   dup_pred_q   [NumSnpSlots];
  h2d_req_op_e opcode_q     [NumSnpSlots];
  uqid_t       uqid_q       [NumSnpSlots];
  line_addr_t  addr_q       [NumSnpSlots];
  d2h_rsp_op_e rsp_q        [NumSnpSlots];
  slot_vec_t   need_data_q;
  slot_vec_t   from_victim_q;
  slot_vec_t   vb_copy_q;
  vic_idx_t    vic_q        [NumSnpSlots];

  slot_vec_t   live;
  slot_vec_t   free_vec;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      live[s]     = (state_q[s] != SlotFree);
      free_vec[s] = (state_q[s] == SlotFree);
    end
  end

  // ===========================================================================
  // Arrival
  // ===========================================================================

  logic      accept;
  snp_slot_t accept_slot;
  slot_vec_t addr_match;
  slot_vec_t dup_youngest;
  logic      dup;

  assign h2d_req_ready_o = |free_vec;
  assign accept          = h2d_req_valid_i && h2d_req_ready_o;
  assign accept_slot     = first_set(free_vec);

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      addr_match[s] = live[s] && (addr_q[s] == h2d_req_i.addr);
    end
  end

  assign dup = |addr_match;

  // ===========================================================================
  // Age order
  // ===========================================================================

  logic [NumSel-1:0][NumSnpSlots-1:0] cand;
  logic [NumSel-1:0][NumSnpSlots-1:0] oldest;

  hwd_snoop_age #(
    .Entries (NumSnpSlots),
    .NumSel  (NumSel)
  ) u_age (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (accept),
    .alloc_idx_i   (accept_slot),
    .live_i        (live),
    .cand_i        (cand),
    .oldest_o      (oldest),
    .young_cand_i  (addr_match),
    .youngest_o    (dup_youngest)
  );

  // ===========================================================================
  // Bank presentation
  // ===========================================================================

  // A snoop that repeats the line of a live snoop waits until that snoop has
  // finished, so the two are answered in arrival order. Every slot owns its
  // buffer line, so a presented snoop names its slot as the line.
  slot_vec_t                dup_clear;
  logic      [NumBanks-1:0] op_valid_q;
  snp_op_t   [NumBanks-1:0] op_q;
  logic      [NumBanks-1:0] op_take;
  logic      [NumBanks-1:0] has_cand;
  snp_slot_t [NumBanks-1:0] pick_slot;
  logic      [NumBanks-1:0] op_load;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      dup_clear[s] = (state_q[dup_pred_q[s]] == SlotFree);
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        cand[SelQueued+b][s] = (state_q[s] == SlotQueued) && !dup_wait_q[s] &&
                               (addr_bank(addr_q[s]) == bank_t'(b));
      end
      has_cand[b]  = |oldest[SelQueued+b];
      pick_slot[b] = encode(oldest[SelQueued+b]);
      op_take[b]   = op_valid_q[b] && op_ready_i[b];
      op_load[b]   = has_cand[b] && (!op_valid_q[b] || op_ready_i[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (op_load[b]) begin
          op_valid_q[b] <= 1'b1;
        end else if (op_ready_i[b]) begin
          op_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (op_load[b]) begin
        op_q[b].slot    <= pick_slot[b];
        op_q[b].opcode  <= opcode_q[pick_slot[b]];
        op_q[b].addr    <= addr_q[pick_slot[b]];
        op_q[b].sdb_idx <= sdb_idx_t'(pick_slot[b]);
      end
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  // ===========================================================================
  // Pipeline results
  // ===========================================================================

  // A result for an in-flight slot is its decision at T2, and a result with
  // no park for a parked slot is the answer of its tracker's completion.
  slot_vec_t                               result_park;
  slot_vec_t                               result_done;
  logic      [NumSnpSlots-1:0][BankW-1:0] result_bank;

  always_comb begin
    result_park = '0;
    result_done = '0;
    result_bank = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (result_valid_i[b]) begin
        result_bank[result_i[b].slot] = BankW'(b);
        if (result_i[b].park) begin
          result_park[result_i[b].slot] = 1'b1;
        end else begin
          result_done[result_i[b].slot] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Snoop data buffer
  // ===========================================================================

  logic      vb_copy_valid;
  snp_slot_t vb_copy_slot;
  slot_vec_t sdb_clear;
  slot_vec_t sdb_full;
  sdb_idx_t  sdb_rd_idx;
  line_t     sdb_rd_data;

  hwd_snoop_dbuf u_dbuf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .line_valid_i (line_valid_i),
    .line_i       (line_i),
    .copy_valid_i (vb_copy_valid),
    .copy_idx_i   (sdb_idx_t'(vb_copy_slot)),
    .copy_data_i  (vb_rd_line_i.data),
    .clear_i      (sdb_clear),
    .full_o       (sdb_full),
    .rd_idx_i     (sdb_rd_idx),
    .rd_data_o    (sdb_rd_data)
  );

  // ===========================================================================
  // Victim entry copy
  // ===========================================================================

  // The entry is read in the cycle after T2 and its line is copied into the
  // slot's own line, so a later release and reuse of the entry cannot change
  // the data. An entry whose line has not landed yet is read again in the
  // next cycle, and it cannot be released before its line was pulled.
  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      cand[SelVbCopy][s] = vb_copy_q[s];
    end
  end

  assign vb_copy_slot  = encode(oldest[SelVbCopy]);
  assign vb_rd_idx_o   = vic_q[vb_copy_slot];
  assign vb_copy_valid = (|oldest[SelVbCopy]) && vb_rd_line_i.valid;

  // ===========================================================================
  // D2H Response
  // ===========================================================================

  logic      rsp_valid_q;
  snp_slot_t rsp_slot_q;
  d2h_rsp_t  rsp_out_q;
  logic      rsp_load;
  snp_slot_t rsp_pick;
  logic      rsp_take;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      cand[SelRsp][s] = (state_q[s] == SlotRespond);
    end
  end

  assign rsp_pick = encode(oldest[SelRsp]);
  assign rsp_load = (|oldest[SelRsp]) && (!rsp_valid_q || d2h_rsp_ready_i);
  assign rsp_take = rsp_valid_q && d2h_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_slot_q  <= '0;
    end else begin
      if (rsp_load) begin
        rsp_valid_q <= 1'b1;
        rsp_slot_q  <= rsp_pick;
      end else if (d2h_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_out_q.opcode <= rsp_q[rsp_pick];
      rsp_out_q.uqid   <= uqid_q[rsp_pick];
    end
  end

  assign d2h_rsp_valid_o = rsp_valid_q;
  assign d2h_rsp_o       = rsp_out_q;

  // ===========================================================================
  // D2H Data
  // ===========================================================================

  logic      data_valid_q;
  snp_slot_t data_slot_q;
  d2h_data_t data_out_q;
  logic      data_load;
  snp_slot_t data_pick;
  logic      data_take;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      cand[SelData][s] = (state_q[s] == SlotDataWait) && sdb_full[s];
    end
  end

  assign data_pick  = encode(oldest[SelData]);
  assign data_load  = (|oldest[SelData]) && (!data_valid_q || d2h_data_ready_i);
  assign data_take  = data_valid_q && d2h_data_ready_i;
  assign sdb_rd_idx = sdb_idx_t'(data_pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_slot_q  <= '0;
    end else begin
      if (data_load) begin
        data_valid_q <= 1'b1;
        data_slot_q  <= data_pick;
      end else if (d2h_data_ready_i) begin
        data_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_load) begin
      data_out_q.uqid <= uqid_q[data_pick];
      data_out_q.be   <= '1;
      data_out_q.data <= sdb_rd_data;
    end
  end

  // a line is empty again once it is in the output register
  always_comb begin
    sdb_clear = '0;
    if (data_load) begin
      sdb_clear[data_pick] = 1'b1;
    end
  end

  assign d2h_data_valid_o = data_valid_q;
  assign d2h_data_o       = data_out_q;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_vec_t  offer_hit;
  slot_vec_t  take_hit;
  slot_vec_t  park_hit;
  logic [1:0] free_events;

  always_comb begin
    offer_hit = '0;
    take_hit  = '0;
    park_hit  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (op_load[b]) begin
        offer_hit[pick_slot[b]] = 1'b1;
      end
      if (op_take[b]) begin
        take_hit[op_q[b].slot] = 1'b1;
        park_hit[op_q[b].slot] = op_park_i[b];
      end
    end
  end

  always_comb begin
    free_events = '0;
    for (int s = 0; s < NumSnpSlots; s++) begin
      state_d[s] = state_q[s];
      unique case (state_q[s])
        SlotFree: begin
          if (accept && (accept_slot == snp_slot_t'(s))) begin
            state_d[s] = SlotQueued;
          end
        end
        SlotQueued: begin
          if (offer_hit[s]) begin
            state_d[s] = SlotOffered;
          end
        end
        SlotOffered: begin
          if (park_hit[s]) begin
            state_d[s] = SlotParked;
          end else if (take_hit[s]) begin
            state_d[s] = SlotInPipe;
          end
        end
        SlotInPipe: begin
          if (result_park[s]) begin
            state_d[s] = SlotParked;
          end else if (result_done[s]) begin
            state_d[s] = SlotRespond;
          end
        end
        SlotParked: begin
          if (result_done[s]) begin
            state_d[s] = SlotRespond;
          end
        end
        SlotRespond: begin
          if (rsp_load && (rsp_pick == snp_slot_t'(s))) begin
            state_d[s] = SlotRspOut;
          end
        end
        SlotRspOut: begin
          if (rsp_take && (rsp_slot_q == snp_slot_t'(s))) begin
            if (need_data_q[s]) begin
              state_d[s] = SlotDataWait;
            end else begin
              state_d[s]  = SlotFree;
              free_events = free_events + 1'b1;
            end
          end
        end
        SlotDataWait: begin
          if (data_load && (data_pick == snp_slot_t'(s))) begin
            state_d[s] = SlotDataOut;
          end
        end
        SlotDataOut: begin
          if (data_take && (data_slot_q == snp_slot_t'(s))) begin
            state_d[s]  = SlotFree;
            free_events = free_events + 1'b1;
          end
        end
        default: begin
          state_d[s] = SlotFree;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        state_q[s]    <= SlotFree;
        dup_pred_q[s] <= '0;
      end
      dup_wait_q    <= '0;
      need_data_q   <= '0;
      from_victim_q <= '0;
      vb_copy_q     <= '0;
    end else begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        state_q[s] <= state_d[s];
        if (accept && (accept_slot == snp_slot_t'(s))) begin
          dup_wait_q[s] <= dup;
          dup_pred_q[s] <= encode(dup_youngest);
        end else if (dup_clear[s]) begin
          dup_wait_q[s] <= 1'b0;
        end
        if (result_done[s]) begin
          need_data_q[s]   <= result_i[result_bank[s]].data;
          from_victim_q[s] <= result_i[result_bank[s]].from_victim;
          vb_copy_q[s]     <= result_i[result_bank[s]].data &&
                              result_i[result_bank[s]].from_victim;
        end else if (vb_copy_valid && (vb_copy_slot == snp_slot_t'(s))) begin
          vb_copy_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      if (accept && (accept_slot == snp_slot_t'(s))) begin
        opcode_q[s] <= h2d_req_i.opcode;
        uqid_q[s]   <= h2d_req_i.uqid;
        addr_q[s]   <= h2d_req_i.addr;
      end
      if (result_done[s]) begin
        rsp_q[s] <= result_i[result_bank[s]].rsp;
        vic_q[s] <= result_i[result_bank[s]].vic_idx;
      end
    end
  end

  // ===========================================================================
  // Slot credits, backlog, status and errors
  // ===========================================================================

  logic     [CountW-1:0]               free_pend_q;
  logic     [CountW:0]                 free_total;
  logic                                slot_free_q;
  logic     [NumBanks-1:0][CountW-1:0] waiting;
  logic     [NumBanks-1:0]             backlog_q;
  logic     [CountW-1:0]               live_now;
  logic     [CountW-1:0]               live_q;
  err_evt_t                            err_q;

  // Up to two slots can free in one cycle, and each one is one pulse.
  assign free_total = (CountW + 1)'(free_pend_q) + (CountW + 1)'(free_events);

  // The count is taken from the slot registers, not from the next state,
  // which depends on the pipeline's ready late in the cycle.
  always_comb begin
    live_now = '0;
    for (int s = 0; s < NumSnpSlots; s++) begin
      live_now = live_now + CountW'(live[s]);
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      waiting[b] = '0;
      for (int s = 0; s < NumSnpSlots; s++) begin
        if (((state_q[s] == SlotQueued) || (state_q[s] == SlotOffered)) &&
            (addr_bank(addr_q[s]) == bank_t'(b))) begin
          waiting[b] = waiting[b] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_pend_q <= '0;
      slot_free_q <= 1'b0;
      backlog_q   <= '0;
      live_q      <= '0;
      err_q       <= '0;
    end else begin
      slot_free_q <= (free_total != '0);
      free_pend_q <= (free_total != '0) ? CountW'(free_total - 1'b1) : '0;

      for (int b = 0; b < NumBanks; b++) begin
        backlog_q[b] <= (waiting[b] > CountW'(SnpBacklog));
      end

      live_q <= live_now;

      err_q.valid <= accept && dup;
      err_q.cls   <= ErrSnpDup;
      err_q.cqid  <= '0;
      err_q.uqid  <= h2d_req_i.uqid;
    end
  end

  assign slot_free_o  = slot_free_q;
  assign backlog_o    = backlog_q;
  assign live_count_o = live_q;
  assign err_o        = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_chk
    `HWD_ASSERT_STABLE(a_op_held, op_valid_o[b], op_ready_i[b], op_o[b], clk_i, rst_ni)
    `HWD_ASSERT(a_op_bank, op_valid_o[b] |-> addr_bank(op_o[b].addr) == bank_t'(b), clk_i,
                rst_ni)
    `HWD_ASSERT(a_op_sdb_slot, op_valid_o[b] |-> op_o[b].sdb_idx == sdb_idx_t'(op_o[b].slot),
                clk_i, rst_ni)
    `HWD_ASSERT(a_result_slot,
                result_valid_i[b] |->
                ((state_q[result_i[b].slot] == SlotInPipe) ||
                 ((state_q[result_i[b].slot] == SlotParked) && !result_i[b].park)) &&
                (addr_bank(addr_q[result_i[b].slot]) == bank_t'(b)),
                clk_i, rst_ni)
    `HWD_ASSERT(a_result_data_rsp,
                result_valid_i[b] && !result_i[b].park |->
                result_i[b].data == (result_i[b].rsp inside {RspSFwdM, RspIFwdM, RspVFwdV}),
                clk_i, rst_ni)
    `HWD_ASSERT(a_line_expected,
                line_valid_i[b] && (line_i[b].dst == DstSnoop) |->
                need_data_q[line_i[b].sdb_idx] && !from_victim_q[line_i[b].sdb_idx] &&
                (state_q[line_i[b].sdb_idx] inside {SlotRespond, SlotRspOut, SlotDataWait}),
                clk_i, rst_ni)
  end

  `HWD_ASSERT_STABLE(a_rsp_held, d2h_rsp_valid_o, d2h_rsp_ready_i, d2h_rsp_o, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_data_held, d2h_data_valid_o, d2h_data_ready_i, d2h_data_o, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_req_in_held, h2d_req_valid_i, h2d_req_ready_o, h2d_req_i, clk_i, rst_ni)
  `HWD_ASSERT(a_rsp_slot, d2h_rsp_valid_o |-> state_q[rsp_slot_q] == SlotRspOut, clk_i, rst_ni)
  `HWD_ASSERT(a_data_slot, d2h_data_valid_o |-> state_q[data_slot_q] == SlotDataOut, clk_i,
              rst_ni)
  `HWD_ASSERT(a_vb_copy_live, (vb_copy_q & ~need_data_q) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_data_after_copy, (vb_copy_q & sdb_full) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_free_line_empty, (free_vec & sdb_full) == '0, clk_i, rst_ni)
  `HWD_ASSERT(a_free_pend_range, free_pend_q <= CountW'(NumSnpSlots), clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_result_known, result_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_park_known, op_park_i, clk_i, rst_ni)

  `HWD_COVER(c_park_at_presentation, |(op_valid_o & op_ready_i & op_park_i), clk_i, rst_ni)
  `HWD_COVER(c_vb_copy_wait, (|vb_copy_q) && !vb_rd_line_i.valid, clk_i, rst_ni)
  `HWD_COVER(c_vb_copy_two, !$onehot0(vb_copy_q), clk_i, rst_ni)

  // ===========================================================================
  // Snoop responses
  // ===========================================================================

  // These flags exist for the checks below only, so they are left out of
  // synthesis like the checks themselves.
`ifndef SYNTHESIS
  slot_vec_t         answered_q;
  logic              rsp_room;
  logic [CountW-1:0] passed_q   [NumSnpSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
    end else begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        if (accept && (accept_slot == snp_slot_t'(s))) begin
          answered_q[s] <= 1'b0;
        end else if (rsp_take && (rsp_slot_q == snp_slot_t'(s))) begin
          answered_q[s] <= 1'b1;
        end
      end
    end
  end

  // cycles in which a waiting response could have been loaded and was not
  assign rsp_room = !rsp_valid_q || d2h_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        passed_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        if (state_q[s] != SlotRespond) begin
          passed_q[s] <= '0;
        end else if (rsp_room && !(rsp_load && (rsp_pick == snp_slot_t'(s)))) begin
          passed_q[s] <= passed_q[s] + 1'b1;
        end
      end
    end
  end
`endif

  `HWD_ASSERT(a_rsp_accepted, rsp_take |-> live[rsp_slot_q] && !answered_q[rsp_slot_q], clk_i,
              rst_ni)

  // Every cycle that passes over a waiting response loads an older one, so
  // with credits available a response goes out within NumSnpSlots + 1 cycles
  // of its result.
  for (genvar s = 0; s < NumSnpSlots; s++) begin : g_answer_chk
    `HWD_ASSERT(a_free_answered, live[s] && (state_d[s] == SlotFree) |->
                answered_q[s] || (rsp_take && (rsp_slot_q == snp_slot_t'(s))), clk_i, rst_ni)
    `HWD_ASSERT(a_rsp_wait_bound, passed_q[s] < CountW'(NumSnpSlots), clk_i, rst_ni)
  end

endmodule

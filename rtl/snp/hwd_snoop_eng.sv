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

  // woken per bank, queued per bank, response, data, victim read
  localparam int unsigned SelWoken  = 0;
  localparam int unsigned SelQueued = NumBanks;
  localparam int unsigned SelRsp    = 2 * NumBanks;
  localparam int unsigned SelData   = SelRsp + 1;
  localparam int unsigned SelVbRead = SelData + 1;
  localparam int unsigned NumSel    = SelVbRead + 1;

  typedef enum logic [3:0] {
    SlotFree     = 4'd0,
    SlotQueued   = 4'd1,
    SlotWoken    = 4'd2,
    SlotOffered  = 4'd3,
    SlotInPipe   = 4'd4,
    SlotParked   = 4'd5,
    SlotRespond  = 4'd6,
    SlotRspOut   = 4'd7,
    SlotDataWait = 4'd8,
    SlotVbRead   = 4'd9,
    SlotDataOut  = 4'd10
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
  trk_idx_t    trk_q        [NumSnpSlots];
  sdb_idx_t    sdb_q        [NumSnpSlots];
  d2h_rsp_op_e rsp_q        [NumSnpSlots];
  slot_vec_t   need_data_q;
  slot_vec_t   from_victim_q;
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
  // finished, so the two are answered in arrival order.
  slot_vec_t                 dup_clear;
  logic      [NumBanks-1:0]  op_valid_q;
  snp_op_t   [NumBanks-1:0]  op_q;
  logic      [NumBanks-1:0]  op_take;
  logic      [NumBanks-1:0]  has_cand;
  snp_slot_t [NumBanks-1:0]  pick_slot;
  logic      [NumBanks-1:0]  sdb_req;
  logic      [NumBanks-1:0]  sdb_gnt;
  sdb_idx_t  [NumBanks-1:0]  sdb_idx;
  logic      [NumBanks-1:0]  op_load;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      dup_clear[s] = (state_q[dup_pred_q[s]] == SlotFree);
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        cand[SelWoken+b][s]  = (state_q[s] == SlotWoken) && (addr_bank(addr_q[s]) == bank_t'(b));
        cand[SelQueued+b][s] = (state_q[s] == SlotQueued) && !dup_wait_q[s] &&
                               (addr_bank(addr_q[s]) == bank_t'(b));
      end
      has_cand[b]  = (|oldest[SelWoken+b]) || (|oldest[SelQueued+b]);
      pick_slot[b] = (|oldest[SelWoken+b]) ? encode(oldest[SelWoken+b]) :
                                             encode(oldest[SelQueued+b]);
      op_take[b]   = op_valid_q[b] && op_ready_i[b];
      sdb_req[b]   = has_cand[b] && (!op_valid_q[b] || op_ready_i[b]);
      op_load[b]   = sdb_req[b] && sdb_gnt[b];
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
        op_q[b].sdb_idx <= sdb_idx[b];
      end
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  // ===========================================================================
  // Snoop data buffer
  // ===========================================================================

  logic [SnpDataLines-1:0] sdb_release;
  logic [SnpDataLines-1:0] sdb_full;
  sdb_idx_t                sdb_rd_idx;
  line_t                   sdb_rd_data;

  hwd_snoop_dbuf u_dbuf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reserve_req_i (sdb_req),
    .reserve_gnt_o (sdb_gnt),
    .reserve_idx_o (sdb_idx),
    .line_valid_i  (line_valid_i),
    .line_i        (line_i),
    .release_i     (sdb_release),
    .full_o        (sdb_full),
    .rd_idx_i      (sdb_rd_idx),
    .rd_data_o     (sdb_rd_data)
  );

  // ===========================================================================
  // Pipeline results and retires
  // ===========================================================================

  slot_vec_t                        result_park;
  slot_vec_t                        result_done;
  slot_vec_t                        result_wake;
  slot_vec_t                        retire_hit;
  logic      [NumSnpSlots-1:0][BankW-1:0] result_bank;

  always_comb begin
    result_park = '0;
    result_done = '0;
    result_wake = '0;
    result_bank = '0;
    retire_hit  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (result_valid_i[b]) begin
        result_bank[result_i[b].slot] = BankW'(b);
        if (result_i[b].park) begin
          result_park[result_i[b].slot] = 1'b1;
          // The tracker can retire in the cycle the park is reported.
          if (retire_valid_i[b] && retire_idx_i[b] == result_i[b].trk) begin
            result_wake[result_i[b].slot] = 1'b1;
          end
        end else begin
          result_done[result_i[b].slot] = 1'b1;
        end
      end
    end
    for (int s = 0; s < NumSnpSlots; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (retire_valid_i[b] && (state_q[s] == SlotParked) &&
            (addr_bank(addr_q[s]) == bank_t'(b)) && (trk_q[s] == retire_idx_i[b])) begin
          retire_hit[s] = 1'b1;
        end
      end
    end
  end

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
  // Victim entry read
  // ===========================================================================

  logic      vrd_valid_q;
  snp_slot_t vrd_slot_q;
  vic_idx_t  vrd_idx_q;
  logic      vrd_load;
  logic      vrd_done;
  snp_slot_t vrd_pick;

  always_comb begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      cand[SelVbRead][s] = (state_q[s] == SlotDataWait) && from_victim_q[s];
    end
  end

  assign vrd_pick = encode(oldest[SelVbRead]);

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
      cand[SelData][s] = ((state_q[s] == SlotDataWait) && !from_victim_q[s] &&
                          sdb_full[sdb_q[s]]) ||
                         ((state_q[s] == SlotVbRead) && vb_rd_line_i.valid);
    end
  end

  assign data_pick  = encode(oldest[SelData]);
  assign data_load  = (|oldest[SelData]) && (!data_valid_q || d2h_data_ready_i);
  assign data_take  = data_valid_q && d2h_data_ready_i;
  assign sdb_rd_idx = sdb_q[data_pick];
  assign vrd_done   = data_load && from_victim_q[data_pick];
  assign vrd_load   = (!vrd_valid_q || vrd_done) && (|oldest[SelVbRead]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_slot_q  <= '0;
      vrd_valid_q  <= 1'b0;
      vrd_slot_q   <= '0;
      vrd_idx_q    <= '0;
    end else begin
      if (data_load) begin
        data_valid_q <= 1'b1;
        data_slot_q  <= data_pick;
      end else if (d2h_data_ready_i) begin
        data_valid_q <= 1'b0;
      end

      if (vrd_load) begin
        vrd_valid_q <= 1'b1;
        vrd_slot_q  <= vrd_pick;
        vrd_idx_q   <= vic_q[vrd_pick];
      end else if (vrd_done) begin
        vrd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_load) begin
      data_out_q.uqid <= uqid_q[data_pick];
      data_out_q.be   <= '1;
      data_out_q.data <= from_victim_q[data_pick] ? vb_rd_line_i.data : sdb_rd_data;
    end
  end

  assign vb_rd_idx_o      = vrd_idx_q;
  assign d2h_data_valid_o = data_valid_q;
  assign d2h_data_o       = data_out_q;

  // ===========================================================================
  // Line give-back
  // ===========================================================================

  // A line goes back on park, on a result that sends no line from the cache,
  // and once its line is copied into the D2H Data register.
  always_comb begin
    sdb_release = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (result_valid_i[b] &&
          (result_i[b].park || !result_i[b].data || result_i[b].from_victim)) begin
        sdb_release[sdb_q[result_i[b].slot]] = 1'b1;
      end
    end
    if (data_load && !from_victim_q[data_pick]) begin
      sdb_release[sdb_q[data_pick]] = 1'b1;
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_vec_t  offer_hit;
  slot_vec_t  take_hit;
  logic [1:0] free_events;

  always_comb begin
    offer_hit = '0;
    take_hit  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (op_load[b]) begin
        offer_hit[pick_slot[b]] = 1'b1;
      end
      if (op_take[b]) begin
        take_hit[op_q[b].slot] = 1'b1;
      end
    end
  end

  always_comb begin
    free_events = '0;
    for (int s = 0; s < NumSnpSlots; s++) begin
      state_d[s] = state_q[s];
      unique case (state_q[s])
        SlotFree: begin
          if (accept && accept_slot == snp_slot_t'(s)) begin
            state_d[s] = SlotQueued;
          end
        end
        SlotQueued, SlotWoken: begin
          if (offer_hit[s]) begin
            state_d[s] = SlotOffered;
          end
        end
        SlotOffered: begin
          if (take_hit[s]) begin
            state_d[s] = SlotInPipe;
          end
        end
        SlotInPipe: begin
          if (result_wake[s]) begin
            state_d[s] = SlotWoken;
          end else if (result_park[s]) begin
            state_d[s] = SlotParked;
          end else if (result_done[s]) begin
            state_d[s] = SlotRespond;
          end
        end
        SlotParked: begin
          if (retire_hit[s]) begin
            state_d[s] = SlotWoken;
          end
        end
        SlotRespond: begin
          if (rsp_load && rsp_pick == snp_slot_t'(s)) begin
            state_d[s] = SlotRspOut;
          end
        end
        SlotRspOut: begin
          if (rsp_take && rsp_slot_q == snp_slot_t'(s)) begin
            if (need_data_q[s]) begin
              state_d[s] = SlotDataWait;
            end else begin
              state_d[s]  = SlotFree;
              free_events = free_events + 1'b1;
            end
          end
        end
        SlotDataWait: begin
          if (vrd_load && vrd_pick == snp_slot_t'(s)) begin
            state_d[s] = SlotVbRead;
          end else if (data_load && data_pick == snp_slot_t'(s)) begin
            state_d[s] = SlotDataOut;
          end
        end
        SlotVbRead: begin
          if (data_load && data_pick == snp_slot_t'(s)) begin
            state_d[s] = SlotDataOut;
          end
        end
        SlotDataOut: begin
          if (data_take && data_slot_q == snp_slot_t'(s)) begin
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
    end else begin
      for (int s = 0; s < NumSnpSlots; s++) begin
        state_q[s] <= state_d[s];
        if (accept && accept_slot == snp_slot_t'(s)) begin
          dup_wait_q[s] <= dup;
          dup_pred_q[s] <= encode(dup_youngest);
        end else if (dup_clear[s]) begin
          dup_wait_q[s] <= 1'b0;
        end
        if (result_done[s] && state_q[s] == SlotInPipe) begin
          need_data_q[s]   <= result_i[result_bank[s]].data;
          from_victim_q[s] <= result_i[result_bank[s]].from_victim;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSnpSlots; s++) begin
      if (accept && accept_slot == snp_slot_t'(s)) begin
        opcode_q[s] <= h2d_req_i.opcode;
        uqid_q[s]   <= h2d_req_i.uqid;
        addr_q[s]   <= h2d_req_i.addr;
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (op_load[b] && pick_slot[b] == snp_slot_t'(s)) begin
          sdb_q[s] <= sdb_idx[b];
        end
      end
      if (result_park[s]) begin
        trk_q[s] <= result_i[result_bank[s]].trk;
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
  logic     [CountW-1:0]               live_next;
  logic     [CountW-1:0]               live_q;
  err_evt_t                            err_q;

  // Up to two slots can free in one cycle, and each one is one pulse.
  assign free_total = (CountW + 1)'(free_pend_q) + (CountW + 1)'(free_events);

  always_comb begin
    live_next = '0;
    for (int s = 0; s < NumSnpSlots; s++) begin
      if (state_d[s] != SlotFree) begin
        live_next = live_next + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      waiting[b] = '0;
      for (int s = 0; s < NumSnpSlots; s++) begin
        if (((state_q[s] == SlotQueued) || (state_q[s] == SlotWoken) ||
             (state_q[s] == SlotOffered)) &&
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

      live_q <= live_next;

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
    `HWD_ASSERT(a_result_in_pipe,
                result_valid_i[b] |-> state_q[result_i[b].slot] == SlotInPipe &&
                addr_bank(addr_q[result_i[b].slot]) == bank_t'(b),
                clk_i, rst_ni)
    `HWD_ASSERT(a_result_data_rsp,
                result_valid_i[b] && !result_i[b].park |->
                result_i[b].data == (result_i[b].rsp inside {RspSFwdM, RspIFwdM, RspVFwdV}),
                clk_i, rst_ni)
  end

  `HWD_ASSERT_STABLE(a_rsp_held, d2h_rsp_valid_o, d2h_rsp_ready_i, d2h_rsp_o, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_data_held, d2h_data_valid_o, d2h_data_ready_i, d2h_data_o, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_req_in_held, h2d_req_valid_i, h2d_req_ready_o, h2d_req_i, clk_i, rst_ni)
  `HWD_ASSERT(a_rsp_slot, d2h_rsp_valid_o |-> state_q[rsp_slot_q] == SlotRspOut, clk_i, rst_ni)
  `HWD_ASSERT(a_data_slot, d2h_data_valid_o |-> state_q[data_slot_q] == SlotDataOut, clk_i,
              rst_ni)
  `HWD_ASSERT(a_vrd_slot, vrd_valid_q |-> state_q[vrd_slot_q] == SlotVbRead, clk_i, rst_ni)
  `HWD_ASSERT(a_free_pend_range, free_pend_q <= CountW'(NumSnpSlots), clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_result_known, result_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_retire_known, retire_valid_i, clk_i, rst_ni)

endmodule

// =============================================================================
// hwd_victim_buf.sv : victim lines and the write flow
// =============================================================================

module hwd_victim_buf
  import hwd_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // bank pipelines
  input  line_addr_t [NumBanks-1:0]     search_addr_i,
  output vb_search_t [NumBanks-1:0]     search_o,
  output logic       [NumBanks-1:0]     free_valid_o,
  output vic_idx_t   [NumBanks-1:0]     free_idx_o,
  input  logic       [NumBanks-1:0]     want_i,
  input  logic       [NumBanks-1:0]     alloc_valid_i,
  input  vb_alloc_t  [NumBanks-1:0]     alloc_i,
  input  logic       [NumBanks-1:0]     snoop_valid_i,
  input  vb_snoop_t  [NumBanks-1:0]     snoop_i,

  // victim lines from the data arrays
  input  logic       [NumBanks-1:0]     line_valid_i,
  input  data_out_t  [NumBanks-1:0]     line_i,

  // snoop engine read
  input  vic_idx_t                      rd_idx_i,
  output vb_line_t                      rd_line_o,

  // D2H Request and Data
  output logic                          d2h_req_valid_o,
  input  logic                          d2h_req_ready_i,
  output d2h_req_t                      d2h_req_o,
  output logic                          d2h_data_valid_o,
  input  logic                          d2h_data_ready_i,
  output d2h_data_t                     d2h_data_o,

  // H2D Response
  input  logic                          h2d_rsp_valid_i,
  output logic                          h2d_rsp_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // The GO state field has no meaning for WritePull and Cmp.
  input  h2d_rsp_t                      h2d_rsp_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                          release_valid_o,
  output vic_idx_t                      release_idx_o,

  // flush, status and errors
  input  flush_range_t                  flush_i,
  output logic                          inrange_live_o,
  output logic       [VicIdxW:0]        live_count_o,
  output err_evt_t                      err_o
);

  `include "hwd_assert.svh"

  localparam int unsigned CountW = VicIdxW + 1;

  typedef logic [NumVictims-1:0] vic_vec_t;

  // lowest set bit at or above start, else the lowest set bit
  function automatic vic_idx_t rr_pick(vic_vec_t req, vic_idx_t start);
    vic_idx_t idx;
    idx = '0;
    for (int i = NumVictims - 1; i >= 0; i--) begin
      if (req[i]) begin
        idx = vic_idx_t'(i);
      end
    end
    for (int i = NumVictims - 1; i >= 0; i--) begin
      if (req[i] && vic_idx_t'(i) >= start) begin
        idx = vic_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic in_flush(flush_range_t range, line_addr_t addr);
    return range.active && (range.all || (addr >= range.base && addr <= range.limit));
  endfunction

  // ===========================================================================
  // Entry registers
  // ===========================================================================

  vic_vec_t   valid_q;
  vic_vec_t   data_valid_q;
  vic_vec_t   req_sent_q;
  vic_vec_t   pulled_q;
  vic_vec_t   taken_q;
  vic_vec_t   pull_sent_q;
  line_addr_t addr_q     [NumVictims];
  mesi_e      state_q    [NumVictims];
  uqid_t      pull_uqid_q[NumVictims];
  line_t      data_q     [NumVictims];

  vic_vec_t   valid_d;
  line_addr_t addr_d     [NumVictims];

  // ===========================================================================
  // Entry events
  // ===========================================================================

  vic_vec_t  alloc_hit;
  vic_vec_t  line_hit;
  vic_vec_t  take_hit;
  vic_vec_t  pull_hit;
  vic_vec_t  cmp_hit;
  vic_vec_t  req_done;
  vic_vec_t  pull_out_done;
  vic_vec_t  rsp_idx_hit;
  vb_alloc_t alloc_sel [NumVictims];
  line_t     line_sel  [NumVictims];
  logic      req_valid_q;
  vic_idx_t  req_idx_q;
  logic      pull_valid_q;
  vic_idx_t  pull_idx_q;
  logic      rsp_in_range;
  vic_idx_t  rsp_idx;
  logic      rsp_pull;
  logic      rsp_cmp;
  logic      pull_ok;
  logic      cmp_ok;

  // H2D Response decode

  assign h2d_rsp_ready_o = 1'b1;
  assign rsp_in_range    = (h2d_rsp_i.cqid >= CqidW'(VicCqidBase)) &&
                           (h2d_rsp_i.cqid < CqidW'(VicCqidBase + NumVictims));
  assign rsp_idx         = h2d_rsp_i.cqid[VicIdxW-1:0];
  assign rsp_pull        = h2d_rsp_valid_i && (h2d_rsp_i.opcode == H2dWritePull);
  assign rsp_cmp         = h2d_rsp_valid_i && (h2d_rsp_i.opcode == H2dCmp);
  assign pull_ok         = rsp_pull && rsp_in_range && valid_q[rsp_idx] &&
                           req_sent_q[rsp_idx] && !pulled_q[rsp_idx];
  assign cmp_ok          = rsp_cmp && rsp_in_range && valid_q[rsp_idx] && pull_sent_q[rsp_idx];

  always_comb begin
    rsp_idx_hit          = '0;
    rsp_idx_hit[rsp_idx] = 1'b1;
  end

  assign pull_hit = pull_ok ? rsp_idx_hit : '0;
  assign cmp_hit  = cmp_ok ? rsp_idx_hit : '0;

  always_comb begin
    alloc_hit     = '0;
    line_hit      = '0;
    take_hit      = '0;
    req_done      = '0;
    pull_out_done = '0;
    for (int i = 0; i < NumVictims; i++) begin
      alloc_sel[i] = alloc_i[0];
      line_sel[i]  = line_i[0].data;
      for (int b = 0; b < NumBanks; b++) begin
        if (alloc_valid_i[b] && free_idx_o[b] == vic_idx_t'(i)) begin
          alloc_hit[i] = 1'b1;
          alloc_sel[i] = alloc_i[b];
        end
        if (line_valid_i[b] && (line_i[b].dst == DstVictim) &&
            (line_i[b].vic_idx == vic_idx_t'(i))) begin
          line_hit[i] = 1'b1;
          line_sel[i] = line_i[b].data;
        end
        if (snoop_valid_i[b] && (snoop_i[b].idx == vic_idx_t'(i)) &&
            (snoop_i[b].opcode != SnpCur) && valid_q[i]) begin
          take_hit[i] = 1'b1;
        end
      end
      if (d2h_req_valid_o && d2h_req_ready_i && req_idx_q == vic_idx_t'(i)) begin
        req_done[i] = 1'b1;
      end
      if (d2h_data_valid_o && d2h_data_ready_i && pull_idx_q == vic_idx_t'(i)) begin
        pull_out_done[i] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NumVictims; i++) begin
      valid_d[i] = (valid_q[i] && !cmp_hit[i]) || alloc_hit[i];
      addr_d[i]  = alloc_hit[i] ? alloc_sel[i].addr : addr_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      data_valid_q <= '0;
      req_sent_q   <= '0;
      pulled_q     <= '0;
      taken_q      <= '0;
      pull_sent_q  <= '0;
    end else begin
      valid_q <= valid_d;
      for (int i = 0; i < NumVictims; i++) begin
        if (alloc_hit[i]) begin
          data_valid_q[i] <= 1'b0;
          req_sent_q[i]   <= 1'b0;
          pulled_q[i]     <= 1'b0;
          taken_q[i]      <= 1'b0;
          pull_sent_q[i]  <= 1'b0;
        end else begin
          if (line_hit[i]) begin
            data_valid_q[i] <= 1'b1;
          end
          if (req_done[i]) begin
            req_sent_q[i] <= 1'b1;
          end
          if (pull_hit[i]) begin
            pulled_q[i] <= 1'b1;
          end
          // A snoop decided on a pre-pull search still takes the line when the
          // pull lands in the same cycle, so the pull data goes without enables.
          if (take_hit[i] && !pulled_q[i]) begin
            taken_q[i] <= 1'b1;
          end
          if (pull_out_done[i]) begin
            pull_sent_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumVictims; i++) begin
      addr_q[i] <= addr_d[i];
      if (alloc_hit[i]) begin
        state_q[i] <= alloc_sel[i].state;
      end
      if (pull_hit[i]) begin
        pull_uqid_q[i] <= h2d_rsp_i.uqid;
      end
      if (line_hit[i]) begin
        data_q[i] <= line_sel[i];
      end
    end
  end

  // ===========================================================================
  // Free entry offers
  // ===========================================================================

  hwd_victim_offer u_offer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_q),
    .want_i        (want_i),
    .alloc_valid_i (alloc_valid_i),
    .free_valid_o  (free_valid_o),
    .free_idx_o    (free_idx_o)
  );

  // ===========================================================================
  // Search and snoop read
  // ===========================================================================

  // Live addresses are unique, so at most one entry matches and the fields
  // are an and-or over the match vector instead of a priority pick and a mux
  // behind the compare. Entry 0 stands in when no other entry matches, which
  // gives the same fields on a miss as the priority pick did.
  vic_vec_t [NumBanks-1:0] match;
  vic_vec_t [NumBanks-1:0] field_sel;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      vic_idx_t   idx;
      logic [1:0] state;
      logic       pulled;
      logic       taken;

      for (int i = 0; i < NumVictims; i++) begin
        match[b][i] = valid_q[i] && (addr_q[i] == search_addr_i[b]);
      end
      field_sel[b]    = match[b];
      field_sel[b][0] = ~|match[b][NumVictims-1:1];

      idx    = '0;
      state  = '0;
      pulled = 1'b0;
      taken  = 1'b0;
      for (int i = 0; i < NumVictims; i++) begin
        idx    |= {VicIdxW{match[b][i]}} & vic_idx_t'(i);
        state  |= {2{field_sel[b][i]}} & state_q[i];
        pulled |= field_sel[b][i] & pulled_q[i];
        taken  |= field_sel[b][i] & taken_q[i];
      end

      search_o[b].hit    = |match[b];
      search_o[b].idx    = idx;
      search_o[b].state  = mesi_e'(state);
      search_o[b].pulled = pulled;
      search_o[b].taken  = taken;
    end
  end

  assign rd_line_o.valid = valid_q[rd_idx_i] && data_valid_q[rd_idx_i];
  assign rd_line_o.data  = data_q[rd_idx_i];

  // ===========================================================================
  // D2H Request
  // ===========================================================================

  vic_vec_t req_pending;
  vic_idx_t req_pick;
  logic     req_load;
  vic_idx_t req_ptr_q;
  d2h_req_t req_q;

  always_comb begin
    req_pending = valid_q & ~req_sent_q;
    if (req_valid_q) begin
      req_pending[req_idx_q] = 1'b0;
    end
  end

  assign req_pick = rr_pick(req_pending, req_ptr_q);
  assign req_load = (|req_pending) && (!req_valid_q || d2h_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_idx_q   <= '0;
      req_ptr_q   <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_idx_q   <= req_pick;
        req_ptr_q   <= req_pick + 1'b1;
      end else if (d2h_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.opcode <= (state_q[req_pick] == MesiM) ? D2hDirtyEvict : D2hCleanEvict;
      req_q.cqid   <= CqidW'(VicCqidBase) + CqidW'(req_pick);
      req_q.addr   <= addr_q[req_pick];
    end
  end

  assign d2h_req_valid_o = req_valid_q;
  assign d2h_req_o       = req_q;

  // ===========================================================================
  // D2H Data for write pulls
  // ===========================================================================

  vic_vec_t  pull_pending;
  vic_idx_t  pull_pick;
  logic      pull_load;
  vic_idx_t  pull_ptr_q;
  d2h_data_t pull_out_q;

  always_comb begin
    pull_pending = valid_q & pulled_q & data_valid_q & ~pull_sent_q;
    if (pull_valid_q) begin
      pull_pending[pull_idx_q] = 1'b0;
    end
  end

  assign pull_pick = rr_pick(pull_pending, pull_ptr_q);
  assign pull_load = (|pull_pending) && (!pull_valid_q || d2h_data_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_valid_q <= 1'b0;
      pull_idx_q   <= '0;
      pull_ptr_q   <= '0;
    end else begin
      if (pull_load) begin
        pull_valid_q <= 1'b1;
        pull_idx_q   <= pull_pick;
        pull_ptr_q   <= pull_pick + 1'b1;
      end else if (d2h_data_ready_i) begin
        pull_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pull_load) begin
      pull_out_q.uqid <= pull_uqid_q[pull_pick];
      pull_out_q.be   <= taken_q[pull_pick] ? '0 : '1;
      pull_out_q.data <= data_q[pull_pick];
    end
  end

  assign d2h_data_valid_o = pull_valid_q;
  assign d2h_data_o       = pull_out_q;

  // ===========================================================================
  // Release, errors and status
  // ===========================================================================

  logic              release_valid_q;
  vic_idx_t          release_idx_q;
  err_evt_t          err_q;
  logic              inrange_q;
  logic [CountW-1:0] live_q;

  logic              inrange_next;
  logic [CountW-1:0] live_next;

  always_comb begin
    inrange_next = 1'b0;
    live_next    = '0;
    for (int i = 0; i < NumVictims; i++) begin
      if (valid_d[i] && in_flush(flush_i, addr_d[i])) begin
        inrange_next = 1'b1;
      end
      if (valid_d[i]) begin
        live_next = live_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_idx_q   <= '0;
      err_q           <= '0;
      inrange_q       <= 1'b0;
      live_q          <= '0;
    end else begin
      release_valid_q <= cmp_ok;
      if (cmp_ok) begin
        release_idx_q <= rsp_idx;
      end

      err_q.valid <= h2d_rsp_valid_i && !pull_ok && !cmp_ok;
      err_q.cls   <= rsp_pull ? ErrPullOrder : rsp_cmp ? ErrCmpOrder : ErrRspCqid;
      err_q.cqid  <= h2d_rsp_i.cqid;
      err_q.uqid  <= h2d_rsp_i.uqid;

      inrange_q <= inrange_next;
      live_q    <= live_next;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_idx_o   = release_idx_q;
  assign err_o           = err_q;
  assign inrange_live_o  = inrange_q;
  assign live_count_o    = live_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A Cmp can free an entry between a snoop's search at T1 and its update at
  // T2, so the update may name an entry freed one cycle before.
`ifndef SYNTHESIS
  vic_vec_t freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= cmp_hit;
    end
  end
`endif

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_chk
    `HWD_ASSERT(a_alloc_offered, alloc_valid_i[b] |-> free_valid_o[b], clk_i, rst_ni)
    `HWD_ASSERT(a_alloc_free, alloc_valid_i[b] |-> !valid_q[free_idx_o[b]], clk_i, rst_ni)
    `HWD_ASSERT(a_alloc_dirty, alloc_valid_i[b] |-> alloc_i[b].state inside {MesiE, MesiM},
                clk_i, rst_ni)
    `HWD_ASSERT(a_line_live,
                line_valid_i[b] && line_i[b].dst == DstVictim |->
                valid_q[line_i[b].vic_idx] && !data_valid_q[line_i[b].vic_idx],
                clk_i, rst_ni)
    `HWD_ASSERT(a_snoop_live,
                snoop_valid_i[b] |-> valid_q[snoop_i[b].idx] || freed_q[snoop_i[b].idx],
                clk_i, rst_ni)
    `HWD_ASSERT_ONEHOT0(a_search_onehot, match[b], clk_i, rst_ni)
  end

  for (genvar i = 0; i < NumVictims; i++) begin : g_entry_chk
    for (genvar j = i + 1; j < NumVictims; j++) begin : g_pair
      `HWD_ASSERT(a_addr_unique, valid_q[i] && valid_q[j] |-> addr_q[i] != addr_q[j], clk_i,
                  rst_ni)
    end
    `HWD_ASSERT(a_pull_after_req, pulled_q[i] |-> req_sent_q[i], clk_i, rst_ni)
    `HWD_ASSERT(a_sent_after_pull, pull_sent_q[i] |-> pulled_q[i] && data_valid_q[i], clk_i,
                rst_ni)
  end

  `HWD_ASSERT_STABLE(a_req_held, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o, clk_i, rst_ni)
  `HWD_ASSERT_STABLE(a_data_held, d2h_data_valid_o, d2h_data_ready_i, d2h_data_o, clk_i, rst_ni)
  `HWD_ASSERT(a_req_live, d2h_req_valid_o |-> valid_q[req_idx_q] && !req_sent_q[req_idx_q], clk_i,
              rst_ni)
  `HWD_ASSERT(a_data_live, d2h_data_valid_o |-> valid_q[pull_idx_q] && pulled_q[pull_idx_q], clk_i,
              rst_ni)
  `HWD_ASSERT_KNOWN(a_rsp_known, h2d_rsp_valid_i, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_release_known, release_valid_o, clk_i, rst_ni)

  // every entry is evicted once, pulled once and released once
`ifndef SYNTHESIS
  mesi_e    req_state;
  line_be_t pull_be;

  assign req_state = state_q[req_idx_q];
  assign pull_be   = taken_q[pull_idx_q] ? '0 : '1;

  `HWD_ASSERT(a_req_entry, d2h_req_valid_o |->
              (d2h_req_o.cqid == CqidW'(VicCqidBase) + CqidW'(req_idx_q)) &&
              (d2h_req_o.addr == addr_q[req_idx_q]), clk_i, rst_ni)
  `HWD_ASSERT(a_req_opcode, d2h_req_valid_o |->
              (d2h_req_o.opcode == ((req_state == MesiM) ? D2hDirtyEvict : D2hCleanEvict)),
              clk_i, rst_ni)
  `HWD_ASSERT(a_pull_once, d2h_data_valid_o |->
              !pull_sent_q[pull_idx_q] && data_valid_q[pull_idx_q] &&
              (d2h_data_o.uqid == pull_uqid_q[pull_idx_q]), clk_i, rst_ni)
  `HWD_ASSERT(a_pull_enables, d2h_data_valid_o |-> (d2h_data_o.be == pull_be), clk_i, rst_ni)
  `HWD_ASSERT(a_cmp_after_pull, cmp_ok |-> !(d2h_data_valid_o && (pull_idx_q == rsp_idx)),
              clk_i, rst_ni)
  `HWD_ASSERT(a_req_owed, (valid_q & ~req_sent_q & ~req_done) != '0 |=> d2h_req_valid_o,
              clk_i, rst_ni)
  `HWD_ASSERT(a_pull_owed,
              (valid_q & pulled_q & data_valid_q & ~pull_sent_q & ~pull_out_done) != '0 |=>
              d2h_data_valid_o, clk_i, rst_ni)
  `HWD_ASSERT(a_live_count, 32'(live_count_o) == 32'($countones(valid_q)), clk_i, rst_ni)
`endif

endmodule

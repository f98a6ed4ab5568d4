// =============================================================================
// hwd_bank_tags.sv : tag and state arrays, T1 compare and forwards
// =============================================================================

module hwd_bank_tags
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         init_done_o,

  // stage A read
  input  logic         rd_valid_i,
  input  set_t         rd_set_i,
  output logic         tag_write_o,

  // stage T1 op
  input  logic         t1_valid_i,
  input  line_addr_t   t1_addr_i,
  input  logic         t1_trk_op_i,
  input  trk_idx_t     t1_trk_i,
  output line_addr_t   vb_search_addr_o,
  input  vb_search_t   vb_search_i,
  input  logic         flush_all_i,
  input  line_addr_t   flush_base_i,
  input  line_addr_t   flush_limit_i,

  // writes decided at T2, also forwarded to T1
  input  tag_fwd_t     t2_tag_i,
  input  state_fwd_t   t2_state_i,
  input  vic_fwd_t     t2_vic_i,

  // stage T2 view
  output t2_view_t     t2_view_o,
  output trk_idx_t     query_idx_o
);

  `include "hwd_assert.svh"

  // ===========================================================================
  // Init sequencer
  // ===========================================================================

  logic       init_busy_q;
  set_t       init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == set_t'(NumSets - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // ===========================================================================
  // Queued tag write
  // ===========================================================================

  // The tag SRAM is single-port, so the row picked at T2 is written in the
  // next cycle while A holds a bubble.
  tag_fwd_t tw_q;
  tag_row_t tw_row_q;
  tag_row_t tw_row_d;

  always_comb begin
    tw_row_d = t2_view_o.tags;
    tw_row_d[t2_tag_i.way] = '{tag: addr_tag(t2_tag_i.addr)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_q <= '0;
    end else begin
      tw_q <= t2_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_tag_i.valid) begin
      tw_row_q <= tw_row_d;
    end
  end

  assign tag_write_o = tw_q.valid;

  // ===========================================================================
  // Arrays
  // ===========================================================================

  logic       tag_ce;
  logic       tag_we;
  set_t       tag_addr;
  tag_row_t   tag_wdata;
  tag_row_t   tag_rdata;
  logic       state_we;
  set_t       state_waddr;
  state_row_t state_wdata;
  state_row_t state_rdata;

  assign tag_ce    = init_busy_q || tw_q.valid || rd_valid_i;
  assign tag_we    = init_busy_q || tw_q.valid;
  assign tag_addr  = init_busy_q ? init_set_q : (tw_q.valid ? tw_q.set : rd_set_i);
  assign tag_wdata = init_busy_q ? '0 : tw_row_q;

  hwd_sram_sp #(
    .Depth (NumSets),
    .Width (TagRowW)
  ) u_tag_sram (
    .clk_i   (clk_i),
    .ce_i    (tag_ce),
    .we_i    (tag_we),
    .addr_i  (tag_addr),
    .wdata_i (tag_wdata),
    .rdata_o (tag_rdata)
  );

  // the state row is written at the end of T2
  assign state_we    = init_busy_q || t2_state_i.valid;
  assign state_waddr = init_busy_q ? init_set_q : t2_state_i.set;
  assign state_wdata = init_busy_q ? '0 : t2_state_i.row;

  hwd_rf_1r1w #(
    .Depth (NumSets),
    .Width (StateRowW)
  ) u_state_rf (
    .clk_i   (clk_i),
    .we_i    (state_we),
    .waddr_i (state_waddr),
    .wdata_i (state_wdata),
    .wmask_i ('1),
    .re_i    (rd_valid_i),
    .raddr_i (rd_set_i),
    .rdata_o (state_rdata)
  );

  // a state row written at T2 is not readable by the op that read alongside it
  logic       sw_valid_q;
  set_t       sw_set_q;
  state_row_t sw_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
    end else begin
      sw_valid_q <= t2_state_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_state_i.valid) begin
      sw_set_q <= t2_state_i.set;
      sw_row_q <= t2_state_i.row;
    end
  end

  // ===========================================================================
  // T1 forwards and compare
  // ===========================================================================

  function automatic logic in_range(line_addr_t addr, logic all, line_addr_t base,
                                    line_addr_t limit);
    return all || ((addr >= base) && (addr <= limit));
  endfunction

  set_t               t1_set;
  tag_t               t1_tag;
  logic [NumWays-1:0] tw_way;
  logic [NumWays-1:0] x_way;
  logic [NumWays-1:0] match_pre;
  logic [NumWays-1:0] match;
  logic [NumWays-1:0] hit;
  logic [NumWays-1:0] inrange;
  tag_row_t           tags;
  state_row_t         state;
  vb_search_t         vb;
  logic               vic_fwd;
  trk_idx_t           hit_ptr;
  logic               tw_line;
  logic               x_line;

  assign t1_set  = addr_set(t1_addr_i);
  assign t1_tag  = addr_tag(t1_addr_i);
  assign tw_line = (t1_addr_i == tw_q.addr);
  assign x_line  = (t1_addr_i == t2_tag_i.addr);

  assign vb_search_addr_o = t1_addr_i;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      tw_way[w] = tw_q.valid && (tw_q.set == t1_set) && (tw_q.way == way_t'(w));
      x_way[w]  = t2_tag_i.valid && (t2_tag_i.set == t1_set) && (t2_tag_i.way == way_t'(w));

      // tag view, newest write first
      match_pre[w] = tw_way[w] ? tw_line : (tag_rdata[w].tag == t1_tag);
      match[w]     = x_way[w] ? x_line : match_pre[w];
      tags[w]      = tag_rdata[w];
      inrange[w]   = in_range({tag_rdata[w].tag, t1_set, BankW'(BankId)}, flush_all_i,
                              flush_base_i, flush_limit_i);
      if (tw_way[w]) begin
        tags[w]    = '{tag: addr_tag(tw_q.addr)};
        inrange[w] = tw_q.inrange;
      end
      if (x_way[w]) begin
        tags[w]    = '{tag: addr_tag(t2_tag_i.addr)};
        inrange[w] = t2_tag_i.inrange;
      end
    end

    // state view, newest row wins
    state = state_rdata;
    if (sw_valid_q && (sw_set_q == t1_set)) begin
      state = sw_row_q;
    end
    if (t2_state_i.valid && (t2_state_i.set == t1_set)) begin
      state = t2_state_i.row;
    end

    hit_ptr = '0;
    for (int w = 0; w < NumWays; w++) begin
      hit[w] = match[w] && ((state.ways[w].mesi != MesiI) || state.ways[w].busy);
      if (hit[w]) begin
        hit_ptr |= state.ways[w].ptr;
      end
    end

    // a victim taken at T2 is not yet visible to the search
    vic_fwd = t2_vic_i.valid && (t2_vic_i.set == t1_set) && match_pre[t2_vic_i.way];
    vb      = vb_search_i;
    if (vic_fwd) begin
      vb = '{hit: 1'b1, idx: t2_vic_i.idx, state: t2_vic_i.state, pulled: 1'b0, taken: 1'b0};
    end
  end

  // ===========================================================================
  // T1/T2 register
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (t1_valid_i) begin
      t2_view_o.hit        <= hit;
      t2_view_o.tags       <= tags;
      t2_view_o.state      <= state;
      t2_view_o.inrange    <= inrange;
      t2_view_o.op_inrange <= in_range(t1_addr_i, flush_all_i, flush_base_i, flush_limit_i);
      t2_view_o.vb         <= vb;
      query_idx_o          <= t1_trk_op_i ? t1_trk_i : hit_ptr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_no_read_on_write, rd_valid_i |-> !tag_we, clk_i, rst_ni)
  `HWD_ASSERT(a_no_read_in_init, init_busy_q |-> !rd_valid_i && !t2_state_i.valid,
              clk_i, rst_ni)
  `HWD_ASSERT_ONEHOT0(a_hit_unique, t1_valid_i ? hit : '0, clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_hit_known, t1_valid_i ? hit : '0, clk_i, rst_ni)

endmodule

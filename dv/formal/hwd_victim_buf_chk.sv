// =============================================================================
// hwd_victim_buf_chk.sv : victim entries against a reference table
// =============================================================================

module hwd_victim_buf_chk
  import hwd_pkg::*;
#(
  parameter  int unsigned AddrBits = 3,
  localparam int unsigned CountW   = VicIdxW + 1
) (
  input logic                                     clk_i,
  input logic                                     rst_ni,

  // bank side
  input logic        [NumBanks-1:0][AddrBits-1:0] search_addr_i,
  input logic        [NumBanks-1:0]               want_i,
  input logic        [NumBanks-1:0]               alloc_valid_i,
  input logic        [NumBanks-1:0][AddrBits-1:0] alloc_addr_i,
  input logic        [NumBanks-1:0]               alloc_dirty_i,
  input logic        [NumBanks-1:0]               snoop_valid_i,
  input vic_idx_t    [NumBanks-1:0]               snoop_idx_i,
  input h2d_req_op_e [NumBanks-1:0]               snoop_op_i,
  input logic        [NumBanks-1:0]               line_valid_i,
  input logic        [NumBanks-1:0]               line_victim_i,
  input vic_idx_t    [NumBanks-1:0]               line_idx_i,
  input logic        [NumBanks-1:0]               line_bit_i,
  input vic_idx_t                                 rd_idx_i,

  // host side
  input logic                                     d2h_req_ready_i,
  input logic                                     d2h_data_ready_i,
  input logic                                     rsp_valid_i,
  input h2d_rsp_op_e                              rsp_op_i,
  input cqid_t                                    rsp_cqid_i,
  input logic                                     rsp_tag_i,

  // flush range
  input logic                                     flush_active_i,
  input logic                                     flush_all_i,
  input logic        [AddrBits-1:0]               flush_base_i,
  input logic        [AddrBits-1:0]               flush_limit_i
);

  typedef logic [NumVictims-1:0] vic_vec_t;

  // ===========================================================================
  // Narrowed inputs
  // ===========================================================================

  // Addresses take a few values, enough for every entry to hold a distinct
  // line. A line is one bit repeated, and a WritePull carries the entry index
  // below one free bit as its UQID, which keeps the UQIDs of pulls in flight
  // distinct as the host does.
  line_addr_t [NumBanks-1:0] search_addr;
  vb_alloc_t  [NumBanks-1:0] alloc;
  vb_snoop_t  [NumBanks-1:0] snoop;
  data_out_t  [NumBanks-1:0] line;
  h2d_rsp_t                  rsp;
  flush_range_t              flush;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      search_addr[b]     = line_addr_t'(search_addr_i[b]);
      alloc[b].addr      = line_addr_t'(alloc_addr_i[b]);
      alloc[b].state     = alloc_dirty_i[b] ? MesiM : MesiE;
      snoop[b].idx       = snoop_idx_i[b];
      snoop[b].opcode    = snoop_op_i[b];
      line[b]            = '0;
      line[b].dst        = line_victim_i[b] ? DstVictim : DstSnoop;
      line[b].vic_idx    = line_idx_i[b];
      line[b].data       = {LineW{line_bit_i[b]}};
    end
  end

  assign rsp.opcode = rsp_op_i;
  assign rsp.state  = MesiI;
  assign rsp.cqid   = rsp_cqid_i;
  assign rsp.uqid   = UqidW'({rsp_tag_i, rsp_cqid_i[VicIdxW-1:0]});

  assign flush.active = flush_active_i;
  assign flush.all    = flush_all_i;
  assign flush.base   = line_addr_t'(flush_base_i);
  assign flush.limit  = line_addr_t'(flush_limit_i);

  // ===========================================================================
  // Block
  // ===========================================================================

  vb_search_t [NumBanks-1:0] search;
  logic       [NumBanks-1:0] free_valid;
  vic_idx_t   [NumBanks-1:0] free_idx;
  vb_line_t                  rd_line;
  logic                      d2h_req_valid;
  d2h_req_t                  d2h_req;
  logic                      d2h_data_valid;
  d2h_data_t                 d2h_data;
  logic                      rsp_ready;
  logic                      release_valid;
  vic_idx_t                  release_idx;
  logic                      inrange_live;
  logic [CountW-1:0]         live_count;
  err_evt_t                  err;

  hwd_victim_buf u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .search_addr_i    (search_addr),
    .search_o         (search),
    .free_valid_o     (free_valid),
    .free_idx_o       (free_idx),
    .want_i           (want_i),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_i          (alloc),
    .snoop_valid_i    (snoop_valid_i),
    .snoop_i          (snoop),
    .line_valid_i     (line_valid_i),
    .line_i           (line),
    .rd_idx_i         (rd_idx_i),
    .rd_line_o        (rd_line),
    .d2h_req_valid_o  (d2h_req_valid),
    .d2h_req_ready_i  (d2h_req_ready_i),
    .d2h_req_o        (d2h_req),
    .d2h_data_valid_o (d2h_data_valid),
    .d2h_data_ready_i (d2h_data_ready_i),
    .d2h_data_o       (d2h_data),
    .h2d_rsp_valid_i  (rsp_valid_i),
    .h2d_rsp_ready_o  (rsp_ready),
    .h2d_rsp_i        (rsp),
    .release_valid_o  (release_valid),
    .release_idx_o    (release_idx),
    .flush_i          (flush),
    .inrange_live_o   (inrange_live),
    .live_count_o     (live_count),
    .err_o            (err)
  );

  // ===========================================================================
  // Reset at start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Reference table
  // ===========================================================================

  vic_vec_t            live_q;
  vic_vec_t            req_q;
  vic_vec_t            pulled_q;
  vic_vec_t            taken_q;
  vic_vec_t            line_q;
  vic_vec_t            sent_q;
  vic_vec_t            dirty_q;
  vic_vec_t            tag_q;
  vic_vec_t            bit_q;
  logic [AddrBits-1:0] addr_q [NumVictims];
  logic [CountW-1:0]   count_q;
  logic                release_q;
  vic_idx_t            release_idx_q;
  logic                req_owed_q;
  logic                data_owed_q;

  logic                req_fire;
  logic                data_fire;
  vic_idx_t            req_entry;
  vic_idx_t            data_entry;
  logic                rsp_in_range;
  vic_idx_t            rsp_entry;
  logic                pull;
  logic                cmp;
  vic_vec_t            alloc_vec;
  vic_vec_t            req_vec;
  vic_vec_t            data_vec;
  logic [CountW-1:0]   alloc_count;

  assign req_fire     = d2h_req_valid && d2h_req_ready_i;
  assign data_fire    = d2h_data_valid && d2h_data_ready_i;
  assign req_entry    = d2h_req.cqid[VicIdxW-1:0];
  assign data_entry   = d2h_data.uqid[VicIdxW-1:0];
  assign rsp_in_range = (rsp_cqid_i >> VicIdxW) == (CqidW'(VicCqidBase) >> VicIdxW);
  assign rsp_entry    = rsp_cqid_i[VicIdxW-1:0];

  // the host rules of the eviction flow
  assign pull = rsp_valid_i && (rsp_op_i == H2dWritePull) && rsp_in_range &&
                live_q[rsp_entry] && req_q[rsp_entry] && !pulled_q[rsp_entry];
  assign cmp  = rsp_valid_i && (rsp_op_i == H2dCmp) && rsp_in_range && live_q[rsp_entry] &&
                sent_q[rsp_entry];

  always_comb begin
    alloc_vec   = '0;
    req_vec     = '0;
    data_vec    = '0;
    alloc_count = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (alloc_valid_i[b]) begin
        alloc_vec[free_idx[b]] = 1'b1;
        alloc_count            = alloc_count + 1'b1;
      end
    end
    if (req_fire) begin
      req_vec[req_entry] = 1'b1;
    end
    if (data_fire) begin
      data_vec[data_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      req_q         <= '0;
      pulled_q      <= '0;
      taken_q       <= '0;
      line_q        <= '0;
      sent_q        <= '0;
      count_q       <= '0;
      release_q     <= 1'b0;
      release_idx_q <= '0;
      req_owed_q    <= 1'b0;
      data_owed_q   <= 1'b0;
    end else begin
      count_q     <= count_q + alloc_count - CountW'(cmp);
      release_q   <= cmp;
      req_owed_q  <= (live_q & ~req_q & ~req_vec) != '0;
      data_owed_q <= (live_q & pulled_q & line_q & ~sent_q & ~data_vec) != '0;
      if (cmp) begin
        release_idx_q       <= rsp_entry;
        live_q[rsp_entry]   <= 1'b0;
      end
      if (pull) begin
        pulled_q[rsp_entry] <= 1'b1;
      end
      req_q  <= req_q | req_vec;
      sent_q <= sent_q | data_vec;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (snoop_valid_i[b] && (snoop_op_i[b] != SnpCur) && !pulled_q[snoop_idx_i[b]]) begin
          taken_q[snoop_idx_i[b]] <= 1'b1;
        end
        if (line_valid_i[b] && line_victim_i[b]) begin
          line_q[line_idx_i[b]] <= 1'b1;
        end
      end
      for (int unsigned i = 0; i < NumVictims; i++) begin
        if (alloc_vec[i]) begin
          live_q[i]   <= 1'b1;
          req_q[i]    <= 1'b0;
          pulled_q[i] <= 1'b0;
          taken_q[i]  <= 1'b0;
          line_q[i]   <= 1'b0;
          sent_q[i]   <= 1'b0;
        end
      end
    end
  end

  // payload only
  always_ff @(posedge clk_i) begin
    if (pull) begin
      tag_q[rsp_entry] <= rsp_tag_i;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (line_valid_i[b] && line_victim_i[b]) begin
        bit_q[line_idx_i[b]] <= line_bit_i[b];
      end
      if (alloc_valid_i[b]) begin
        addr_q[free_idx[b]]  <= alloc_addr_i[b];
        dirty_q[free_idx[b]] <= alloc_dirty_i[b];
      end
    end
  end

  // ===========================================================================
  // Bank rules
  // ===========================================================================

  // A bank allocates only its offered entry, never a line already held, and
  // never while it pulses want. Its line follows the allocation once. It
  // snoops live entries, and also an entry freed in the cycle before, whose
  // release it has not yet seen at its T2 update.
  always_comb begin
    if (rst_ni) begin
      assume ((want_i & alloc_valid_i) == '0);
      for (int unsigned b = 0; b < NumBanks; b++) begin
        assume (!alloc_valid_i[b] || free_valid[b]);
        assume (!snoop_valid_i[b] || live_q[snoop_idx_i[b]] ||
                (release_q && (release_idx_q == snoop_idx_i[b])));
        assume (!(line_valid_i[b] && line_victim_i[b]) ||
                (live_q[line_idx_i[b]] && !line_q[line_idx_i[b]]));
        for (int unsigned i = 0; i < NumVictims; i++) begin
          assume (!(alloc_valid_i[b] && live_q[i]) || (alloc_addr_i[b] != addr_q[i]));
        end
        for (int unsigned c = b + 1; c < NumBanks; c++) begin
          assume (!(alloc_valid_i[b] && alloc_valid_i[c]) || (alloc_addr_i[b] != alloc_addr_i[c]));
          assume (!(line_valid_i[b] && line_victim_i[b] && line_valid_i[c] && line_victim_i[c]) ||
                  (line_idx_i[b] != line_idx_i[c]));
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // offers name free entries, each to one bank
      for (int unsigned b = 0; b < NumBanks; b++) begin
        assert (!free_valid[b] || !live_q[free_idx[b]]);
        for (int unsigned c = b + 1; c < NumBanks; c++) begin
          assert (!(free_valid[b] && free_valid[c]) || (free_idx[b] != free_idx[c]));
        end
      end

      // one eviction request per allocation, for the allocated line
      assert (!req_fire || (d2h_req.cqid >> VicIdxW) == (CqidW'(VicCqidBase) >> VicIdxW));
      assert (!req_fire || (live_q[req_entry] && !req_q[req_entry]));
      assert (!req_fire || (d2h_req.addr == line_addr_t'(addr_q[req_entry])));
      assert (!req_fire ||
              (d2h_req.opcode == (dirty_q[req_entry] ? D2hDirtyEvict : D2hCleanEvict)));

      // one pull line per allocation, after its pull and its line
      assert (!data_fire || (d2h_data.uqid >> (VicIdxW + 1)) == '0);
      assert (!data_fire || (live_q[data_entry] && pulled_q[data_entry] &&
                             line_q[data_entry] && !sent_q[data_entry]));
      assert (!data_fire || (d2h_data.uqid[VicIdxW] == tag_q[data_entry]));
      assert (!data_fire || (d2h_data.be == (taken_q[data_entry] ? '0 : '1)));
      assert (!data_fire || (d2h_data.data[0] == bit_q[data_entry]));
      assert (!data_fire || (d2h_data.data[LineW-1] == bit_q[data_entry]));

      // one release per allocation, after its Cmp
      assert (release_valid == release_q);
      assert (!release_q || (release_idx == release_idx_q));

      // nothing owed is left waiting
      assert (!req_owed_q || d2h_req_valid);
      assert (!data_owed_q || d2h_data_valid);

      // occupancy
      assert (live_count == count_q);
      assert (32'(count_q) == 32'($countones(live_q)));
    end
  end

endmodule

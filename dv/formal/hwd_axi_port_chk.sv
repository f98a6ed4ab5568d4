// =============================================================================
// hwd_axi_port_chk.sv : per-ID order of R and B at one port
// =============================================================================

module hwd_axi_port_chk
  import hwd_pkg::*;
  import hwd_axi_pkg::*;
#(
  parameter  int unsigned IdBits     = 1,
  parameter  int unsigned StartBanks = 1,
  parameter  int unsigned RdTrack    = 16,
  localparam int unsigned WrTrack    = WrBursts,
  localparam int unsigned RdCountW   = $clog2(RdTrack + 1),
  localparam int unsigned WrCountW   = $clog2(WrTrack + 1),
  localparam int unsigned CreditW    = $clog2(LandDepth + 1),
  localparam int unsigned TagBit     = 6
) (
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input logic                                        init_done_i,
  input logic                                        own_read_i,
  input logic       [IdBits-1:0]                     watch_id_i,

  // AXI4 master
  input logic                                        ar_valid_i,
  input logic       [IdBits-1:0]                     ar_id_i,
  input logic                                        ar_len_i,
  input axi_burst_e                                  ar_burst_i,
  input logic                                        ar_half_i,
  input bank_t                                       ar_bank_i,
  input logic                                        ar_tag_i,
  input logic       [3:0]                            ar_cache_i,
  input logic                                        aw_valid_i,
  input logic       [IdBits-1:0]                     aw_id_i,
  input logic                                        aw_len_i,
  input axi_burst_e                                  aw_burst_i,
  input logic                                        aw_half_i,
  input bank_t                                       aw_bank_i,
  input logic                                        aw_tag_i,
  input logic                                        w_valid_i,
  input logic                                        w_last_i,
  input logic                                        r_ready_i,
  input logic                                        b_ready_i,

  // banks
  input logic       [NumBanks-1:0]                   req_ready_i,
  input logic       [NumBanks-1:0]                   refuse_i,
  input logic       [NumBanks-1:0]                   kick_i,
  input logic       [NumBanks-1:0]                   done_valid_i,
  input logic       [NumBanks-1:0]                   done_write_i,
  input logic       [NumBanks-1:0]                   done_err_i,
  input buf_idx_t   [NumBanks-1:0]                   done_idx_i,
  input logic       [NumBanks-1:0]                   line_valid_i,
  input buf_idx_t   [NumBanks-1:0]                   line_idx_i,
  input logic       [NumBanks-1:0][NumDataLanes-1:0] fill_valid_i,
  input buf_idx_t   [NumBanks-1:0][NumDataLanes-1:0] fill_idx_i,
  input logic       [NumBanks-1:0][NumDataLanes-1:0] fill_half_i
);

  typedef logic [RdBufLines-1:0] rd_vec_t;
  typedef logic [WrBufLines-1:0] wr_vec_t;

  // ===========================================================================
  // Narrowed AXI inputs
  // ===========================================================================

  // Bursts are one or two full-width beats. The start address picks a half,
  // one of the first StartBanks banks and a tag bit in the line address above
  // the 4 KiB page offset, so every line of a burst has the tag of its burst.
  // A two-beat INCR burst from the upper half also takes the next bank.
  function automatic logic [AddrW-1:0] narrow_addr(logic tag, bank_t bank, logic half);
    logic [AddrW-1:0] addr;
    addr                  = '0;
    addr[LineOffW+TagBit] = tag;
    addr[LineOffW+:BankW] = bank;
    addr[LineOffW-1]      = half;
    return addr;
  endfunction

  axi_ax_t ar;
  axi_ax_t aw;
  axi_w_t  w;

  always_comb begin
    ar       = '0;
    ar.id    = axi_id_t'(ar_id_i);
    ar.addr  = narrow_addr(ar_tag_i, ar_bank_i & bank_t'(StartBanks - 1), ar_half_i);
    ar.len   = AxiLenW'(ar_len_i);
    ar.size  = 3'd5;
    ar.burst = ar_burst_i;
    ar.cache = ar_cache_i;
    aw       = '0;
    aw.id    = axi_id_t'(aw_id_i);
    aw.addr  = narrow_addr(aw_tag_i, aw_bank_i & bank_t'(StartBanks - 1), aw_half_i);
    aw.len   = AxiLenW'(aw_len_i);
    aw.size  = 3'd5;
    aw.burst = aw_burst_i;
    w        = '0;
    w.strb   = '1;
    w.last   = w_last_i;
  end

  // ===========================================================================
  // Narrowed bank inputs
  // ===========================================================================

  // Every line and half carries the tag of its request in all data bits.
  logic                                          ar_ready;
  logic                                          aw_ready;
  logic                                          w_ready;
  logic                                          r_valid;
  axi_r_t                                        r;
  logic                                          b_valid;
  axi_b_t                                        b;
  logic         [NumBanks-1:0]                   req_valid;
  port_req_t    [NumBanks-1:0]                   req;
  logic         [NumBanks-1:0]                   ack_valid;
  bank_ack_t    [NumBanks-1:0]                   ack;
  bank_done_t   [NumBanks-1:0]                   done;
  data_out_t    [NumBanks-1:0]                   line;
  logic         [NumBanks-1:0]                   land_pop;
  rb_fill_t     [NumBanks-1:0][NumDataLanes-1:0] fill;
  logic         [NumDataLanes-1:0]               fill_ready;
  resend_line_t [NumBanks-1:0]                   resend_line;
  logic         [NumBanks-1:0]                   resend_line_valid;
  logic         [NumBanks-1:0]                   resend_ready;

  rd_vec_t rd_tag_q;
  wr_vec_t wr_tag_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      done[b].write   = done_write_i[b];
      done[b].err     = done_write_i[b] ? wr_tag_q[done_idx_i[b]] : done_err_i[b];
      done[b].buf_idx = done_idx_i[b];
      line[b]         = '0;
      line[b].dst     = DstPort;
      line[b].port    = '0;
      line[b].buf_idx = line_idx_i[b];
      line[b].data    = {LineW{rd_tag_q[line_idx_i[b]]}};
      for (int unsigned l = 0; l < NumDataLanes; l++) begin
        fill[b][l].port    = '0;
        fill[b][l].buf_idx = fill_idx_i[b][l];
        fill[b][l].half    = fill_half_i[b][l];
        fill[b][l].data    = {HalfW{rd_tag_q[fill_idx_i[b][l]]}};
      end
    end
  end

  // ===========================================================================
  // Port
  // ===========================================================================

  hwd_axi_port #(
    .PortId (0)
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done_i),
    .own_read_i          (own_read_i),
    .ar_valid_i          (ar_valid_i),
    .ar_ready_o          (ar_ready),
    .ar_i                (ar),
    .aw_valid_i          (aw_valid_i),
    .aw_ready_o          (aw_ready),
    .aw_i                (aw),
    .w_valid_i           (w_valid_i),
    .w_ready_o           (w_ready),
    .w_i                 (w),
    .r_valid_o           (r_valid),
    .r_ready_i           (r_ready_i),
    .r_o                 (r),
    .b_valid_o           (b_valid),
    .b_ready_i           (b_ready_i),
    .b_o                 (b),
    .req_valid_o         (req_valid),
    .req_ready_i         (req_ready_i),
    .req_o               (req),
    .ack_valid_i         (ack_valid),
    .ack_i               (ack),
    .retry_kick_i        (kick_i),
    .done_valid_i        (done_valid_i),
    .done_i              (done),
    .line_valid_i        (line_valid_i),
    .line_i              (line),
    .land_pop_o          (land_pop),
    .fill_valid_i        (fill_valid_i),
    .fill_i              (fill),
    .fill_ready_o        (fill_ready),
    .resend_valid_i      ('0),
    .resend_i            ('0),
    .resend_ready_o      (resend_ready),
    .resend_line_valid_o (resend_line_valid),
    .resend_line_o       (resend_line)
  );

  // ===========================================================================
  // Reset at start, watched ID
  // ===========================================================================

  logic              first_q = 1'b1;
  logic [IdBits-1:0] watch_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      watch_q <= watch_id_i;
    end
  end

  always_comb if (first_q) assume (!rst_ni);

  // ===========================================================================
  // Bank model
  // ===========================================================================

  // A request the bank takes is answered by its ack at T2, two cycles later.
  // Resends are left idle, because they only read the write buffer.
  // After an ack without refusal a read is owed one line or two halves and
  // one done, and a write one done whose error bit is the tag of its line.
  logic     [NumBanks-1:0]              a_valid_q;
  logic     [NumBanks-1:0]              a_write_q;
  buf_idx_t [NumBanks-1:0]              a_idx_q;
  logic     [NumBanks-1:0]              a_tag_q;
  logic     [NumBanks-1:0]              t_valid_q;
  logic     [NumBanks-1:0]              t_write_q;
  buf_idx_t [NumBanks-1:0]              t_idx_q;
  logic     [NumBanks-1:0]              t_tag_q;
  logic     [NumBanks-1:0][CreditW-1:0] credit_q;

  rd_vec_t rd_live_q;
  rd_vec_t rd_hit_q;
  rd_vec_t rd_low_q;
  rd_vec_t rd_high_q;
  rd_vec_t rd_done_q;
  rd_vec_t rd_err_q;
  wr_vec_t wr_live_q;

  rd_vec_t rd_grant;
  rd_vec_t rd_line;
  rd_vec_t rd_low;
  rd_vec_t rd_high;
  rd_vec_t rd_done;
  rd_vec_t rd_done_err;
  wr_vec_t wr_grant;
  wr_vec_t wr_done;
  rd_vec_t rd_low_n;
  rd_vec_t rd_high_n;
  rd_vec_t rd_done_n;
  rd_vec_t rd_hit_n;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ack_valid[b]   = t_valid_q[b];
      ack[b].write   = t_write_q[b];
      ack[b].refused = refuse_i[b];
      ack[b].buf_idx = t_idx_q[b];
    end
  end

  always_comb begin
    rd_grant    = '0;
    rd_line     = '0;
    rd_low      = '0;
    rd_high     = '0;
    rd_done     = '0;
    rd_done_err = '0;
    wr_grant    = '0;
    wr_done     = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (t_valid_q[b] && !refuse_i[b] && !t_write_q[b]) begin
        rd_grant[t_idx_q[b]] = 1'b1;
      end
      if (t_valid_q[b] && !refuse_i[b] && t_write_q[b]) begin
        wr_grant[t_idx_q[b]] = 1'b1;
      end
      if (line_valid_i[b]) begin
        rd_line[line_idx_i[b]] = 1'b1;
      end
      if (done_valid_i[b] && !done_write_i[b]) begin
        rd_done[done_idx_i[b]]     = 1'b1;
        rd_done_err[done_idx_i[b]] = done_err_i[b];
      end
      if (done_valid_i[b] && done_write_i[b]) begin
        wr_done[done_idx_i[b]] = 1'b1;
      end
      for (int unsigned l = 0; l < NumDataLanes; l++) begin
        if (fill_valid_i[b][l] && fill_ready[l] && !fill_half_i[b][l]) begin
          rd_low[fill_idx_i[b][l]] = 1'b1;
        end
        if (fill_valid_i[b][l] && fill_ready[l] && fill_half_i[b][l]) begin
          rd_high[fill_idx_i[b][l]] = 1'b1;
        end
      end
    end
    rd_low_n  = rd_low_q | rd_low;
    rd_high_n = rd_high_q | rd_high;
    rd_done_n = rd_done_q | rd_done;
    rd_hit_n  = rd_hit_q | rd_line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
      t_valid_q <= '0;
      rd_live_q <= '0;
      rd_hit_q  <= '0;
      rd_low_q  <= '0;
      rd_high_q <= '0;
      rd_done_q <= '0;
      rd_err_q  <= '0;
      wr_live_q <= '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        credit_q[b] <= CreditW'(LandDepth);
      end
    end else begin
      a_valid_q <= req_valid & req_ready_i;
      t_valid_q <= a_valid_q;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        credit_q[b] <= credit_q[b] - CreditW'(line_valid_i[b]) + CreditW'(land_pop[b]);
      end
      rd_hit_q  <= rd_hit_n;
      rd_low_q  <= rd_low_n;
      rd_high_q <= rd_high_n;
      rd_done_q <= rd_done_n;
      rd_err_q  <= rd_err_q | rd_done_err;
      wr_live_q <= (wr_live_q & ~wr_done) | wr_grant;
      for (int unsigned i = 0; i < RdBufLines; i++) begin
        // a read ends with its done and all of its data
        if (rd_live_q[i] && rd_done_n[i] && (rd_hit_n[i] || (rd_low_n[i] && rd_high_n[i]))) begin
          rd_live_q[i] <= 1'b0;
        end
        if (rd_grant[i]) begin
          rd_live_q[i] <= 1'b1;
          rd_hit_q[i]  <= 1'b0;
          rd_low_q[i]  <= 1'b0;
          rd_high_q[i] <= 1'b0;
          rd_done_q[i] <= 1'b0;
          rd_err_q[i]  <= 1'b0;
        end
      end
    end
  end

  // payload only
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      a_write_q[b] <= req[b].write;
      a_idx_q[b]   <= req[b].buf_idx;
      a_tag_q[b]   <= req[b].addr[TagBit];
      t_write_q[b] <= a_write_q[b];
      t_idx_q[b]   <= a_idx_q[b];
      t_tag_q[b]   <= a_tag_q[b];
      if (t_valid_q[b] && !refuse_i[b] && !t_write_q[b]) begin
        rd_tag_q[t_idx_q[b]] <= t_tag_q[b];
      end
      if (t_valid_q[b] && !refuse_i[b] && t_write_q[b]) begin
        wr_tag_q[t_idx_q[b]] <= t_tag_q[b];
      end
    end
  end

  // A read gets either one line, which never follows an error, or two
  // halves, each once. A line needs a landing credit of its bank.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        assume (!line_valid_i[b] || (credit_q[b] != '0));
        assume (!line_valid_i[b] ||
                (rd_live_q[line_idx_i[b]] && !rd_hit_q[line_idx_i[b]] &&
                 !rd_low_q[line_idx_i[b]] && !rd_high_q[line_idx_i[b]] &&
                 !rd_err_q[line_idx_i[b]] && !rd_done_err[line_idx_i[b]]));
        assume (!(done_valid_i[b] && done_write_i[b]) || wr_live_q[done_idx_i[b]]);
        assume (!(done_valid_i[b] && !done_write_i[b]) ||
                (rd_live_q[done_idx_i[b]] && !rd_done_q[done_idx_i[b]]));
        assume (!(done_valid_i[b] && !done_write_i[b] && done_err_i[b]) ||
                (!rd_hit_q[done_idx_i[b]] && !rd_line[done_idx_i[b]]));
        for (int unsigned l = 0; l < NumDataLanes; l++) begin
          assume (!fill_valid_i[b][l] ||
                  (rd_live_q[fill_idx_i[b][l]] && !rd_hit_q[fill_idx_i[b][l]] &&
                   !rd_line[fill_idx_i[b][l]] &&
                   !(fill_half_i[b][l] ? rd_high_q[fill_idx_i[b][l]] :
                                         rd_low_q[fill_idx_i[b][l]])));
          for (int unsigned c = 0; c < NumBanks; c++) begin
            for (int unsigned m = 0; m < NumDataLanes; m++) begin
              if ((c * NumDataLanes + m) > (b * NumDataLanes + l)) begin
                assume (!(fill_valid_i[b][l] && fill_valid_i[c][m]) ||
                        (fill_idx_i[b][l] != fill_idx_i[c][m]) ||
                        (fill_half_i[b][l] != fill_half_i[c][m]));
              end
            end
          end
        end
        for (int unsigned c = b + 1; c < NumBanks; c++) begin
          assume (!(line_valid_i[b] && line_valid_i[c]) || (line_idx_i[b] != line_idx_i[c]));
          assume (!(done_valid_i[b] && done_valid_i[c] && (done_write_i[b] == done_write_i[c])) ||
                  (done_idx_i[b] != done_idx_i[c]));
        end
      end
    end
  end

  // ===========================================================================
  // AXI master rules
  // ===========================================================================

  // W beats follow their AWs in order, with last on the final beat. WRAP
  // takes two beats.
  logic [1:0] aw_open_q;
  logic [1:0] aw_len_q;
  logic       w_beat_q;
  logic       aw_take;
  logic       w_take;
  logic       w_end;

  assign aw_take = aw_valid_i && aw_ready;
  assign w_take  = w_valid_i && w_ready;
  assign w_end   = w_take && w_last_i;

  always_comb begin
    assume (!(ar_valid_i && (ar_burst_i == AxiBurstWrap)) || ar_len_i);
    assume (!(aw_valid_i && (aw_burst_i == AxiBurstWrap)) || aw_len_i);
    assume (ar_burst_i != 2'b11);
    assume (aw_burst_i != 2'b11);
    assume (!w_valid_i || (w_last_i == (w_beat_q == aw_len_q[0])));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_beat_q  <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_take) - 2'(w_end);
      if (w_take) begin
        w_beat_q <= !w_last_i;
      end
    end
  end

  // lengths of AWs still owed W beats, oldest at bit 0
  always_ff @(posedge clk_i) begin
    if (w_end) begin
      aw_len_q[0] <= aw_len_q[1];
    end
    if (aw_take) begin
      aw_len_q[aw_open_q - 2'(w_end)] <= aw_len_i;
    end
  end

  // ===========================================================================
  // Reference queues of the watched ID
  // ===========================================================================

  logic                rd_len_q  [RdTrack];
  logic                rd_tagq_q [RdTrack];
  logic [RdCountW-1:0] rd_count_q;
  logic                r_beat_q;
  logic                wr_tagq_q [WrTrack];
  logic [WrCountW-1:0] wr_count_q;
  logic [WrCountW-1:0] wr_w_done_q;
  logic [1:0]          w_watch_q;

  logic                ar_push;
  logic                r_take;
  logic                r_pop;
  logic                aw_push;
  logic                b_take;
  logic                w_watch_end;

  assign ar_push = ar_valid_i && ar_ready && (ar_id_i == watch_q);
  assign r_take  = r_valid && r_ready_i && (r.id == axi_id_t'(watch_q));
  assign r_pop   = r_take && r.last;
  assign aw_push = aw_take && (aw_id_i == watch_q);
  assign b_take  = b_valid && b_ready_i && (b.id == axi_id_t'(watch_q));

  // which of the AWs owed W beats are watched, oldest at bit 0
  always_ff @(posedge clk_i) begin
    if (w_end) begin
      w_watch_q[0] <= w_watch_q[1];
    end
    if (aw_take) begin
      w_watch_q[aw_open_q - 2'(w_end)] <= (aw_id_i == watch_q);
    end
  end

  assign w_watch_end = w_end && w_watch_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q  <= '0;
      r_beat_q    <= 1'b0;
      wr_count_q  <= '0;
      wr_w_done_q <= '0;
    end else begin
      rd_count_q  <= rd_count_q + RdCountW'(ar_push) - RdCountW'(r_pop);
      wr_count_q  <= wr_count_q + WrCountW'(aw_push) - WrCountW'(b_take);
      wr_w_done_q <= wr_w_done_q + WrCountW'(w_watch_end) - WrCountW'(b_take);
      if (r_take) begin
        r_beat_q <= !r.last;
      end
    end
  end

  // shift out at the head, write at the tail
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i + 1 < RdTrack; i++) begin
      if (r_pop) begin
        rd_len_q[i]  <= rd_len_q[i+1];
        rd_tagq_q[i] <= rd_tagq_q[i+1];
      end
    end
    if (ar_push) begin
      rd_len_q[rd_count_q - RdCountW'(r_pop)]  <= ar_len_i;
      rd_tagq_q[rd_count_q - RdCountW'(r_pop)] <= ar_tag_i;
    end
    for (int unsigned i = 0; i + 1 < WrTrack; i++) begin
      if (b_take) begin
        wr_tagq_q[i] <= wr_tagq_q[i+1];
      end
    end
    if (aw_push) begin
      wr_tagq_q[wr_count_q - WrCountW'(b_take)] <= aw_tag_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      // R of the watched ID belongs to its oldest open AR and carries its line
      assert (!r_take || (rd_count_q != '0));
      assert (!r_take || (r.data[0] == rd_tagq_q[0]));
      assert (!r_take || (r.last == (r_beat_q == rd_len_q[0])));
      assert (!r_valid || ((r.id >> IdBits) == '0));
      assert (rd_count_q <= RdCountW'(RdTrack));

      // B of the watched ID answers its oldest AW once all W beats are in
      assert (!b_take || (wr_w_done_q != '0));
      assert (!b_take || (b.resp == (wr_tagq_q[0] ? AxiRespSlvErr : AxiRespOkay)));
      assert (!b_valid || ((b.id >> IdBits) == '0));
      assert (wr_w_done_q <= wr_count_q);
      assert (wr_count_q <= WrCountW'(WrTrack));

      // bank model consistency
      for (int unsigned b = 0; b < NumBanks; b++) begin
        assert (credit_q[b] <= CreditW'(LandDepth));
        assert (!(t_valid_q[b] && !refuse_i[b] && !t_write_q[b]) || !rd_live_q[t_idx_q[b]]);
        assert (!(t_valid_q[b] && !refuse_i[b] && t_write_q[b]) || !wr_live_q[t_idx_q[b]]);
      end
    end
  end

endmodule

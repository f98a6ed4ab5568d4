// =============================================================================
// hwd_tb_axi.sv : AXI4 master agent with read and order checks
// =============================================================================

module hwd_tb_axi
  import hwd_pkg::*;
  import hwd_tb_pkg::*;
#(
  parameter int unsigned PortId = 0
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  output logic    ar_valid_o,
  input  logic    ar_ready_i,
  output axi_ax_t ar_o,
  output logic    aw_valid_o,
  input  logic    aw_ready_i,
  output axi_ax_t aw_o,
  output logic    w_valid_o,
  input  logic    w_ready_i,
  output axi_w_t  w_o,
  input  logic    r_valid_i,
  output logic    r_ready_o,
  input  axi_r_t  r_i,
  input  logic    b_valid_i,
  output logic    b_ready_o,
  input  axi_b_t  b_i
);

  localparam int MaxBeats   = 16;
  localparam int BurstBeats = 1 << AxiLenW;
  localparam int NumIds     = 1 << AxiIdW;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef struct {
    burst_t b;
    longint start;
    int     beats;
    bit     err;
  } rd_rec_t;

  typedef struct {
    burst_t b;
    longint start;
    int     handle;
  } wr_rec_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    burst_t b;
    beat_t  beats[BurstBeats];
  } wr_req_t;

  burst_t  ar_q[$];
  wr_req_t aw_q[$];
  beat_t   w_q[$];
  rd_rec_t rd_out[NumIds][$];
  wr_rec_t wr_out[NumIds][$];
  wr_req_t aw_cur;
  int      rd_count;
  int      wr_count;

  // ===========================================================================
  // Knobs and statistics
  // ===========================================================================

  int     rand_bursts;
  longint pool[$];
  int     write_pct    = 50;
  int     rdcurr_pct   = 10;
  int     narrow_pct   = 20;
  int     partial_pct  = 50;
  int     max_len      = 4;
  int     id_count     = NumIds;
  int     gap_pct      = 20;
  int     r_ready_pct  = 80;
  int     b_ready_pct  = 80;
  int     max_out      = 8;
  bit     one_line     = 1'b0;
  logic [NumIds-1:0] lock_ids = '0;

  int     reads_done;
  int     writes_done;
  int     rd_errors;
  int     wr_errors;
  longint last_rd_latency;
  bit     last_rd_err;
  bit     last_wr_err;

  function automatic bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && rd_count == 0 &&
           wr_count == 0 && rand_bursts == 0 && !ar_valid_o && !aw_valid_o;
  endfunction

  function automatic void report_open();
    if (!idle())
      $display("port %0d: %0d reads and %0d writes open, %0d AR, %0d AW, %0d W queued", PortId,
               rd_count, wr_count, ar_q.size(), aw_q.size(), w_q.size());
  endfunction

  // ===========================================================================
  // Request building
  // ===========================================================================

  function automatic void push_read(burst_t b);
    b.write = 1'b0;
    ar_q.push_back(b);
  endfunction

  // strobes are every lane of the beat, or random when partial is set
  function automatic void push_write(burst_t b, bit partial);
    wr_req_t r;
    logic [AxiStrbW-1:0] lanes;
    b.write = 1'b1;
    r.b = b;
    for (int i = 0; i <= b.len; i++) begin
      lanes = beat_lanes(b, i);
      for (int k = 0; k < AxiDataW / 32; k++) r.beats[i].data[32*k+:32] = $urandom;
      r.beats[i].strb = partial ? (lanes & AxiStrbW'({$urandom, $urandom})) : lanes;
      r.beats[i].last = (i == b.len);
    end
    aw_q.push_back(r);
  endfunction

  function automatic burst_t random_burst(bit write);
    burst_t b;
    int     kind   = $urandom % 100;
    longint line   = pool[$urandom % pool.size()];
    longint nbytes;
    longint last;
    b.id    = AxiIdW'($urandom % id_count);
    b.write = write;
    b.size  = ($urandom % 100 < narrow_pct) ? int'($urandom % 5) : 5;
    nbytes  = longint'(1) << b.size;
    b.cache = (!write && ($urandom % 100 < rdcurr_pct)) ? 4'b0000 : 4'b1111;
    if (kind < 60) begin
      b.burst = AxiBurstIncr;
      b.addr  = line * LineBytes + longint'($urandom % LineBytes);
      b.len   = int'($urandom % max_len);
      last    = (b.addr / nbytes) * nbytes + nbytes * (b.len + 1) - 1;
      while ((last >> 12) != (b.addr >> 12) ||
             (one_line && last / LineBytes != b.addr / LineBytes)) begin
        b.len--;
        last = (b.addr / nbytes) * nbytes + nbytes * (b.len + 1) - 1;
      end
    end else if (kind < 80) begin
      b.burst = AxiBurstWrap;
      b.len   = (2 << ($urandom % 4)) - 1;
      if (b.len + 1 > MaxBeats) b.len = MaxBeats - 1;
      while (one_line && (b.len + 1) * nbytes > LineBytes) b.len = (b.len + 1) / 2 - 1;
      b.addr  = ((line * LineBytes + longint'($urandom % LineBytes)) / nbytes) * nbytes;
    end else begin
      b.burst = AxiBurstFixed;
      b.len   = int'($urandom % max_len);
      b.addr  = line * LineBytes + longint'($urandom % LineBytes);
    end
    return b;
  endfunction

  function automatic axi_ax_t to_ax(burst_t b);
    axi_ax_t ax;
    ax.id    = b.id;
    ax.addr  = AddrW'(b.addr);
    ax.len   = AxiLenW'(b.len);
    ax.size  = 3'(b.size);
    ax.burst = b.burst;
    ax.lock  = lock_ids[b.id];
    ax.cache = b.cache;
    ax.prot  = 3'b000;
    return ax;
  endfunction

  // ===========================================================================
  // Channel driving and checking
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
      aw_valid_o <= 1'b0;
      w_valid_o  <= 1'b0;
      r_ready_o  <= 1'b0;
      b_ready_o  <= 1'b0;
      ar_o       <= '0;
      aw_o       <= '0;
      w_o        <= '0;
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      for (int i = 0; i < NumIds; i++) begin
        rd_out[i].delete();
        wr_out[i].delete();
      end
      rd_count = 0;
      wr_count = 0;
    end else begin
      // random traffic
      if (rand_bursts > 0 && ar_q.size() + aw_q.size() < 2 &&
          rd_count + wr_count < max_out) begin
        if ($urandom % 100 < write_pct) push_write(random_burst(1'b1),
                                                   $urandom % 100 < partial_pct);
        else push_read(random_burst(1'b0));
        rand_bursts--;
      end

      // AR
      if (ar_valid_o && ar_ready_i) begin
        rd_rec_t r;
        r.b     = ar_q.pop_front();
        r.start = cycle;
        r.beats = 0;
        r.err   = 1'b0;
        rd_out[r.b.id].push_back(r);
        rd_count++;
        progress();
      end
      if (!ar_valid_o || ar_ready_i) begin
        if (ar_q.size() > 0 && ($urandom % 100 >= gap_pct)) begin
          ar_valid_o <= 1'b1;
          ar_o       <= to_ax(ar_q[0]);
        end else begin
          ar_valid_o <= 1'b0;
        end
      end

      // AW, with its beats queued for W when presented
      if (aw_valid_o && aw_ready_i) begin
        wr_rec_t r;
        r.b      = aw_cur.b;
        r.start  = cycle;
        r.handle = ref_wr_open();
        for (int i = 0; i <= aw_cur.b.len; i++)
          ref_wr_bytes(r.handle, line_of(beat_addr(aw_cur.b, i)),
                       beat_line_mask(aw_cur.b, i, aw_cur.beats[i].strb),
                       beat_line_data(aw_cur.b, i, aw_cur.beats[i].data), cycle);
        wr_out[r.b.id].push_back(r);
        wr_count++;
        progress();
      end
      if (!aw_valid_o || aw_ready_i) begin
        if (aw_q.size() > 0 && ($urandom % 100 >= gap_pct)) begin
          aw_cur = aw_q.pop_front();
          aw_valid_o <= 1'b1;
          aw_o       <= to_ax(aw_cur.b);
          for (int i = 0; i <= aw_cur.b.len; i++) w_q.push_back(aw_cur.beats[i]);
        end else begin
          aw_valid_o <= 1'b0;
        end
      end

      // W
      if (w_valid_o && w_ready_i) begin
        void'(w_q.pop_front());
        progress();
      end
      if (!w_valid_o || w_ready_i) begin
        if (w_q.size() > 0 && ($urandom % 100 >= gap_pct)) begin
          w_valid_o <= 1'b1;
          w_o.data  <= w_q[0].data;
          w_o.strb  <= w_q[0].strb;
          w_o.last  <= w_q[0].last;
        end else begin
          w_valid_o <= 1'b0;
        end
      end

      // R
      if (r_valid_i && r_ready_o) begin
        if (rd_out[r_i.id].size() == 0) begin
          tb_error($sformatf("port %0d: R beat on ID %0d with no read outstanding", PortId,
                             r_i.id));
        end else begin
          automatic rd_rec_t r = rd_out[r_i.id][0];
          automatic logic [AxiStrbW-1:0] lanes = beat_lanes(r.b, r.beats);
          automatic longint addr = beat_addr(r.b, r.beats);
          if (r.beats == 0 && r.b.id == r_i.id) last_rd_latency = cycle - r.start;
          if (r_i.resp == AxiRespOkay) begin
            if (ref_check(line_of(addr), beat_line_mask(r.b, r.beats, lanes),
                          beat_line_data(r.b, r.beats, r_i.data), r.start, cycle) != 0)
              tb_error($sformatf("port %0d: read ID %0d addr 0x%0h beat %0d data is wrong",
                                 PortId, r.b.id, r.b.addr, r.beats));
          end else begin
            r.err = 1'b1;
          end
          if (r_i.last != (r.beats == r.b.len))
            tb_error($sformatf("port %0d: RLAST %0b on beat %0d of a %0d-beat read", PortId,
                               r_i.last, r.beats, r.b.len + 1));
          r.beats++;
          if (r_i.last || r.beats > r.b.len) begin
            void'(rd_out[r_i.id].pop_front());
            rd_count--;
            reads_done++;
            last_rd_err = r.err;
            if (r.err) rd_errors++;
          end else begin
            rd_out[r_i.id][0] = r;
          end
        end
        progress();
      end
      r_ready_o <= ($urandom % 100) < r_ready_pct;

      // B
      if (b_valid_i && b_ready_o) begin
        if (wr_out[b_i.id].size() == 0) begin
          tb_error($sformatf("port %0d: B on ID %0d with no write outstanding", PortId,
                             b_i.id));
        end else begin
          automatic wr_rec_t r = wr_out[b_i.id].pop_front();
          ref_wr_close(r.handle, cycle, b_i.resp == AxiRespOkay);
          wr_count--;
          writes_done++;
          last_wr_err = b_i.resp != AxiRespOkay;
          if (last_wr_err) wr_errors++;
        end
        progress();
      end
      b_ready_o <= ($urandom % 100) < b_ready_pct;
    end
  end

endmodule

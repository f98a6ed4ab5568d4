// =============================================================================
// hwd_bank_decide.sv : stage T2 decision and data op issue
// =============================================================================

module hwd_bank_decide
  import hwd_pkg::*;
  import hwd_pipe_pkg::*;
#(
  parameter int unsigned BankId = 0
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // stage T2
  input  logic                         t2_valid_i,
  // the landing credit is returned by the answers
  // verilator lint_off UNUSEDSIGNAL
  input  pipe_op_t                     t2_op_i,
  // verilator lint_on UNUSEDSIGNAL
  input  pipe_wdata_t                  t2_wdata_i,
  input  logic                         t2_kill_i,
  input  logic                         rdcurr_hit_i,
  input  trk_idx_t                     rdcurr_idx_i,
  input  t2_view_t                     view_i,

  // outcome for the port and snoop answers
  output t2_outcome_t                  outcome_o,

  // tracker slice
  input  logic                         trk_free_valid_i,
  input  trk_idx_t                     trk_free_idx_i,
  output logic                         trk_alloc_valid_o,
  output trk_alloc_t                   trk_alloc_o,
  output logic                         trk_replay_valid_o,
  output trk_replay_t                  trk_replay_o,
  input  trk_status_t                  trk_status_i,
  output logic                         trk_park_valid_o,
  output trk_park_t                    trk_park_o,
  output logic                         retire_valid_o,
  output trk_idx_t                     retire_idx_o,

  // data array
  output logic                         data_op_valid_o,
  output data_op_t                     data_op_o,

  // victim buffer
  input  logic                         vb_free_valid_i,
  input  vic_idx_t                     vb_free_idx_i,
  output logic                         vb_want_o,
  output logic                         vb_alloc_valid_o,
  output vb_alloc_t                    vb_alloc_o,
  output logic                         vb_snoop_valid_o,
  output vb_snoop_t                    vb_snoop_o,

  // flush
  input  logic                         flush_active_i,
  input  logic                         flush_all_i,
  input  logic                         flush_new_i,
  output logic                         flush_result_valid_o,
  output flush_result_t                flush_result_o,

  // array writes, forwarded to T1
  output tag_fwd_t                     t2_tag_o,
  output state_fwd_t                   t2_state_o,
  output vic_fwd_t                     t2_vic_o
);

  `include "hwd_assert.svh"

  // ===========================================================================
  // Line view
  // ===========================================================================

  set_t               set;
  logic [NumWays-1:0] way_valid;
  logic [NumWays-1:0] way_busy;
  logic               hit;
  way_t               hit_way;
  mesi_e              hit_mesi;
  logic               hit_busy;
  trk_idx_t           head;
  mesi_e              own_mesi;

  assign set = addr_set(t2_op_i.addr);

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = (view_i.state.ways[w].mesi != MesiI) || view_i.state.ways[w].busy;
      way_busy[w]  = view_i.state.ways[w].busy;
      if (view_i.hit[w]) begin
        hit_way |= way_t'(w);
      end
    end
  end

  assign hit      = |view_i.hit;
  assign hit_mesi = hit ? view_i.state.ways[hit_way].mesi : MesiI;
  assign hit_busy = hit && view_i.state.ways[hit_way].busy;
  assign head     = view_i.state.ways[hit_way].ptr;
  assign own_mesi = view_i.state.ways[t2_op_i.way].mesi;

  // ===========================================================================
  // Victim choice
  // ===========================================================================

  logic               vic_ok;
  way_t               vic_way;
  mesi_e              vic_mesi;
  logic               vic_dirty;
  line_addr_t         vic_addr;
  logic [WayW:0]      plru_pick;
  logic               free_found;
  way_t               free_way;

  always_comb begin
    free_found = 1'b0;
    free_way   = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (!free_found && !way_valid[w]) begin
        free_found = 1'b1;
        free_way   = way_t'(w);
      end
    end
  end

  assign plru_pick = plru_victim(view_i.state.plru, way_busy);
  assign vic_ok    = free_found || plru_pick[WayW];
  assign vic_way   = free_found ? free_way : plru_pick[WayW-1:0];
  assign vic_mesi  = view_i.state.ways[vic_way].mesi;
  assign vic_dirty = (vic_mesi == MesiE) || (vic_mesi == MesiM);
  assign vic_addr  = {view_i.tags[vic_way].tag, set, BankW'(BankId)};

  // ===========================================================================
  // Flush candidate
  // ===========================================================================

  logic [NumWays-1:0] flush_live;
  logic [NumWays-1:0] flush_left;
  logic               flush_found;
  way_t               flush_way;
  mesi_e              flush_mesi;

  always_comb begin
    flush_found = 1'b0;
    flush_way   = '0;
    for (int w = 0; w < NumWays; w++) begin
      flush_live[w] = way_valid[w] && view_i.inrange[w];
      if (!flush_found && flush_live[w] && !way_busy[w]) begin
        flush_found = 1'b1;
        flush_way   = way_t'(w);
      end
    end
    flush_left = flush_live;
    if (flush_found) begin
      flush_left[flush_way] = 1'b0;
    end
  end

  assign flush_mesi = view_i.state.ways[flush_way].mesi;

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic        in_flush;
  logic        refuse;
  logic        line_out;
  logic        done;
  logic        done_err;
  logic        handover;
  logic        busy_freed;
  state_row_t  row;
  logic        row_we;
  data_op_t    data_op;
  logic        data_op_valid;
  d2h_rsp_op_e snp_rsp;
  logic        snp_park;
  logic        snp_data;
  logic        snp_victim;
  logic        snp_answer;
  mesi_e       install;
  snp_answer_t answer;
  d2h_req_op_e read_opcode;

  // The range flag was taken in T1, so every request is refused in the first
  // cycle of a flush.
  assign in_flush = flush_active_i && (flush_all_i || view_i.op_inrange || flush_new_i);

  assign read_opcode = t2_op_i.own ? D2hRdOwn : D2hRdShared;

  always_comb begin
    refuse             = 1'b0;
    line_out           = 1'b0;
    done               = 1'b0;
    done_err           = 1'b0;
    handover           = 1'b0;
    busy_freed         = 1'b0;
    row                = view_i.state;
    row_we             = 1'b0;
    data_op            = '0;
    data_op_valid      = 1'b0;
    snp_rsp            = RspIHitI;
    snp_park           = 1'b0;
    snp_data           = 1'b0;
    snp_victim         = 1'b0;
    snp_answer         = 1'b0;
    install            = own_mesi;
    answer             = snoop_answer(MesiI, t2_op_i.snp_op);
    vb_want_o          = 1'b0;
    trk_alloc_valid_o  = 1'b0;
    trk_alloc_o        = '0;
    trk_replay_valid_o = 1'b0;
    trk_replay_o       = '0;
    trk_replay_o.idx   = t2_op_i.trk;
    trk_park_valid_o   = 1'b0;
    retire_valid_o     = 1'b0;
    vb_alloc_valid_o   = 1'b0;
    vb_alloc_o         = '0;
    vb_snoop_valid_o   = 1'b0;
    t2_tag_o           = '0;
    flush_result_valid_o = 1'b0;
    flush_result_o       = '0;

    trk_alloc_o.idx     = trk_free_idx_i;
    trk_alloc_o.addr    = t2_op_i.addr;
    trk_alloc_o.write   = t2_op_i.write;
    trk_alloc_o.full    = t2_op_i.full;
    trk_alloc_o.port    = t2_op_i.port;
    trk_alloc_o.buf_idx = t2_op_i.buf_idx;
    trk_alloc_o.opcode  = !t2_op_i.write ? read_opcode
                          : (t2_op_i.full ? D2hRdOwnNoData : D2hRdOwn);
    trk_alloc_o.vb_idx  = view_i.vb.idx;

    t2_tag_o.set     = set;
    t2_tag_o.addr    = t2_op_i.addr;
    t2_tag_o.inrange = view_i.op_inrange;

    data_op.set      = set;
    data_op.port     = t2_op_i.port;
    data_op.buf_idx  = t2_op_i.buf_idx;
    data_op.sdb_idx  = t2_op_i.sdb_idx;
    data_op.vic_idx  = vb_free_idx_i;
    data_op.host_idx = t2_op_i.trk;

    vb_alloc_o.addr  = vic_addr;
    vb_alloc_o.state = vic_mesi;

    if (t2_valid_i) begin
      unique case (t2_op_i.kind)

        // ---------------------------------------------------------------------
        // Port requests
        // ---------------------------------------------------------------------
        OpPort: begin
          if (t2_kill_i || in_flush) begin
            refuse = 1'b1;
          end else if (!t2_op_i.write && hit && !hit_busy) begin
            // read hit
            line_out         = 1'b1;
            done             = 1'b1;
            data_op_valid    = 1'b1;
            data_op.op       = DataRead;
            data_op.way      = hit_way;
            data_op.dst      = DstPort;
            row.plru         = plru_touch(row.plru, hit_way);
            row_we           = 1'b1;
          end else if (t2_op_i.write && hit && !hit_busy && (hit_mesi != MesiS)) begin
            // write hit in E or M commits now
            done             = 1'b1;
            data_op_valid    = 1'b1;
            data_op.op       = t2_op_i.full ? DataWrite : DataMerge;
            data_op.way      = hit_way;
            data_op.dst      = DstNone;
            data_op.be       = t2_wdata_i.be;
            data_op.data     = t2_wdata_i.data;
            row.ways[hit_way].mesi = MesiM;
            row.plru         = plru_touch(row.plru, hit_way);
            row_we           = 1'b1;
          end else if (!trk_free_valid_i) begin
            refuse = 1'b1;
          end else if (hit_busy) begin
            // join the chain behind the line's current owner
            trk_alloc_valid_o      = 1'b1;
            trk_alloc_o.has_way    = 1'b1;
            trk_alloc_o.way        = hit_way;
            trk_alloc_o.chained    = 1'b1;
            trk_alloc_o.head       = head;
            if (!t2_op_i.alloc) begin
              trk_alloc_o.opcode = D2hRdCurr;
            end
          end else if (!t2_op_i.alloc && !rdcurr_hit_i) begin
            // non-allocating read miss goes to the host and marks no line
            trk_alloc_valid_o      = 1'b1;
            trk_alloc_o.opcode     = D2hRdCurr;
            trk_alloc_o.issue      = 1'b1;
            trk_alloc_o.vb_wait    = view_i.vb.hit;
          end else if (hit) begin
            // write to an S line asks for ownership and keeps the way
            trk_alloc_valid_o      = 1'b1;
            trk_alloc_o.issue      = 1'b1;
            trk_alloc_o.has_way    = 1'b1;
            trk_alloc_o.way        = hit_way;
            row.ways[hit_way].busy = 1'b1;
            row.ways[hit_way].ptr  = trk_free_idx_i;
            row.plru               = plru_touch(row.plru, hit_way);
            row_we                 = 1'b1;
          end else if (!vic_ok) begin
            refuse = 1'b1;
          end else if (vic_dirty && !vb_free_valid_i) begin
            refuse    = 1'b1;
            vb_want_o = 1'b1;
          end else begin
            // miss takes the victim way
            trk_alloc_valid_o      = 1'b1;
            trk_alloc_o.issue      = 1'b1;
            trk_alloc_o.has_way    = 1'b1;
            trk_alloc_o.way        = vic_way;
            trk_alloc_o.vb_wait    = view_i.vb.hit && !rdcurr_hit_i;
            t2_tag_o.valid         = 1'b1;
            t2_tag_o.way           = vic_way;
            row.ways[vic_way]      = '{ptr: trk_free_idx_i, busy: 1'b1, mesi: MesiI};
            row.plru               = plru_touch(row.plru, vic_way);
            row_we                 = 1'b1;

            // Behind a RdCurr without a way the miss heads the chain and waits
            // for that tracker alone, which itself waits for any victim entry
            // of the line.
            trk_alloc_o.rdcurr_wait = rdcurr_hit_i;
            trk_alloc_o.rdcurr_idx  = rdcurr_idx_i;
            if (!t2_op_i.alloc) begin
              trk_alloc_o.opcode = D2hRdCurr;
            end

            if (vic_dirty) begin
              vb_alloc_valid_o = 1'b1;
              data_op_valid    = 1'b1;
              data_op.op       = DataRead;
              data_op.way      = vic_way;
              data_op.dst      = DstVictim;
            end
          end
        end

        // ---------------------------------------------------------------------
        // Snoops
        // ---------------------------------------------------------------------
        OpSnoop: begin
          answer = snoop_answer(hit_mesi, t2_op_i.snp_op);
          if (hit_busy && trk_status_i.live && trk_status_i.owned) begin
            // its op was between A and T2 when the snoop was presented
            snp_park         = 1'b1;
            trk_park_valid_o = 1'b1;
          end else if (hit_mesi != MesiI) begin
            snp_rsp  = answer.rsp;
            snp_data = answer.data;
            if (answer.next != hit_mesi) begin
              row.ways[hit_way].mesi = answer.next;
              row_we                 = 1'b1;
            end
            if (snp_data) begin
              data_op_valid = 1'b1;
              data_op.op    = DataRead;
              data_op.way   = hit_way;
              data_op.dst   = DstSnoop;
            end
          end else if (view_i.vb.hit) begin
            vb_snoop_valid_o = 1'b1;
            if (!view_i.vb.pulled && !view_i.vb.taken) begin
              snp_data   = (view_i.vb.state == MesiM);
              snp_victim = snp_data;
              if (t2_op_i.snp_op == SnpCur) begin
                snp_rsp = snp_data ? RspVFwdV : RspVHitV;
              end else begin
                snp_rsp = snp_data ? RspIFwdM : RspIHitSE;
              end
            end
          end
        end

        // ---------------------------------------------------------------------
        // Completions
        // ---------------------------------------------------------------------
        OpComplete: begin
          retire_valid_o = 1'b1;
          done           = 1'b1;
          done_err       = t2_op_i.go_err;
          if (t2_op_i.has_way) begin
            handover = 1'b1;
            row_we   = 1'b1;

            // installed state, a chained RdCurr leaves it alone
            if (t2_op_i.go_err) begin
              install = MesiI;
            end else if (t2_op_i.write) begin
              install = MesiM;
            end else if (t2_op_i.alloc) begin
              install = t2_op_i.go_state;
            end

            // whole line from the host half array and the commit line
            if (t2_op_i.write && !t2_op_i.go_err) begin
              data_op_valid      = 1'b1;
              data_op.op         = DataWrite;
              data_op.way        = t2_op_i.way;
              data_op.use_commit = 1'b1;
              data_op.commit_idx = t2_op_i.commit_idx;
              data_op.dst        = DstNone;
            end

            // answer the parked snoop from the installed state
            answer = snoop_answer(install, trk_status_i.snp_op);
            row.ways[t2_op_i.way].mesi = install;
            if (trk_status_i.parked) begin
              snp_answer                 = 1'b1;
              snp_rsp                    = answer.rsp;
              snp_data                   = answer.data;
              row.ways[t2_op_i.way].mesi = answer.next;
              if (answer.data) begin
                data_op_valid   = 1'b1;
                data_op.way     = t2_op_i.way;
                data_op.dst     = DstSnoop;
                data_op.sdb_idx = sdb_idx_t'(trk_status_i.snp_slot);
                if (!t2_op_i.write) begin
                  data_op.op = DataRead;
                end
              end
            end
          end
        end

        // ---------------------------------------------------------------------
        // Chain replays
        // ---------------------------------------------------------------------
        OpReplay: begin
          trk_replay_o.opcode = !t2_op_i.write ? (t2_op_i.alloc ? read_opcode : D2hRdCurr)
                                : (t2_op_i.full ? D2hRdOwnNoData : D2hRdOwn);
          if (!t2_op_i.write && (own_mesi != MesiI)) begin
            line_out         = 1'b1;
            done             = 1'b1;
            retire_valid_o   = 1'b1;
            handover         = 1'b1;
            data_op_valid    = 1'b1;
            data_op.op       = DataRead;
            data_op.way      = t2_op_i.way;
            data_op.dst      = DstPort;
            row.plru         = plru_touch(row.plru, t2_op_i.way);
            row_we           = 1'b1;
          end else if (t2_op_i.write && ((own_mesi == MesiE) || (own_mesi == MesiM))) begin
            // The line goes to the tracker's host half array entry, so the
            // completion writes a whole line like every other write.
            trk_replay_valid_o   = 1'b1;
            trk_replay_o.outcome = ReplayOwned;
            if (!t2_op_i.full) begin
              data_op_valid = 1'b1;
              data_op.op    = DataRead;
              data_op.way   = t2_op_i.way;
              data_op.dst   = DstHost;
            end
          end else begin
            trk_replay_valid_o   = 1'b1;
            trk_replay_o.outcome = ReplayIssue;
          end
        end

        // ---------------------------------------------------------------------
        // Flush walk
        // ---------------------------------------------------------------------
        OpFlush: begin
          flush_result_valid_o  = 1'b1;
          flush_result_o.set    = set;
          flush_result_o.clean  = !(|flush_left);
          if (flush_found) begin
            if ((flush_mesi == MesiE) || (flush_mesi == MesiM)) begin
              if (vb_free_valid_i) begin
                vb_alloc_valid_o = 1'b1;
                vb_alloc_o.addr  = {view_i.tags[flush_way].tag, set, BankW'(BankId)};
                vb_alloc_o.state = flush_mesi;
                data_op_valid    = 1'b1;
                data_op.op       = DataRead;
                data_op.way      = flush_way;
                data_op.dst      = DstVictim;
                row.ways[flush_way].mesi = MesiI;
                row_we           = 1'b1;
              end else begin
                flush_result_o.clean = 1'b0;
                vb_want_o            = 1'b1;
              end
            end else begin
              row.ways[flush_way].mesi = MesiI;
              row_we                   = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase

      // pass the line to the next tracker in the chain or free it
      if (handover) begin
        if (trk_status_i.succ_valid) begin
          row.ways[t2_op_i.way].ptr = trk_status_i.succ;
        end else begin
          row.ways[t2_op_i.way].busy = 1'b0;
          busy_freed                 = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // T2 outputs
  // ===========================================================================

  assign outcome_o = '{
    refuse:     refuse,
    line_out:   line_out,
    done:       done,
    done_err:   done_err,
    busy_freed: busy_freed,
    snp_valid:  t2_valid_i && ((t2_op_i.kind == OpSnoop) || snp_answer),
    snp_answer: snp_answer,
    snp_park:   snp_park,
    snp_rsp:    snp_rsp,
    snp_data:   snp_data,
    snp_victim: snp_victim,
    head:       head
  };

  assign trk_park_o   = '{idx: head, slot: t2_op_i.slot, opcode: t2_op_i.snp_op};
  assign retire_idx_o = t2_op_i.trk;

  assign vb_snoop_o = '{idx: view_i.vb.idx, opcode: t2_op_i.snp_op};

  assign t2_state_o = '{valid: row_we, set: set, row: row};

  always_comb begin
    t2_vic_o       = '0;
    t2_vic_o.valid = vb_alloc_valid_o;
    t2_vic_o.set   = set;
    t2_vic_o.way   = (t2_op_i.kind == OpFlush) ? flush_way : vic_way;
    t2_vic_o.idx   = vb_free_idx_i;
    t2_vic_o.state = vb_alloc_o.state;
  end

  // the macros register the op at the T2/D1 edge
  assign data_op_valid_o = data_op_valid;
  assign data_op_o       = data_op;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HWD_ASSERT(a_alloc_has_tracker, trk_alloc_valid_o |-> trk_free_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_alloc_has_victim, vb_alloc_valid_o |-> vb_free_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_want_without_entry, vb_want_o |-> !vb_free_valid_i, clk_i, rst_ni)
  `HWD_ASSERT(a_victim_not_busy,
              t2_valid_i && t2_tag_o.valid && (t2_op_i.kind == OpPort) && !hit
              |-> !way_busy[vic_way], clk_i, rst_ni)
  `HWD_ASSERT(a_flush_not_busy, vb_alloc_valid_o |-> !way_busy[t2_vic_o.way], clk_i, rst_ni)
  `HWD_ASSERT(a_own_line,
              t2_valid_i && ((t2_op_i.kind == OpComplete) || (t2_op_i.kind == OpReplay))
              && t2_op_i.has_way |-> view_i.hit[t2_op_i.way] && way_busy[t2_op_i.way],
              clk_i, rst_ni)
  `HWD_ASSERT(a_owner_is_head,
              t2_valid_i && ((t2_op_i.kind == OpComplete) || (t2_op_i.kind == OpReplay))
              && t2_op_i.has_way |-> view_i.state.ways[t2_op_i.way].ptr == t2_op_i.trk,
              clk_i, rst_ni)
  `HWD_ASSERT(a_rdcurr_complete,
              t2_valid_i && (t2_op_i.kind == OpComplete) && !t2_op_i.alloc
              |-> !t2_op_i.write && !t2_op_i.go_err, clk_i, rst_ni)
  `HWD_ASSERT(a_park_on_busy, trk_park_valid_o |-> hit_busy, clk_i, rst_ni)
  `HWD_ASSERT(a_rdcurr_line_absent,
              t2_valid_i && (t2_op_i.kind == OpPort) && rdcurr_hit_i |-> !hit || hit_busy,
              clk_i, rst_ni)
  `HWD_ASSERT(a_rdcurr_not_first,
              trk_alloc_valid_o && rdcurr_hit_i |-> trk_alloc_o.has_way, clk_i, rst_ni)
  `HWD_COVER(c_rdcurr_held_on_victim,
             trk_alloc_valid_o && trk_alloc_o.rdcurr_wait && view_i.vb.hit, clk_i, rst_ni)
  `HWD_COVER(c_rdcurr_held_evicts,
             trk_alloc_valid_o && trk_alloc_o.rdcurr_wait && vb_alloc_valid_o, clk_i, rst_ni)
  `HWD_ASSERT(a_parked_owner,
              t2_valid_i && (t2_op_i.kind == OpComplete) && trk_status_i.parked
              |-> t2_op_i.has_way && trk_status_i.live && trk_status_i.owned, clk_i, rst_ni)
  `HWD_ASSERT(a_whole_write_no_merge,
              t2_valid_i && (t2_op_i.kind == OpComplete) && t2_op_i.write && data_op_valid
              |-> data_op.op == DataWrite, clk_i, rst_ni)

  // a snoop decided one cycle behind an owning replay parks on it
  logic     owned_replay_q;
  trk_idx_t owned_replay_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_replay_q     <= 1'b0;
      owned_replay_idx_q <= '0;
    end else begin
      owned_replay_q     <= trk_replay_valid_o && (trk_replay_o.outcome == ReplayOwned);
      owned_replay_idx_q <= trk_replay_o.idx;
    end
  end

  `HWD_ASSERT(a_owned_from_next_cycle,
              t2_valid_i && (t2_op_i.kind == OpSnoop) && owned_replay_q && hit_busy
              && (head == owned_replay_idx_q) |-> trk_status_i.owned && snp_park, clk_i, rst_ni)
  `HWD_COVER(c_snoop_behind_owned_replay,
             t2_valid_i && (t2_op_i.kind == OpSnoop) && owned_replay_q && hit_busy
             && (head == owned_replay_idx_q), clk_i, rst_ni)
  `HWD_ASSERT(a_owned_commit_whole,
              t2_valid_i && (t2_op_i.kind == OpComplete) && t2_op_i.owned_replay
              |-> t2_op_i.write && t2_op_i.has_way && !t2_op_i.go_err && data_op_valid
              && (data_op.op == DataWrite) && data_op.use_commit, clk_i, rst_ni)
  `HWD_ASSERT(a_merge_port_only,
              t2_valid_i && data_op_valid && (data_op.op == DataMerge) |-> t2_op_i.kind == OpPort,
              clk_i, rst_ni)
  `HWD_ASSERT(a_host_load_owned,
              t2_valid_i && data_op_valid && (data_op.dst == DstHost)
              |-> (t2_op_i.kind == OpReplay) && trk_replay_valid_o
              && (trk_replay_o.outcome == ReplayOwned) && !t2_op_i.full
              && (data_op.op == DataRead), clk_i, rst_ni)
  `HWD_ASSERT(a_owned_replay_loads,
              trk_replay_valid_o && (trk_replay_o.outcome == ReplayOwned) && !t2_op_i.full
              |-> data_op_valid && (data_op.dst == DstHost)
              && (data_op.host_idx == t2_op_i.trk), clk_i, rst_ni)
  `HWD_ASSERT(a_merge_bubble_predicted,
              t2_valid_i && data_op_valid && (data_op.op == DataMerge) |-> t2_op_i.may_merge,
              clk_i, rst_ni)
  `HWD_ASSERT(a_forward_has_line,
              outcome_o.snp_valid && snp_data && !snp_victim
              |-> data_op_valid && (data_op.dst == DstSnoop), clk_i, rst_ni)
  `HWD_ASSERT(a_answer_line_to_slot,
              snp_answer && snp_data |-> data_op.sdb_idx == sdb_idx_t'(trk_status_i.snp_slot),
              clk_i, rst_ni)
  `HWD_ASSERT(a_write_predicted,
              t2_valid_i && data_op_valid && (data_op.op != DataRead) |-> t2_op_i.may_write,
              clk_i, rst_ni)
  `HWD_ASSERT(a_merge_predicted,
              t2_valid_i && data_op_valid && (data_op.op == DataMerge) |-> !t2_op_i.full,
              clk_i, rst_ni)
  `HWD_ASSERT_KNOWN(a_data_op_known, data_op_valid_o, clk_i, rst_ni)
  // a line sits in one valid way of its set at most
  function automatic logic row_unique(tag_row_t tags, logic [NumWays-1:0] valid);
    logic unique_tags;
    unique_tags = 1'b1;
    for (int i = 0; i < NumWays; i++) begin
      for (int j = i + 1; j < NumWays; j++) begin
        if (valid[i] && valid[j] && (tags[i].tag == tags[j].tag)) begin
          unique_tags = 1'b0;
        end
      end
    end
    return unique_tags;
  endfunction

  `HWD_ASSERT(a_row_unique, t2_valid_i |-> row_unique(view_i.tags, way_valid), clk_i, rst_ni)

endmodule

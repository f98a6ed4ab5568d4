// =============================================================================
// hwd_trk_pkg.sv : tracker slice internal types
// =============================================================================

package hwd_trk_pkg;

  import hwd_pkg::*;

  // ===========================================================================
  // Tracker entry
  // ===========================================================================

  // request record, payload only
  typedef struct packed {
    d2h_req_op_e opcode;
    line_addr_t  addr;
    logic        has_way;
    way_t        way;
    logic        write;
    logic        full;
    port_t       port;
    buf_idx_t    buf_idx;
    vic_idx_t    vb_idx;
    trk_idx_t    rdcurr_idx;
  } trk_rec_t;

  // progress, links and park record, reset
  typedef struct packed {
    trk_state_e  state;
    logic        rdcurr_wait;
    logic        issued;
    logic        got_go;
    mesi_e       go_state;
    logic        go_err;
    logic        owned_replay;
    logic [1:0]  seen;
    logic [1:0]  rcv;
    logic [1:0]  wr;
    logic        parked;
    snp_slot_t   snp_slot;
    h2d_req_op_e snp_op;
    logic        succ_valid;
    trk_idx_t    succ;
    trk_idx_t    tail;
    logic        inrange;
  } trk_ctl_t;

  // ===========================================================================
  // Receive side events
  // ===========================================================================

  typedef struct packed {
    logic     valid;
    trk_idx_t idx;
    mesi_e    state;
    logic     err;
  } trk_go_evt_t;

  typedef struct packed {
    logic     valid;
    trk_idx_t idx;
    logic     half;
  } trk_half_evt_t;

  // ===========================================================================
  // Entry predicates
  // ===========================================================================

  function automatic logic [1:0] trk_halves_expected(d2h_req_op_e opcode);
    return (opcode == D2hRdOwnNoData) ? 2'b00 : 2'b11;
  endfunction

  // A chained RdCurr holds the line's way but never writes it.
  function automatic logic trk_installs(logic has_way, d2h_req_op_e opcode);
    return has_way && (opcode != D2hRdCurr);
  endfunction

  // A half that installs nothing counts as written once the port has taken it.
  function automatic logic trk_halves_done(logic [1:0] rcv, logic [1:0] wr, logic has_way,
                                           d2h_req_op_e opcode);
    logic [1:0] done;
    done = rcv & (trk_installs(has_way, opcode) ? wr : 2'b11);
    return (trk_halves_expected(opcode) & ~done) == 2'b00;
  endfunction

  function automatic logic trk_go_legal(d2h_req_op_e opcode, mesi_e state);
    logic legal;
    case (opcode)
      D2hRdShared:    legal = (state == MesiS) || (state == MesiI);
      D2hRdOwn:       legal = (state != MesiS);
      D2hRdOwnNoData: legal = (state == MesiE) || (state == MesiI);
      default:        legal = 1'b0;
    endcase
    return legal;
  endfunction

endpackage

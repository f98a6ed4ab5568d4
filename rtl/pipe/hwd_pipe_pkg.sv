// =============================================================================
// hwd_pipe_pkg.sv : bank pipeline internal types and pLRU
// =============================================================================

package hwd_pipe_pkg;

  import hwd_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned PlruW     = NumWays - 1;
  localparam int unsigned PlruDepth = WayW;
  localparam int unsigned RrSrc     = NumPorts + 1;
  localparam int unsigned RrFlush   = NumPorts;
  localparam int unsigned LandCntW  = $clog2(LandDepth + 1);

  // ===========================================================================
  // Array rows
  // ===========================================================================

  typedef struct packed {
    tag_t tag;
  } tag_way_t;

  typedef tag_way_t [NumWays-1:0] tag_row_t;

  // ptr names the head tracker of a busy way
  typedef struct packed {
    trk_idx_t ptr;
    logic     busy;
    mesi_e    mesi;
  } way_state_t;

  typedef struct packed {
    logic [PlruW-1:0]            plru;
    way_state_t [NumWays-1:0]    ways;
  } state_row_t;

  localparam int unsigned TagRowW   = $bits(tag_row_t);
  localparam int unsigned StateRowW = $bits(state_row_t);

  // ===========================================================================
  // Ops in flight
  // ===========================================================================

  typedef enum logic [2:0] {
    OpPort     = 3'd0,
    OpSnoop    = 3'd1,
    OpComplete = 3'd2,
    OpReplay   = 3'd3,
    OpFlush    = 3'd4
  } pipe_op_e;

  typedef struct packed {
    pipe_op_e    kind;
    line_addr_t  addr;
    port_t       port;
    buf_idx_t    buf_idx;
    logic        write;
    logic        alloc;
    logic        own;
    logic        full;
    logic        owned_replay;
    logic        credit;
    logic        may_write;
    logic        may_merge;
    snp_slot_t   slot;
    h2d_req_op_e snp_op;
    sdb_idx_t    sdb_idx;
    trk_idx_t    trk;
    logic        go_err;
    mesi_e       go_state;
    logic        has_way;
    way_t        way;
    commit_idx_t commit_idx;
  } pipe_op_t;

  typedef struct packed {
    line_be_t be;
    line_t    data;
  } pipe_wdata_t;

  // ===========================================================================
  // Forwards
  // ===========================================================================

  // a tag write always installs the writer's own line in its way
  typedef struct packed {
    logic       valid;
    set_t       set;
    way_t       way;
    line_addr_t addr;
    logic       inrange;
  } tag_fwd_t;

  typedef struct packed {
    logic       valid;
    set_t       set;
    state_row_t row;
  } state_fwd_t;

  typedef struct packed {
    logic     valid;
    set_t     set;
    way_t     way;
    vic_idx_t idx;
    mesi_e    state;
  } vic_fwd_t;

  // T1 result seen by T2
  typedef struct packed {
    logic [NumWays-1:0] hit;
    tag_row_t           tags;
    state_row_t         state;
    logic [NumWays-1:0] inrange;
    logic               op_inrange;
    vb_search_t         vb;
  } t2_view_t;

  // T2 decision taken up by the port and snoop answers
  typedef struct packed {
    logic        refuse;
    logic        line_out;
    logic        done;
    logic        done_err;
    logic        busy_freed;
    logic        snp_valid;
    logic        snp_answer;
    logic        snp_park;
    d2h_rsp_op_e snp_rsp;
    logic        snp_data;
    logic        snp_victim;
    trk_idx_t    head;
  } t2_outcome_t;

  // ===========================================================================
  // Snoop table
  // ===========================================================================

  typedef struct packed {
    d2h_rsp_op_e rsp;
    mesi_e       next;
    logic        data;
  } snp_answer_t;

  function automatic snp_answer_t snoop_answer(mesi_e state, h2d_req_op_e opcode);
    snp_answer_t answer;
    answer.rsp  = RspIHitI;
    answer.next = state;
    answer.data = (state == MesiM);
    if (state != MesiI) begin
      unique case (opcode)
        SnpData: begin
          answer.rsp  = (state == MesiM) ? RspSFwdM : RspSHitSE;
          answer.next = MesiS;
        end
        SnpInv: begin
          answer.rsp  = (state == MesiM) ? RspIFwdM : RspIHitSE;
          answer.next = MesiI;
        end
        default: begin
          answer.rsp = (state == MesiM) ? RspVFwdV : RspVHitV;
        end
      endcase
    end
    return answer;
  endfunction

  // ===========================================================================
  // Tree pLRU
  // ===========================================================================

  // Node n has children 2n+1 (lower ways) and 2n+2. A bit of 0 sends the
  // victim walk to the lower half.
  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] bits, way_t way);
    logic [PlruW-1:0] next;
    int unsigned      node;
    next = bits;
    node = 0;
    for (int level = 0; level < PlruDepth; level++) begin
      next[node] = ~way[PlruDepth-1-level];
      node       = 2 * node + 1 + 32'(way[PlruDepth-1-level]);
    end
    return next;
  endfunction

  // Walk from the root and turn away from a subtree whose ways are all
  // blocked. Returns valid=0 when every way is blocked.
  function automatic logic [WayW:0] plru_victim(logic [PlruW-1:0] bits,
                                                logic [NumWays-1:0] blocked);
    logic [2*NumWays-2:0] open;
    int unsigned          node;
    logic                 upper;
    way_t                 way;
    for (int leaf = 0; leaf < NumWays; leaf++) begin
      open[PlruW+leaf] = ~blocked[leaf];
    end
    for (int n = PlruW - 1; n >= 0; n--) begin
      open[n] = open[2*n+1] | open[2*n+2];
    end
    node = 0;
    way  = '0;
    for (int level = 0; level < PlruDepth; level++) begin
      upper = bits[node] ? open[2*node+2] : ~open[2*node+1];
      way[PlruDepth-1-level] = upper;
      node = 2 * node + 1 + 32'(upper);
    end
    return {open[0], way};
  endfunction

endpackage

// =============================================================================
// hwd_pkg.sv : parameters, message structs and enums
// =============================================================================

package hwd_pkg;

  // ===========================================================================
  // Size configuration
  // ===========================================================================

  // HWD_SMALL shrinks every array and queue that does not set a line, port or
  // message width, for block proofs and quick layout runs.
`ifdef HWD_SMALL
  localparam int unsigned NumSets      = 4;
  localparam int unsigned NumWays      = 4;
  localparam int unsigned TrkPerBank   = 4;
  localparam int unsigned NumVictims   = 4;
  localparam int unsigned NumSnpSlots  = 4;
  localparam int unsigned RdBufLines   = 8;
  localparam int unsigned WrBufLines   = 8;
  localparam int unsigned CommitDepth  = 4;
  localparam int unsigned H2dReqDepth  = 8;
  localparam int unsigned H2dRspDepth  = 8;
  localparam int unsigned H2dLaneDepth = 8;
`else
  localparam int unsigned NumSets      = 256;
  localparam int unsigned NumWays      = 16;
  localparam int unsigned TrkPerBank   = 64;
  localparam int unsigned NumVictims   = 16;
  localparam int unsigned NumSnpSlots  = 32;
  localparam int unsigned RdBufLines   = 64;
  localparam int unsigned WrBufLines   = 64;
  localparam int unsigned CommitDepth  = 16;
  localparam int unsigned H2dReqDepth  = 32;
  localparam int unsigned H2dRspDepth  = 32;
  localparam int unsigned H2dLaneDepth = 32;
`endif

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned NumPorts     = 4;
  localparam int unsigned NumBanks     = 4;
  localparam int unsigned NumDataLanes = 2;

  localparam int unsigned AddrW     = 52;
  localparam int unsigned LineOffW  = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffW;
  localparam int unsigned PortW     = $clog2(NumPorts);
  localparam int unsigned BankW     = $clog2(NumBanks);
  localparam int unsigned SetW      = $clog2(NumSets);
  localparam int unsigned WayW      = $clog2(NumWays);
  localparam int unsigned TagW      = LineAddrW - BankW - SetW;
  localparam int unsigned LaneW     = $clog2(NumDataLanes);

  localparam int unsigned LineBytes = 64;
  localparam int unsigned HalfBytes = 32;
  localparam int unsigned LineW     = 8 * LineBytes;
  localparam int unsigned HalfW     = 8 * HalfBytes;

  // ===========================================================================
  // Trackers, snoop slots, victim buffer, port buffers
  // ===========================================================================

  localparam int unsigned TrkIdxW      = $clog2(TrkPerBank);
  localparam int unsigned NumTrk       = NumBanks * TrkPerBank;
  localparam int unsigned VicIdxW      = $clog2(NumVictims);
  localparam int unsigned CqidW        = 9;

  // The H2D routing tells victim CQIDs by their top bit, so the victims start
  // there in every size configuration.
  localparam int unsigned VicCqidBase  = 1 << (CqidW - 1);

  localparam int unsigned SnpSlotW     = $clog2(NumSnpSlots);
  localparam int unsigned SnpDataLines = NumSnpSlots;
  localparam int unsigned SnpDataIdxW  = $clog2(SnpDataLines);
  // A quarter of the slots, which keeps the backlog meaningful at every size.
  localparam int unsigned SnpBacklog   = NumSnpSlots / 4;
  localparam int unsigned UqidW        = 12;

  localparam int unsigned BufIdxW    = $clog2((RdBufLines > WrBufLines) ? RdBufLines : WrBufLines);
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned LandDepth  = 2;
  localparam int unsigned CommitIdxW = $clog2(CommitDepth);

  // ===========================================================================
  // Channel FIFOs and link credits
  // ===========================================================================

  localparam int unsigned CreditW = 8;

  // ===========================================================================
  // AXI4
  // ===========================================================================

  localparam int unsigned AxiIdW   = 4;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiLenW  = 8;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    axi_burst_e         burst;
    logic               lock;
    logic [3:0]         cache;
    logic [2:0]         prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    axi_resp_e           resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    axi_resp_e         resp;
  } axi_b_t;

  // ===========================================================================
  // Common field types
  // ===========================================================================

  typedef logic [LineAddrW-1:0]   line_addr_t;
  typedef logic [TagW-1:0]        tag_t;
  typedef logic [SetW-1:0]        set_t;
  typedef logic [BankW-1:0]       bank_t;
  typedef logic [WayW-1:0]        way_t;
  typedef logic [PortW-1:0]       port_t;
  typedef logic [TrkIdxW-1:0]     trk_idx_t;
  typedef logic [VicIdxW-1:0]     vic_idx_t;
  typedef logic [SnpSlotW-1:0]    snp_slot_t;
  typedef logic [SnpDataIdxW-1:0] sdb_idx_t;
  typedef logic [CqidW-1:0]       cqid_t;
  typedef logic [UqidW-1:0]       uqid_t;
  typedef logic [BufIdxW-1:0]     buf_idx_t;
  typedef logic [CommitIdxW-1:0]  commit_idx_t;
  typedef logic [LineW-1:0]       line_t;
  typedef logic [HalfW-1:0]       half_t;
  typedef logic [LineBytes-1:0]   line_be_t;

  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  // ===========================================================================
  // CXL.cache opcodes
  // ===========================================================================

  typedef enum logic [2:0] {
    D2hRdCurr      = 3'd1,
    D2hRdShared    = 3'd2,
    D2hRdOwn       = 3'd3,
    D2hRdOwnNoData = 3'd4,
    D2hCleanEvict  = 3'd5,
    D2hDirtyEvict  = 3'd6
  } d2h_req_op_e;

  typedef enum logic [2:0] {
    RspIHitI  = 3'd0,
    RspVHitV  = 3'd1,
    RspIHitSE = 3'd2,
    RspSHitSE = 3'd3,
    RspSFwdM  = 3'd4,
    RspIFwdM  = 3'd5,
    RspVFwdV  = 3'd6
  } d2h_rsp_op_e;

  typedef enum logic [1:0] {
    SnpData = 2'd0,
    SnpInv  = 2'd1,
    SnpCur  = 2'd2
  } h2d_req_op_e;

  typedef enum logic [1:0] {
    H2dGo        = 2'd0,
    H2dWritePull = 2'd1,
    H2dCmp       = 2'd2
  } h2d_rsp_op_e;

  // ===========================================================================
  // CXL.cache messages
  // ===========================================================================

  typedef struct packed {
    d2h_req_op_e opcode;
    cqid_t       cqid;
    line_addr_t  addr;
  } d2h_req_t;

  typedef struct packed {
    d2h_rsp_op_e opcode;
    uqid_t       uqid;
  } d2h_rsp_t;

  typedef struct packed {
    uqid_t    uqid;
    line_be_t be;
    line_t    data;
  } d2h_data_t;

  typedef struct packed {
    h2d_req_op_e opcode;
    uqid_t       uqid;
    line_addr_t  addr;
  } h2d_req_t;

  typedef struct packed {
    h2d_rsp_op_e opcode;
    mesi_e       state;
    cqid_t       cqid;
    uqid_t       uqid;
  } h2d_rsp_t;

  typedef struct packed {
    cqid_t cqid;
    logic  half;
    half_t data;
  } h2d_data_t;

  // ===========================================================================
  // Port block and bank pipeline
  // ===========================================================================

  // line request, one per line of a burst
  typedef struct packed {
    logic       write;
    logic       alloc;
    logic       own;
    logic       full;
    buf_idx_t   buf_idx;
    line_addr_t addr;
    line_be_t   be;
    line_t      data;
  } port_req_t;

  // T2 decision on a port request
  typedef struct packed {
    logic     write;
    logic     refused;
    buf_idx_t buf_idx;
  } bank_ack_t;

  // request finished, data may land before or after
  typedef struct packed {
    logic     write;
    logic     err;
    buf_idx_t buf_idx;
  } bank_done_t;

  // ===========================================================================
  // Data array
  // ===========================================================================

  typedef enum logic [1:0] {
    DataRead  = 2'd0,
    DataWrite = 2'd1,
    DataMerge = 2'd2
  } data_op_e;

  typedef enum logic [2:0] {
    DstNone   = 3'd0,
    DstPort   = 3'd1,
    DstSnoop  = 3'd2,
    DstVictim = 3'd3,
    DstHost   = 3'd4
  } data_dst_e;

  // D1 access, issued from T2
  typedef struct packed {
    data_op_e    op;
    set_t        set;
    way_t        way;
    logic        use_commit;
    commit_idx_t commit_idx;
    data_dst_e   dst;
    port_t       port;
    buf_idx_t    buf_idx;
    sdb_idx_t    sdb_idx;
    vic_idx_t    vic_idx;
    trk_idx_t    host_idx;
    line_be_t    be;
    line_t       data;
  } data_op_t;

  // D2 line out
  typedef struct packed {
    data_dst_e dst;
    port_t     port;
    buf_idx_t  buf_idx;
    sdb_idx_t  sdb_idx;
    vic_idx_t  vic_idx;
    line_t     data;
  } data_out_t;

  // H2D Data half on its way into a way
  // a write tracker's half goes to the host half array, others to the way
  typedef struct packed {
    logic     write;
    set_t     set;
    way_t     way;
    trk_idx_t trk;
    logic     half;
    half_t    data;
  } fill_half_t;

  typedef struct packed {
    trk_idx_t trk;
    logic     half;
  } fill_done_t;

  // write line asked for again, into a named commit line
  typedef struct packed {
    logic        urgent;
    buf_idx_t    buf_idx;
    commit_idx_t commit_idx;
  } resend_req_t;

  // write line sent again for its commit
  typedef struct packed {
    commit_idx_t commit_idx;
    line_be_t    be;
    line_t       data;
  } resend_line_t;

  // H2D Data half on its way into a read buffer
  typedef struct packed {
    port_t    port;
    buf_idx_t buf_idx;
    logic     half;
    half_t    data;
  } rb_fill_t;

  // ===========================================================================
  // Tracker slice
  // ===========================================================================

  typedef enum logic [2:0] {
    TrkFree     = 3'd0,
    TrkChained  = 3'd1,
    TrkVbWait   = 3'd2,
    TrkReady    = 3'd3,
    TrkIssued   = 3'd4,
    TrkReplay   = 3'd5,
    TrkCommit   = 3'd6,
    TrkComplete = 3'd7
  } trk_state_e;

  // T2 allocation
  typedef struct packed {
    trk_idx_t    idx;
    d2h_req_op_e opcode;
    logic        issue;
    line_addr_t  addr;
    logic        has_way;
    way_t        way;
    logic        write;
    logic        full;
    port_t       port;
    buf_idx_t    buf_idx;
    logic        chained;
    trk_idx_t    head;
    logic        vb_wait;
    vic_idx_t    vb_idx;
    logic        rdcurr_wait;
    trk_idx_t    rdcurr_idx;
  } trk_alloc_t;

  typedef enum logic [1:0] {
    TrkOpComplete = 2'd0,
    TrkOpReplay   = 2'd1
  } trk_op_e;

  // tracker op offered to the arbiter
  typedef struct packed {
    trk_op_e     kind;
    logic        urgent;
    trk_idx_t    idx;
    d2h_req_op_e opcode;
    mesi_e       go_state;
    logic        go_err;
    line_addr_t  addr;
    logic        has_way;
    way_t        way;
    logic        write;
    logic        full;
    logic        owned_replay;
    port_t       port;
    buf_idx_t    buf_idx;
    commit_idx_t commit_idx;
  } trk_op_t;

  // T2 replay outcome
  typedef enum logic {
    ReplayIssue = 1'b0,
    ReplayOwned = 1'b1
  } replay_e;

  typedef struct packed {
    trk_idx_t    idx;
    replay_e     outcome;
    d2h_req_op_e opcode;
  } trk_replay_t;

  // T2 lookup of a chain head, or of a completing tracker
  typedef struct packed {
    logic        live;
    logic        owned;
    logic        succ_valid;
    trk_idx_t    succ;
    logic        parked;
    snp_slot_t   snp_slot;
    h2d_req_op_e snp_op;
  } trk_status_t;

  // T2 park of a snoop on an owning head
  typedef struct packed {
    trk_idx_t    idx;
    snp_slot_t   slot;
    h2d_req_op_e opcode;
  } trk_park_t;

  // ===========================================================================
  // Victim buffer
  // ===========================================================================

  typedef struct packed {
    logic     hit;
    vic_idx_t idx;
    mesi_e    state;
    logic     pulled;
    logic     taken;
  } vb_search_t;

  typedef struct packed {
    line_addr_t addr;
    mesi_e      state;
  } vb_alloc_t;

  typedef struct packed {
    vic_idx_t    idx;
    h2d_req_op_e opcode;
  } vb_snoop_t;

  typedef struct packed {
    logic  valid;
    line_t data;
  } vb_line_t;

  // ===========================================================================
  // Snoop engine
  // ===========================================================================

  typedef struct packed {
    snp_slot_t   slot;
    h2d_req_op_e opcode;
    line_addr_t  addr;
    sdb_idx_t    sdb_idx;
  } snp_op_t;

  typedef struct packed {
    snp_slot_t   slot;
    logic        park;
    trk_idx_t    trk;
    d2h_rsp_op_e rsp;
    logic        data;
    logic        from_victim;
    vic_idx_t    vic_idx;
  } snp_result_t;

  // ===========================================================================
  // Flush
  // ===========================================================================

  typedef struct packed {
    set_t set;
    logic clean;
  } flush_result_t;

  typedef struct packed {
    logic       active;
    logic       all;
    line_addr_t base;
    line_addr_t limit;
  } flush_range_t;

  // ===========================================================================
  // Error log
  // ===========================================================================

  typedef enum logic [3:0] {
    ErrRspCqid    = 4'd0,
    ErrDataCqid   = 4'd1,
    ErrDupGo      = 4'd2,
    ErrDupHalf    = 4'd3,
    ErrDataNone   = 4'd4,
    ErrGoState    = 4'd5,
    ErrPullOrder  = 4'd6,
    ErrCmpOrder   = 4'd7,
    ErrSnpDup     = 4'd8,
    ErrReqCredit  = 4'd9,
    ErrRspCredit  = 4'd10,
    ErrDataCredit = 4'd11
  } err_class_e;

  localparam int unsigned NumErrClasses = 12;

  typedef struct packed {
    logic       valid;
    err_class_e cls;
    cqid_t      cqid;
    uqid_t      uqid;
  } err_evt_t;

  localparam int unsigned ErrPerSlice = 1 + NumDataLanes;
  localparam int unsigned NumErrSrc   = NumBanks * ErrPerSlice + 2;

  // ===========================================================================
  // APB register map
  // ===========================================================================

  localparam int unsigned ApbAddrW = 12;

  localparam logic [ApbAddrW-1:0] RegId          = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion     = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus      = 12'h008;
  localparam logic [ApbAddrW-1:0] RegOccTrk      = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegOccSnpVb    = 12'h010;
  localparam logic [ApbAddrW-1:0] RegFlushBaseLo = 12'h020;
  localparam logic [ApbAddrW-1:0] RegFlushBaseHi = 12'h024;
  localparam logic [ApbAddrW-1:0] RegFlushLimLo  = 12'h028;
  localparam logic [ApbAddrW-1:0] RegFlushLimHi  = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegFlushCtrl   = 12'h030;
  localparam logic [ApbAddrW-1:0] RegFlushStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrStatus   = 12'h040;
  localparam logic [ApbAddrW-1:0] RegErrFirst    = 12'h044;
  localparam logic [ApbAddrW-1:0] RegErrFirstId  = 12'h048;
  localparam logic [ApbAddrW-1:0] RegErrCount    = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable   = 12'h050;
  localparam logic [ApbAddrW-1:0] RegIrqStatus   = 12'h054;
  localparam logic [ApbAddrW-1:0] RegPortCtrl    = 12'h060;

  localparam logic [31:0] IdValue      = 32'h4844_434F;
  localparam logic [31:0] VersionValue = 32'h0001_0100;

  localparam int unsigned IrqErr   = 0;
  localparam int unsigned IrqFlush = 1;

  // ===========================================================================
  // Address fields
  // ===========================================================================

  function automatic bank_t addr_bank(line_addr_t addr);
    return addr[BankW-1:0];
  endfunction

  function automatic set_t addr_set(line_addr_t addr);
    return addr[BankW+:SetW];
  endfunction

  function automatic tag_t addr_tag(line_addr_t addr);
    return addr[BankW+SetW+:TagW];
  endfunction

endpackage

// =============================================================================
// hwd_axi_pkg.sv : port block sizes, records and beat helpers
// =============================================================================

package hwd_axi_pkg;

  import hwd_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NumIds      = 1 << AxiIdW;
  // a port never holds more write bursts than its write buffer has lines
  localparam int unsigned WrBursts    = (WrBufLines < 32) ? WrBufLines : 32;
  localparam int unsigned BurstIdxW   = $clog2(WrBursts);
  localparam int unsigned BankQDepth  = 4;
  localparam int unsigned RQueueDepth = 3;
  localparam int unsigned FillLand    = 4;
  localparam int unsigned BeatCntW    = AxiLenW + 1;
  localparam int unsigned LineCntW    = $clog2(WrBufLines) + 1;

  typedef logic [AxiIdW-1:0]    axi_id_t;
  typedef logic [BurstIdxW-1:0] burst_idx_t;
  typedef logic [LineOffW-1:0]  line_off_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  // line request waiting for its bank
  typedef struct packed {
    logic       write;
    logic       alloc;
    logic       own;
    buf_idx_t   buf_idx;
    line_addr_t addr;
  } line_req_t;

  // accepted AR with the ownership mode of its port at acceptance
  typedef struct packed {
    logic    own;
    axi_ax_t ax;
  } ar_entry_t;

  // beat layout of one read line
  typedef struct packed {
    axi_id_t            id;
    line_off_t          offset;
    logic [2:0]         size;
    line_off_t          wrap_mask;
    logic [AxiLenW-1:0] beats;
    logic               last;
  } rd_line_t;

  typedef enum logic [1:0] {
    RetryWait = 2'd0,
    RetryPend = 2'd1,
    RetryFly  = 2'd2
  } retry_state_e;

  typedef struct packed {
    line_req_t    req;
    retry_state_e state;
  } retry_entry_t;

  // accepted by the bank, ack not yet seen
  typedef struct packed {
    line_req_t req;
    logic      from_retry;
    logic      kicked;
  } flight_t;

  // D2 line waiting for the read buffer
  typedef struct packed {
    buf_idx_t buf_idx;
    line_t    data;
  } land_line_t;

  // beat between the read buffer and the R register
  typedef struct packed {
    axi_id_t id;
    logic    half;
    logic    last;
    logic    err;
    logic    bypass;
  } r_beat_t;

  // ===========================================================================
  // Beat offsets
  // ===========================================================================

  // offset of the beat after `offset`, wrapping inside wrap_mask
  function automatic line_off_t next_offset(line_off_t offset, logic [2:0] size,
                                            line_off_t wrap_mask);
    line_off_t step;
    line_off_t aligned;
    step    = line_off_t'(1) << size;
    aligned = offset & ~(step - line_off_t'(1));
    return (aligned & ~wrap_mask) | ((aligned + step) & wrap_mask);
  endfunction

endpackage

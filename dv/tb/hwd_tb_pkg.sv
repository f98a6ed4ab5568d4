// =============================================================================
// hwd_tb_pkg.sv : testbench types, error count and model imports
// =============================================================================

package hwd_tb_pkg;
  import hwd_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void ref_reset();
  import "DPI-C" function int ref_error_count();
  import "DPI-C" function void ref_init_line(input longint line, output bit [LineW-1:0] data);
  import "DPI-C" function int ref_wr_open();
  import "DPI-C" function void ref_wr_bytes(input int handle, input longint line,
                                            input longint mask, input bit [LineW-1:0] data,
                                            input longint t);
  import "DPI-C" function void ref_wr_close(input int handle, input longint t, input int ok);
  import "DPI-C" function void ref_host_write(input longint line, input longint mask,
                                              input bit [LineW-1:0] data, input longint t);
  import "DPI-C" function int ref_check(input longint line, input longint mask,
                                        input bit [LineW-1:0] data, input longint start,
                                        input longint finish);
  import "DPI-C" function void ref_d2h_req(input int cqid, input int op, input longint line,
                                           input longint t);
  import "DPI-C" function void ref_go(input int cqid, input int state, input int host_dir,
                                      input longint t);
  import "DPI-C" function void ref_req_done(input int cqid, input longint t);
  import "DPI-C" function void ref_writepull(input int cqid, input longint t);
  import "DPI-C" function void ref_evict_data(input int cqid, input longint be,
                                              input bit [LineW-1:0] data, input longint t);
  import "DPI-C" function void ref_cmp(input int cqid, input longint t);
  import "DPI-C" function void ref_snoop(input int uqid, input int op, input longint line,
                                         input longint t);
  import "DPI-C" function int ref_snoop_rsp(input int uqid, input int rsp, input longint t);
  import "DPI-C" function void ref_snoop_data(input int uqid, input longint be,
                                              input bit [LineW-1:0] data, input longint t);
  import "DPI-C" function int ref_final();
  import "DPI-C" function void ref_rebase(input longint t);
  import "DPI-C" function void ref_rebase_line(input longint line, input bit [LineW-1:0] data,
                                               input longint t);

  // ===========================================================================
  // Host directory
  // ===========================================================================

  localparam int DirI  = 0;
  localparam int DirS  = 1;
  localparam int DirEm = 2;

  // ===========================================================================
  // Test status
  // ===========================================================================

  int unsigned error_count;
  longint      cycle;
  longint      last_progress;
  string       first_error;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count == 1) first_error = msg;
    if (error_count <= 20) $display("[%0d] TB ERROR: %s", cycle, msg);
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // ===========================================================================
  // AXI burst
  // ===========================================================================

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint            addr;
    int                len;
    int                size;
    axi_burst_e        burst;
    logic [3:0]        cache;
    bit                write;
  } burst_t;

  // byte address and lane mask of beat `beat`, per the AXI4 burst rules
  function automatic longint beat_addr(burst_t b, int beat);
    longint nbytes  = longint'(1) << b.size;
    longint aligned = (b.addr / nbytes) * nbytes;
    longint span    = nbytes * (b.len + 1);
    longint lower;
    case (b.burst)
      AxiBurstFixed: return b.addr;
      AxiBurstWrap: begin
        lower = (b.addr / span) * span;
        return lower + ((b.addr - lower + beat * nbytes) % span);
      end
      default: return (beat == 0) ? b.addr : aligned + beat * nbytes;
    endcase
  endfunction

  function automatic logic [AxiStrbW-1:0] beat_lanes(burst_t b, int beat);
    longint nbytes  = longint'(1) << b.size;
    longint addr    = beat_addr(b, beat);
    longint aligned = (addr / nbytes) * nbytes;
    int     low     = int'(addr % AxiStrbW);
    int     high    = int'((aligned + nbytes - 1) % AxiStrbW);
    logic [AxiStrbW-1:0] lanes = '0;
    for (int i = 0; i < AxiStrbW; i++) lanes[i] = (i >= low) && (i <= high);
    return lanes;
  endfunction

  // beat data placed at its position in the line
  function automatic longint beat_line_mask(burst_t b, int beat, logic [AxiStrbW-1:0] strb);
    longint addr = beat_addr(b, beat);
    longint mask = longint'(strb);
    return addr[LineOffW-1] ? (mask << 32) : mask;
  endfunction

  function automatic bit [LineW-1:0] beat_line_data(burst_t b, int beat,
                                                   logic [AxiDataW-1:0] data);
    longint addr = beat_addr(b, beat);
    bit [LineW-1:0] line = '0;
    if (addr[LineOffW-1]) line[HalfW+:HalfW] = data;
    else line[0+:HalfW] = data;
    return line;
  endfunction

  function automatic longint line_of(longint addr);
    return addr >>> LineOffW;
  endfunction

  // Tests name sets of the full-size cache. A set past the configured count
  // wraps onto a real set and moves its lines to a tag above SetFoldShift,
  // so the lines a test names stay distinct in the small configuration.
  localparam int SetFoldShift = 16;

  // line address of way-sharing line `k` in bank `bank`, set `set`
  function automatic longint set_line(int bank, int set, int k);
    longint tag = longint'(k + 1) + (longint'(set / NumSets) << SetFoldShift);
    return (tag << (BankW + SetW)) | (longint'(set % NumSets) << BankW) | longint'(bank);
  endfunction

endpackage

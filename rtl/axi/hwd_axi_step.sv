// =============================================================================
// hwd_axi_step.sv : beats of one burst line and the next line
// =============================================================================

module hwd_axi_step
  import hwd_pkg::*;
(
  input  logic [AddrW-1:0]    addr_i,
  input  logic [AxiLenW:0]    left_i,
  input  logic [2:0]          size_i,
  input  axi_burst_e          burst_i,
  input  logic [3:0]          wrap_len_i,
  output logic [AxiLenW:0]    beats_o,
  output logic [LineOffW-1:0] wrap_mask_o,
  output logic [AddrW-1:0]    next_addr_o
);

  // ===========================================================================
  // Beat and wrap sizes
  // ===========================================================================

  localparam int unsigned MaxSize    = $clog2(AxiStrbW);
  localparam int unsigned WrapBytesW = 10;
  localparam int unsigned SpanW      = LineOffW + 1;
  localparam int unsigned RegionW    = 3;
  localparam int unsigned PageLineW  = 6;

  logic [2:0]            size;
  logic [WrapBytesW-1:0] wrap_bytes;
  logic                  line_wrap;
  logic [LineOffW-1:0]   size_mask;
  logic [LineOffW-1:0]   offset;
  logic [SpanW-1:0]      span;
  logic [LineAddrW-1:0]  line;
  logic [LineAddrW-1:0]  next_line;
  logic [RegionW-1:0]    region_mask;
  logic [RegionW-1:0]    region_step;

  // a size above the bus width is treated as the bus width
  assign size       = (size_i > 3'(MaxSize)) ? 3'(MaxSize) : size_i;
  assign wrap_bytes = WrapBytesW'(5'(wrap_len_i) + 5'd1) << size;
  assign line_wrap  = (burst_i == AxiBurstWrap) && (wrap_bytes <= WrapBytesW'(LineBytes));
  assign size_mask  = LineOffW'((SpanW'(1) << size) - SpanW'(1));
  assign offset     = addr_i[LineOffW-1:0] & ~size_mask;
  assign span       = (SpanW'(LineBytes) - SpanW'(offset)) >> size;

  // ===========================================================================
  // Beats in this line
  // ===========================================================================

  always_comb begin
    if ((burst_i == AxiBurstFixed) || line_wrap) begin
      beats_o = left_i;
    end else if (left_i < (AxiLenW + 1)'(span)) begin
      beats_o = left_i;
    end else begin
      beats_o = (AxiLenW + 1)'(span);
    end
  end

  always_comb begin
    if (burst_i == AxiBurstFixed) begin
      wrap_mask_o = '0;
    end else if (line_wrap) begin
      wrap_mask_o = LineOffW'(wrap_bytes - WrapBytesW'(1));
    end else begin
      wrap_mask_o = '1;
    end
  end

  // ===========================================================================
  // Next line
  // ===========================================================================

  // INCR stays inside its 4 KiB page, WRAP inside its region of 2 to 8 lines
  assign line        = addr_i[AddrW-1:LineOffW];
  assign region_mask = RegionW'((wrap_bytes >> LineOffW) - WrapBytesW'(1));
  assign region_step = line[RegionW-1:0] + RegionW'(1);

  always_comb begin
    next_line = line;
    if (burst_i == AxiBurstWrap) begin
      next_line[RegionW-1:0] = (line[RegionW-1:0] & ~region_mask) | (region_step & region_mask);
    end else if (burst_i == AxiBurstIncr) begin
      next_line[PageLineW-1:0] = line[PageLineW-1:0] + PageLineW'(1);
    end
  end

  assign next_addr_o = {next_line, LineOffW'(0)};

endmodule

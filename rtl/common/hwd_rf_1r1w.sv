// =============================================================================
// hwd_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

module hwd_rf_1r1w #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] wmask_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = (Depth % 128 == 0) ? 128 : 64;
  localparam int unsigned Rows       = Depth / MacroDepth;
  localparam int unsigned Cols       = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadW       = Cols * MacroWidth;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned RowW       = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit          UseMacro   = (Depth * Width > 4096);

  if (UseMacro) begin : g_macro
    logic [PadW-1:0]            wdata_pad;
    logic [PadW-1:0]            wmask_pad;
    logic [Rows-1:0][PadW-1:0]  rdata_row;
    logic [RowW-1:0]            rrow_q;

    assign wdata_pad = PadW'(wdata_i);
    assign wmask_pad = PadW'(wmask_i);
    assign rdata_o   = rdata_row[rrow_q][Width-1:0];

    // row select follows the registered read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= (Rows > 1) ? RowW'(raddr_i >> MacroAddrW) : '0;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we_i && ((Rows == 1) || (32'(waddr_i >> MacroAddrW) == r));
      assign ren = re_i && ((Rows == 1) || (32'(raddr_i >> MacroAddrW) == r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 128) begin : g_128
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (ren),
            .raddr_in  (raddr_i[MacroAddrW-1:0]),
            .rdata_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
            .wen_in    (wen),
            .waddr_in  (waddr_i[MacroAddrW-1:0]),
            .wdata_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in  (wmask_pad[c*MacroWidth+:MacroWidth])
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (ren),
            .raddr_in  (raddr_i[MacroAddrW-1:0]),
            .rdata_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
            .wen_in    (wen),
            .waddr_in  (waddr_i[MacroAddrW-1:0]),
            .wdata_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in  (wmask_pad[c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  end else begin : g_flop
    logic [Width-1:0] mem_q [Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (wdata_i & wmask_i) | (mem_q[waddr_i] & ~wmask_i);
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

endmodule

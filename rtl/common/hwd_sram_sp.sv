// =============================================================================
// hwd_sram_sp.sv : single-port RAM wrapper
// =============================================================================

module hwd_sram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             ce_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned Tiles      = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadW       = Tiles * MacroWidth;
  localparam bit          UseMacro   = (Depth * Width > 4096);

  if (UseMacro) begin : g_macro
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] rdata_pad;

    assign wdata_pad = PadW'(wdata_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      fakeram7_256x256 u_macro (
        .clk     (clk_i),
        .ce_in   (ce_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_pad[t*MacroWidth+:MacroWidth]),
        .rd_out  (rdata_pad[t*MacroWidth+:MacroWidth])
      );
    end

    initial begin
      if (Depth != MacroDepth) begin
        $fatal(1, "hwd_sram_sp: depth %0d has no macro", Depth);
      end
    end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  end else begin : g_flop
    logic [Width-1:0] mem_q [Depth];

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule

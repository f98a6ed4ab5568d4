// =============================================================================
// hwd_gls_seq_cells.v : ASAP7 flops and latches for Verilator
// =============================================================================

// The sequential UDPs of the library models are evaluated out of order in
// the Verilator model, so a flop can take the value that its driving flop
// takes at the same clock edge. These models replace the library's
// sequential file in the Verilator builds and keep its pins and polarities.
// Icarus keeps the library models, which also carry X.

`timescale 1ns / 10ps

// -----------------------------------------------------------------------------
// Flops with asynchronous set and reset
// -----------------------------------------------------------------------------

// Set wins when both are asserted, as in the library table.
module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule

// -----------------------------------------------------------------------------
// Rising edge flops
// -----------------------------------------------------------------------------

module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFHQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFHQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(posedge CLK) begin
    Q <= D;
  end
endmodule

// -----------------------------------------------------------------------------
// Falling edge flops
// -----------------------------------------------------------------------------

module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) begin
    QN <= ~D;
  end
endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(negedge CLK) begin
    Q <= D;
  end
endmodule

// -----------------------------------------------------------------------------
// Latches
// -----------------------------------------------------------------------------

module DHLx1_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DHLx2_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DHLx3_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx1_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx2_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx3_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

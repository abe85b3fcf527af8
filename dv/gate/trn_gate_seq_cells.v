// ASAP7 sequential cell models for Verilator

// The platform models of these cells take their inputs through the delayed
// nets of their timing checks, which Verilator leaves undriven, so the gate
// build uses these plain models in their place.

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) Q <= D;
endmodule

// Set wins over reset, as in the platform model
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end
endmodule

module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);
  output wire GCLK;
  input wire ENA;
  input wire SE;
  input wire CLK;

  reg enable;

  // Hold the enable while the clock is high
  always @(CLK or ENA or SE) begin
    if (!CLK) enable = ENA || SE;
  end

  assign GCLK = CLK && enable;
endmodule

// Clock gate

module trn_clk_gate (
    clk,
    enable,
    clk_gated
);

  input wire clk;
  input wire enable;
  output wire clk_gated;

`ifdef TRN_ASAP7
  ICGx1_ASAP7_75t_R icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(clk_gated)
  );
`else
  reg enable_latch;

  // Hold the enable while the clock is high
  always @(*) begin
    if (!clk) begin
      enable_latch = enable;
    end
  end

  assign clk_gated = clk & enable_latch;
`endif

endmodule

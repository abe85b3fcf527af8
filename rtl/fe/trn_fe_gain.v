// Front-end digital gain, one rail

module trn_fe_gain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [32:0] d_s3,
    input  wire [ 7:0] dgain,
    output reg  [23:0] g_s4,
    output reg  [ 2:0] clip_s4
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer PW = TRN_FE_PROD_W + 1;

  reg signed [PW-1:0] product;
  reg signed [PW-1:0] shifted;
  reg [23:0] g_next;
  reg [2:0] clip_next;
  integer lane;

  // Multiply, round half up, clip to +-127
  always @* begin
    g_next = 24'd0;
    clip_next = 3'd0;
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      product = $signed(d_s3[lane*TRN_FE_D_W+:TRN_FE_D_W]) * $signed({1'b0, dgain});
      shifted = (product + 20'sd128) >>> 8;
      if (shifted > 20'sd127) begin
        g_next[lane*TRN_SMP_W+:TRN_SMP_W] = TRN_FE_OUT_MAX[7:0];
        clip_next[lane] = 1'b1;
      end else if (shifted < -20'sd127) begin
        g_next[lane*TRN_SMP_W+:TRN_SMP_W] = -TRN_FE_OUT_MAX[7:0];
        clip_next[lane] = 1'b1;
      end else begin
        g_next[lane*TRN_SMP_W+:TRN_SMP_W] = shifted[TRN_SMP_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_s4    <= 24'd0;
      clip_s4 <= 3'd0;
    end else begin
      g_s4    <= g_next;
      clip_s4 <= clip_next;
    end
  end

endmodule

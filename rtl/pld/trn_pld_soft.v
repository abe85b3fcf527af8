// Payload soft values and trellis steps

module trn_pld_soft (
    clk,
    rst_n,
    ctl_init,
    ctl_kill,
    wgt_shift,
    cmb_valid,
    cmb_re,
    cmb_number,
    vit_soft_valid,
    vit_soft_a,
    vit_soft_b
);

  `include "trn_defs.vh"
  `include "trn_pld_defs.vh"

  localparam integer NUMBER_W = TRN_PLD_STEP_W + 1;
  localparam signed [TRN_PLD_COMB_W-1:0] SOFT_MAX = 7;
  localparam signed [TRN_PLD_COMB_W-1:0] SOFT_MIN = -8;

  input wire clk;
  input wire rst_n;
  input wire ctl_init;
  input wire ctl_kill;
  input wire [TRN_PLD_SHIFT_W-1:0] wgt_shift;
  input wire cmb_valid;
  input wire [TRN_PLD_COMB_W-1:0] cmb_re;
  input wire [NUMBER_W-1:0] cmb_number;
  output reg vit_soft_valid;
  output reg [TRN_PLD_SOFT_W-1:0] vit_soft_a;
  output reg [TRN_PLD_SOFT_W-1:0] vit_soft_b;

  reg soft_valid;
  reg soft_odd;
  reg [TRN_PLD_SOFT_W-1:0] soft_value;
  reg [TRN_PLD_SOFT_W-1:0] soft_first;

  wire signed [TRN_PLD_COMB_W-1:0] scaled;
  wire [TRN_PLD_SOFT_W-1:0] clamped;
  wire unused_number;

  assign unused_number = ^cmb_number[NUMBER_W-1:1];

  // Scale the combiner output and clamp it to four bits
  assign scaled = $signed(cmb_re) >>> wgt_shift;
  assign clamped = (scaled > SOFT_MAX) ? SOFT_MAX[TRN_PLD_SOFT_W-1:0] :
      (scaled < SOFT_MIN) ? SOFT_MIN[TRN_PLD_SOFT_W-1:0] : scaled[TRN_PLD_SOFT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_valid <= 1'b0;
      soft_odd   <= 1'b0;
      soft_value <= {TRN_PLD_SOFT_W{1'b0}};
    end else begin
      soft_valid <= cmb_valid && !ctl_kill && !ctl_init;
      soft_odd   <= cmb_number[0];
      soft_value <= clamped;
    end
  end

  // Pair the coded bits a and b of each step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_first <= {TRN_PLD_SOFT_W{1'b0}};
      vit_soft_valid <= 1'b0;
      vit_soft_a <= {TRN_PLD_SOFT_W{1'b0}};
      vit_soft_b <= {TRN_PLD_SOFT_W{1'b0}};
    end else begin
      vit_soft_valid <= soft_valid && soft_odd && !ctl_kill && !ctl_init;
      if (soft_valid && !soft_odd) begin
        soft_first <= soft_value;
      end
      if (soft_valid && soft_odd) begin
        vit_soft_a <= soft_first;
        vit_soft_b <= soft_value;
      end
    end
  end

endmodule

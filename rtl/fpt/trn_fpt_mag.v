// Tap magnitudes

module trn_fpt_mag (
    clk,
    rst_n,
    grp_valid,
    grp_last,
    grp_base,
    grp_mask,
    grp_data,
    mag_valid,
    mag_last,
    mag_base,
    mag_mask,
    mag_data
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer DATA_W = TAPS * TRN_CIR_DATA_W;
  localparam integer ABS_W = TRN_CIR_W;
  localparam integer MAG_W = TRN_FPT_MAG_W;

  input wire clk;
  input wire rst_n;
  input wire grp_valid;
  input wire grp_last;
  input signed [POS_W-1:0] grp_base;
  input wire [TAPS-1:0] grp_mask;
  input wire [DATA_W-1:0] grp_data;
  output reg mag_valid;
  output reg mag_last;
  output reg signed [POS_W-1:0] mag_base;
  output reg [TAPS-1:0] mag_mask;
  output reg [TAPS*MAG_W-1:0] mag_data;

  reg abs_valid_s1;
  reg abs_last_s1;
  reg signed [POS_W-1:0] abs_base_s1;
  reg [TAPS-1:0] abs_mask_s1;
  reg [TAPS*ABS_W-1:0] abs_i_s1;
  reg [TAPS*ABS_W-1:0] abs_q_s1;

  reg [TAPS*ABS_W-1:0] abs_i;
  reg [TAPS*ABS_W-1:0] abs_q;
  reg [TAPS*MAG_W-1:0] mag_sum;
  reg [ABS_W-1:0] part_i;
  reg [ABS_W-1:0] part_q;

  integer lane;
  integer slot;

  // Fold each part to its absolute value
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      part_i = grp_data[lane*TRN_CIR_DATA_W+:ABS_W];
      part_q = grp_data[lane*TRN_CIR_DATA_W+ABS_W+:ABS_W];
      abs_i[lane*ABS_W+:ABS_W] = part_i[ABS_W-1] ? ~part_i + 1'b1 : part_i;
      abs_q[lane*ABS_W+:ABS_W] = part_q[ABS_W-1] ? ~part_q + 1'b1 : part_q;
    end
  end

  // Add the two parts
  always @* begin
    for (slot = 0; slot < TAPS; slot = slot + 1) begin
      mag_sum[slot*MAG_W+:MAG_W] = {1'b0, abs_i_s1[slot*ABS_W+:ABS_W]} +
          {1'b0, abs_q_s1[slot*ABS_W+:ABS_W]};
    end
  end

  // Stage controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_s1 <= 1'b0;
      abs_last_s1 <= 1'b0;
      abs_base_s1 <= {POS_W{1'b0}};
      abs_mask_s1 <= {TAPS{1'b0}};
      mag_valid <= 1'b0;
      mag_last <= 1'b0;
      mag_base <= {POS_W{1'b0}};
      mag_mask <= {TAPS{1'b0}};
    end else begin
      abs_valid_s1 <= grp_valid;
      abs_last_s1 <= grp_last;
      abs_base_s1 <= grp_base;
      abs_mask_s1 <= grp_mask;
      mag_valid <= abs_valid_s1;
      mag_last <= abs_last_s1;
      mag_base <= abs_base_s1;
      mag_mask <= abs_mask_s1;
    end
  end

  // Stage data
  always @(posedge clk) begin
    if (grp_valid) begin
      abs_i_s1 <= abs_i;
      abs_q_s1 <= abs_q;
    end
    if (abs_valid_s1) begin
      mag_data <= mag_sum;
    end
  end

endmodule

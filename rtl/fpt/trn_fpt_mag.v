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
  localparam integer Y_W = MAG_W + 1;
  localparam integer STEPS = TRN_FPT_MAG_STEPS;
  localparam integer SCALE = TRN_FPT_MAG_SCALE;
  localparam integer STAGES = STEPS + 1;

  input wire clk;
  input wire rst_n;
  input wire grp_valid;
  input wire grp_last;
  input signed [POS_W-1:0] grp_base;
  input wire [TAPS-1:0] grp_mask;
  input wire [DATA_W-1:0] grp_data;
  output wire mag_valid;
  output wire mag_last;
  output signed [POS_W-1:0] mag_base;
  output wire [TAPS-1:0] mag_mask;
  output wire [TAPS*MAG_W-1:0] mag_data;

  // Absolute values, then the folded and rotated vectors of every stage
  reg abs_valid_s1;
  reg abs_last_s1;
  reg signed [POS_W-1:0] abs_base_s1;
  reg [TAPS-1:0] abs_mask_s1;
  reg [TAPS*ABS_W-1:0] abs_i_s1;
  reg [TAPS*ABS_W-1:0] abs_q_s1;
  reg [STAGES-1:0] vec_valid;
  reg [STAGES-1:0] vec_last;
  reg [STAGES*POS_W-1:0] vec_base;
  reg [STAGES*TAPS-1:0] vec_mask;
  reg [STAGES*TAPS*MAG_W-1:0] vec_x;
  reg [STAGES*TAPS*Y_W-1:0] vec_y;

  reg [TAPS*ABS_W-1:0] abs_i;
  reg [TAPS*ABS_W-1:0] abs_q;
  reg [TAPS*MAG_W-1:0] fold_x;
  reg [TAPS*Y_W-1:0] fold_y;
  reg [STEPS*TAPS*MAG_W-1:0] turn_x;
  reg [STEPS*TAPS*Y_W-1:0] turn_y;
  reg [ABS_W-1:0] part_i;
  reg [ABS_W-1:0] part_q;
  reg [ABS_W-1:0] fold_i;
  reg [ABS_W-1:0] fold_q;
  reg [ABS_W-1:0] larger;
  reg [ABS_W-1:0] smaller;
  reg [MAG_W-1:0] x;
  reg signed [Y_W-1:0] y;
  reg signed [Y_W-1:0] x_shift;
  reg signed [Y_W-1:0] y_shift;

  integer lane;
  integer slot;
  integer index;
  integer step;
  integer stage;

  // Fold each part to its absolute value
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      part_i = grp_data[lane*TRN_CIR_DATA_W+:ABS_W];
      part_q = grp_data[lane*TRN_CIR_DATA_W+ABS_W+:ABS_W];
      abs_i[lane*ABS_W+:ABS_W] = part_i[ABS_W-1] ? ~part_i + 1'b1 : part_i;
      abs_q[lane*ABS_W+:ABS_W] = part_q[ABS_W-1] ? ~part_q + 1'b1 : part_q;
    end
  end

  // Fold into the first octant, scaled by 1024 so that no step drops a bit
  always @* begin
    for (slot = 0; slot < TAPS; slot = slot + 1) begin
      fold_i = abs_i_s1[slot*ABS_W+:ABS_W];
      fold_q = abs_q_s1[slot*ABS_W+:ABS_W];
      larger = (fold_i >= fold_q) ? fold_i : fold_q;
      smaller = (fold_i >= fold_q) ? fold_q : fold_i;
      fold_x[slot*MAG_W+:MAG_W] = {larger, {SCALE{1'b0}}};
      fold_y[slot*Y_W+:Y_W] = {1'b0, smaller, {SCALE{1'b0}}};
    end
  end

  // Turn towards the real axis, step k shifts by k
  always @* begin
    for (step = 0; step < STEPS; step = step + 1) begin
      for (index = 0; index < TAPS; index = index + 1) begin
        x = vec_x[(step*TAPS+index)*MAG_W+:MAG_W];
        y = vec_y[(step*TAPS+index)*Y_W+:Y_W];
        x_shift = $signed({1'b0, x}) >>> (step + 1);
        y_shift = y >>> (step + 1);
        if (y_shift[Y_W-1]) begin
          turn_x[(step*TAPS+index)*MAG_W+:MAG_W] = x - y_shift[MAG_W-1:0];
          turn_y[(step*TAPS+index)*Y_W+:Y_W] = y + x_shift;
        end else begin
          turn_x[(step*TAPS+index)*MAG_W+:MAG_W] = x + y_shift[MAG_W-1:0];
          turn_y[(step*TAPS+index)*Y_W+:Y_W] = y - x_shift;
        end
      end
    end
  end

  // Stage controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_s1 <= 1'b0;
      abs_last_s1 <= 1'b0;
      abs_base_s1 <= {POS_W{1'b0}};
      abs_mask_s1 <= {TAPS{1'b0}};
      vec_valid <= {STAGES{1'b0}};
      vec_last <= {STAGES{1'b0}};
      vec_base <= {(STAGES * POS_W) {1'b0}};
      vec_mask <= {(STAGES * TAPS) {1'b0}};
    end else begin
      abs_valid_s1 <= grp_valid;
      abs_last_s1 <= grp_last;
      abs_base_s1 <= grp_base;
      abs_mask_s1 <= grp_mask;
      vec_valid <= {vec_valid[STAGES-2:0], abs_valid_s1};
      vec_last <= {vec_last[STAGES-2:0], abs_last_s1};
      vec_base <= {vec_base[(STAGES-1)*POS_W-1:0], abs_base_s1};
      vec_mask <= {vec_mask[(STAGES-1)*TAPS-1:0], abs_mask_s1};
    end
  end

  // Stage data
  always @(posedge clk) begin
    if (grp_valid) begin
      abs_i_s1 <= abs_i;
      abs_q_s1 <= abs_q;
    end
    if (abs_valid_s1) begin
      vec_x[0+:TAPS*MAG_W] <= fold_x;
      vec_y[0+:TAPS*Y_W]   <= fold_y;
    end
    for (stage = 0; stage < STEPS; stage = stage + 1) begin
      if (vec_valid[stage]) begin
        vec_x[(stage+1)*TAPS*MAG_W+:TAPS*MAG_W] <= turn_x[stage*TAPS*MAG_W+:TAPS*MAG_W];
        vec_y[(stage+1)*TAPS*Y_W+:TAPS*Y_W] <= turn_y[stage*TAPS*Y_W+:TAPS*Y_W];
      end
    end
  end

  assign mag_valid = vec_valid[STAGES-1];
  assign mag_last  = vec_last[STAGES-1];
  assign mag_base  = vec_base[(STAGES-1)*POS_W+:POS_W];
  assign mag_mask  = vec_mask[(STAGES-1)*TAPS+:TAPS];
  assign mag_data  = vec_x[(STAGES-1)*TAPS*MAG_W+:TAPS*MAG_W];

endmodule

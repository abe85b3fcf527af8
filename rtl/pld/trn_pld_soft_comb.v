// Payload finger combiner

module trn_pld_soft_comb (
    clk,
    rst_n,
    ctl_init,
    ctl_kill,
    ctl_burst,
    ctl_bit_limit,
    pos_run,
    pos_keep,
    pos_i,
    pos_q,
    pos_index,
    pos_lane0,
    pos_lane1,
    pos_lane2,
    wgt_weights,
    cmb_valid,
    cmb_re,
    cmb_im,
    cmb_index,
    cmb_number
);

  `include "trn_defs.vh"
  `include "trn_pld_defs.vh"

  localparam integer PAIR_W = 2 * TRN_PLD_WEIGHT_W;
  localparam integer NUMBER_W = TRN_PLD_STEP_W + 1;
  localparam integer LANE_SUM_W = TRN_PLD_PROD_W + 2;
  localparam [TRN_PLD_POS_W-1:0] PULSE_SPAN = TRN_PLD_PULSE_SPACING[TRN_PLD_POS_W-1:0];
  localparam [TRN_PLD_POS_W-1:0] HALF_SPAN = TRN_PLD_FINGER_HALF[TRN_PLD_POS_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_init;
  input wire ctl_kill;
  input wire [TRN_PLD_BURST_W-1:0] ctl_burst;
  input wire [NUMBER_W-1:0] ctl_bit_limit;
  input wire pos_run;
  input wire [TRN_LANES-1:0] pos_keep;
  input wire [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  input wire [TRN_INDEX_W-1:0] pos_index;
  input wire [TRN_PLD_POS_W-1:0] pos_lane0;
  input wire [TRN_PLD_POS_W-1:0] pos_lane1;
  input wire [TRN_PLD_POS_W-1:0] pos_lane2;
  input wire [PAIR_W*TRN_PLD_FINGERS-1:0] wgt_weights;
  output reg cmb_valid;
  output reg [TRN_PLD_COMB_W-1:0] cmb_re;
  output reg [TRN_PLD_COMB_W-1:0] cmb_im;
  output reg [TRN_INDEX_W-1:0] cmb_index;
  output reg [NUMBER_W-1:0] cmb_number;

  // Bit boundaries
  reg [NUMBER_W-1:0] count;
  reg [TRN_PLD_POS_W-1:0] next_end;
  reg [TRN_PLD_POS_W-1:0] bit_span;

  // Selection stage
  reg [TRN_LANES-1:0] sel_finger;
  reg [TRN_LANES*TRN_SMP_W-1:0] sel_i;
  reg [TRN_LANES*TRN_SMP_W-1:0] sel_q;
  reg [TRN_LANES*PAIR_W-1:0] sel_weight;
  reg sel_end;
  reg [TRN_INDEX_W-1:0] sel_index;
  reg [NUMBER_W-1:0] sel_number;

  // Product stage
  reg [TRN_LANES*TRN_PLD_PROD_W-1:0] mul_re;
  reg [TRN_LANES*TRN_PLD_PROD_W-1:0] mul_im;
  reg mul_end;
  reg [TRN_INDEX_W-1:0] mul_index;
  reg [NUMBER_W-1:0] mul_number;

  // Lane sum stage
  reg signed [LANE_SUM_W-1:0] sum_re;
  reg signed [LANE_SUM_W-1:0] sum_im;
  reg sum_end;
  reg [TRN_INDEX_W-1:0] sum_index;
  reg [NUMBER_W-1:0] sum_number;

  // Bit accumulator
  reg signed [TRN_PLD_COMB_W-1:0] acc_re;
  reg signed [TRN_PLD_COMB_W-1:0] acc_im;

  wire [TRN_PLD_POS_W*TRN_LANES-1:0] lanes;
  wire [TRN_LANES-1:0] lane_end;
  wire [1:0] end_lane;
  wire finished;
  wire [TRN_PLD_POS_W-1:0] first_span;
  wire signed [LANE_SUM_W-1:0] lane_re0;
  wire signed [LANE_SUM_W-1:0] lane_re1;
  wire signed [LANE_SUM_W-1:0] lane_re2;
  wire signed [LANE_SUM_W-1:0] lane_im0;
  wire signed [LANE_SUM_W-1:0] lane_im1;
  wire signed [LANE_SUM_W-1:0] lane_im2;
  wire signed [TRN_PLD_COMB_W-1:0] lane_sum_re;
  wire signed [TRN_PLD_COMB_W-1:0] lane_sum_im;
  wire signed [TRN_PLD_COMB_W-1:0] total_re;
  wire signed [TRN_PLD_COMB_W-1:0] total_im;

  assign lanes = {pos_lane2, pos_lane1, pos_lane0};
  assign finished = (count >= ctl_bit_limit);
  assign first_span = PULSE_SPAN << ctl_burst;

  // Find the end sample of the current coded bit
  assign lane_end[0] = pos_run && pos_keep[0] && !finished && (pos_lane0 >= next_end);
  assign lane_end[1] = pos_run && pos_keep[1] && !finished && (pos_lane1 >= next_end);
  assign lane_end[2] = pos_run && pos_keep[2] && !finished && (pos_lane2 >= next_end);
  assign end_lane = lane_end[0] ? 2'd0 : lane_end[1] ? 2'd1 : 2'd2;

  // Step the bit boundary after each end sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {NUMBER_W{1'b0}};
      next_end <= {TRN_PLD_POS_W{1'b0}};
      bit_span <= {TRN_PLD_POS_W{1'b0}};
    end else if (ctl_init) begin
      count <= {NUMBER_W{1'b0}};
      bit_span <= first_span;
      next_end <= first_span - HALF_SPAN;
    end else if (|lane_end) begin
      count <= count + 1'b1;
      next_end <= next_end + bit_span;
    end
  end

  // Select the weight of every finger sample
  always @(posedge clk or negedge rst_n) begin : select_weights
    integer lane;
    reg [TRN_PLD_POS_W-1:0] position;
    if (!rst_n) begin
      sel_finger <= {TRN_LANES{1'b0}};
      sel_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      sel_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      sel_weight <= {(TRN_LANES * PAIR_W) {1'b0}};
      sel_end <= 1'b0;
      sel_index <= {TRN_INDEX_W{1'b0}};
      sel_number <= {NUMBER_W{1'b0}};
    end else begin
      for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
        position = lanes[TRN_PLD_POS_W*lane+:TRN_PLD_POS_W];
        sel_finger[lane] <= pos_run && pos_keep[lane] && !finished && !ctl_kill &&
            !position[TRN_PLD_FINGER_AW];
        sel_weight[PAIR_W*lane+:PAIR_W] <= wgt_weights[PAIR_W*position[TRN_PLD_FINGER_AW-1:0]+:PAIR_W];
      end
      sel_i <= pos_i;
      sel_q <= pos_q;
      sel_end <= (|lane_end) && !ctl_kill;
      sel_index <= pos_index + {30'd0, end_lane};
      sel_number <= count;
    end
  end

  // Multiply each finger sample by the conjugate weight
  always @(posedge clk or negedge rst_n) begin : multiply_lanes
    integer lane;
    reg signed [TRN_SMP_W-1:0] sample_i;
    reg signed [TRN_SMP_W-1:0] sample_q;
    reg signed [TRN_PLD_WEIGHT_W-1:0] weight_i;
    reg signed [TRN_PLD_WEIGHT_W-1:0] weight_q;
    reg signed [TRN_PLD_PROD_W-1:0] product_re;
    reg signed [TRN_PLD_PROD_W-1:0] product_im;
    if (!rst_n) begin
      mul_re <= {(TRN_LANES * TRN_PLD_PROD_W) {1'b0}};
      mul_im <= {(TRN_LANES * TRN_PLD_PROD_W) {1'b0}};
      mul_end <= 1'b0;
      mul_index <= {TRN_INDEX_W{1'b0}};
      mul_number <= {NUMBER_W{1'b0}};
    end else begin
      for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
        sample_i   = sel_i[TRN_SMP_W*lane+:TRN_SMP_W];
        sample_q   = sel_q[TRN_SMP_W*lane+:TRN_SMP_W];
        weight_i   = sel_weight[PAIR_W*lane+:TRN_PLD_WEIGHT_W];
        weight_q   = sel_weight[PAIR_W*lane+TRN_PLD_WEIGHT_W+:TRN_PLD_WEIGHT_W];
        product_re = sample_i * weight_i + sample_q * weight_q;
        product_im = sample_q * weight_i - sample_i * weight_q;
        mul_re[TRN_PLD_PROD_W*lane+:TRN_PLD_PROD_W] <=
            sel_finger[lane] ? product_re : {TRN_PLD_PROD_W{1'b0}};
        mul_im[TRN_PLD_PROD_W*lane+:TRN_PLD_PROD_W] <=
            sel_finger[lane] ? product_im : {TRN_PLD_PROD_W{1'b0}};
      end
      mul_end <= sel_end && !ctl_kill;
      mul_index <= sel_index;
      mul_number <= sel_number;
    end
  end

  // Add the three lanes
  assign lane_re0 = {{2{mul_re[TRN_PLD_PROD_W-1]}}, mul_re[0+:TRN_PLD_PROD_W]};
  assign lane_re1 = {{2{mul_re[2*TRN_PLD_PROD_W-1]}}, mul_re[TRN_PLD_PROD_W+:TRN_PLD_PROD_W]};
  assign lane_re2 = {{2{mul_re[3*TRN_PLD_PROD_W-1]}}, mul_re[2*TRN_PLD_PROD_W+:TRN_PLD_PROD_W]};
  assign lane_im0 = {{2{mul_im[TRN_PLD_PROD_W-1]}}, mul_im[0+:TRN_PLD_PROD_W]};
  assign lane_im1 = {{2{mul_im[2*TRN_PLD_PROD_W-1]}}, mul_im[TRN_PLD_PROD_W+:TRN_PLD_PROD_W]};
  assign lane_im2 = {{2{mul_im[3*TRN_PLD_PROD_W-1]}}, mul_im[2*TRN_PLD_PROD_W+:TRN_PLD_PROD_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re <= {LANE_SUM_W{1'b0}};
      sum_im <= {LANE_SUM_W{1'b0}};
      sum_end <= 1'b0;
      sum_index <= {TRN_INDEX_W{1'b0}};
      sum_number <= {NUMBER_W{1'b0}};
    end else begin
      sum_re <= lane_re0 + lane_re1 + lane_re2;
      sum_im <= lane_im0 + lane_im1 + lane_im2;
      sum_end <= mul_end && !ctl_kill;
      sum_index <= mul_index;
      sum_number <= mul_number;
    end
  end

  // Accumulate a coded bit and hand it on at its end sample
  assign lane_sum_re = {{(TRN_PLD_COMB_W - LANE_SUM_W) {sum_re[LANE_SUM_W-1]}}, sum_re};
  assign lane_sum_im = {{(TRN_PLD_COMB_W - LANE_SUM_W) {sum_im[LANE_SUM_W-1]}}, sum_im};
  assign total_re = acc_re + lane_sum_re;
  assign total_im = acc_im + lane_sum_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= {TRN_PLD_COMB_W{1'b0}};
      acc_im <= {TRN_PLD_COMB_W{1'b0}};
      cmb_valid <= 1'b0;
      cmb_re <= {TRN_PLD_COMB_W{1'b0}};
      cmb_im <= {TRN_PLD_COMB_W{1'b0}};
      cmb_index <= {TRN_INDEX_W{1'b0}};
      cmb_number <= {NUMBER_W{1'b0}};
    end else if (ctl_init) begin
      acc_re <= {TRN_PLD_COMB_W{1'b0}};
      acc_im <= {TRN_PLD_COMB_W{1'b0}};
      cmb_valid <= 1'b0;
    end else begin
      cmb_valid <= sum_end && !ctl_kill;
      if (sum_end) begin
        acc_re <= {TRN_PLD_COMB_W{1'b0}};
        acc_im <= {TRN_PLD_COMB_W{1'b0}};
        cmb_re <= total_re;
        cmb_im <= total_im;
        cmb_index <= sum_index;
        cmb_number <= sum_number;
      end else begin
        acc_re <= total_re;
        acc_im <= total_im;
      end
    end
  end

endmodule

// First-path step arithmetic

module trn_fpt_ops (
    clk,
    rst_n,
    op_clear,
    mul_start,
    div_start,
    state_r,
    log2_r,
    noise_mult_r,
    peak_frac_r,
    noise_sum_r,
    peak_mag_r,
    mid_r,
    curve_r,
    slope_r,
    symbols_r,
    drift_count_r,
    drift_ref_r,
    drift_sum_r,
    drift_prod_r,
    drift_abs_r,
    edge_prev,
    edge_mid,
    edge_next,
    mul_done,
    div_done,
    div_quo,
    thr_noise_next,
    thr_peak_next,
    curve,
    slope,
    frac_mag,
    drift_prod_next,
    drift_neg_next,
    drift_abs_next,
    drift_quo
);

  `include "trn_fpt_defs.vh"

  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer SUM_W = TRN_FPT_SUM_W;
  localparam integer NUM_W = TRN_FPT_NUM_W;
  localparam integer DEN_W = TRN_FPT_DEN_W;
  localparam integer QUO_W = TRN_FPT_QUO_W;
  localparam integer PROD_W = TRN_FPT_MUL_W;
  localparam integer FRAC_W = TRN_FPT_FRAC_W;
  localparam integer SHIFT_W = $clog2(TRN_FPT_LOG2_MAX + 1);
  localparam integer SCALE_W = 5;
  localparam integer DPROD_W = TRN_FPT_DPROD_W;
  localparam integer DV_W = TRN_FPT_DV_W;
  localparam [QUO_W-1:0] FRAC_LIMIT = TRN_FPT_FRAC_MAX[QUO_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire op_clear;
  input wire mul_start;
  input wire div_start;
  input wire [TRN_FPT_ST_W-1:0] state_r;
  input wire [SHIFT_W-1:0] log2_r;
  input wire [TRN_FPT_MUL_A_W-1:0] noise_mult_r;
  input wire [TRN_FPT_MUL_A_W-1:0] peak_frac_r;
  input wire [SUM_W-1:0] noise_sum_r;
  input wire [MAG_W-1:0] peak_mag_r;
  input wire [MAG_W-1:0] mid_r;
  input signed [MAG_W+2:0] curve_r;
  input wire [MAG_W-1:0] slope_r;
  input wire [TRN_FPT_SYM_W-1:0] symbols_r;
  input wire [TRN_FPT_SYM_W-1:0] drift_count_r;
  input wire [TRN_FPT_DRIFT_W-1:0] drift_ref_r;
  input wire [TRN_FPT_DSUM_W-1:0] drift_sum_r;
  input signed [DPROD_W-1:0] drift_prod_r;
  input wire [DV_W-1:0] drift_abs_r;
  input wire [MAG_W-1:0] edge_prev;
  input wire [MAG_W-1:0] edge_mid;
  input wire [MAG_W-1:0] edge_next;
  output wire mul_done;
  output wire div_done;
  output wire [QUO_W-1:0] div_quo;
  output wire [MAG_W-1:0] thr_noise_next;
  output wire [MAG_W-1:0] thr_peak_next;
  output signed [MAG_W+2:0] curve;
  output signed [MAG_W+1:0] slope;
  output wire [FRAC_W-2:0] frac_mag;
  output signed [DPROD_W-1:0] drift_prod_next;
  output wire drift_neg_next;
  output wire [DV_W-1:0] drift_abs_next;
  output wire [QUO_W-1:0] drift_quo;

  wire [PROD_W-1:0] mul_prod;
  reg [TRN_FPT_MUL_A_W-1:0] mul_a;
  reg [TRN_FPT_MUL_B_W-1:0] mul_b;
  reg [NUM_W-1:0] div_num;
  reg [DEN_W-1:0] div_den;

  wire [SCALE_W-1:0] noise_shift;
  wire [SCALE_W-1:0] ratio_shift;
  wire [PROD_W-1:0] thr_noise_full;
  wire [MAG_W+1:0] sides;
  wire signed [DPROD_W-1:0] drift_diff;
  wire [DPROD_W-1:0] drift_mag;

  // Threshold scaling
  assign noise_shift = {1'b0, log2_r} + TRN_FPT_THR_SHIFT[SCALE_W-1:0];
  assign ratio_shift = {1'b0, log2_r} + TRN_FPT_FRAC_SHIFT[SCALE_W-1:0];
  assign thr_noise_full = mul_prod >> noise_shift;
  assign thr_noise_next = (thr_noise_full[PROD_W-1:MAG_W] != 0) ? {MAG_W{1'b1}} :
      thr_noise_full[MAG_W-1:0];
  assign thr_peak_next = mul_prod[TRN_FPT_FRAC_SHIFT+MAG_W-1:TRN_FPT_FRAC_SHIFT];

  // Parabola curvature 2b - a - c and slope c - a
  assign sides = {2'b00, edge_prev} + {2'b00, edge_next};
  assign curve = $signed({2'b00, edge_mid, 1'b0}) - $signed({1'b0, sides});
  assign slope = $signed({2'b00, edge_next}) - $signed({2'b00, edge_prev});
  assign frac_mag = (div_quo > FRAC_LIMIT) ? FRAC_LIMIT[FRAC_W-2:0] : div_quo[FRAC_W-2:0];

  // Drift step operands: N*R - T, its magnitude times 64, and the rounded quotient
  assign drift_prod_next = $signed({1'b0, drift_count_r}) * $signed(drift_ref_r);
  assign drift_diff = drift_prod_r - $signed(
      {{(DPROD_W - TRN_FPT_DSUM_W) {drift_sum_r[TRN_FPT_DSUM_W-1]}}, drift_sum_r}
  );
  assign drift_mag = drift_diff[DPROD_W-1] ? -drift_diff : drift_diff;
  assign drift_neg_next = drift_diff[DPROD_W-1];
  assign drift_abs_next = {drift_mag, 6'd0};
  assign drift_quo = (div_quo > TRN_FPT_DRIFT_MAX[QUO_W-1:0]) ? TRN_FPT_DRIFT_MAX[QUO_W-1:0] :
      div_quo;

  // Divider operands by step
  always @* begin
    case (state_r)
      TRN_FPT_ST_PNR: begin
        div_num = {{(NUM_W - MAG_W) {1'b0}}, peak_mag_r} << ratio_shift;
        div_den = {{(DEN_W - SUM_W) {1'b0}}, noise_sum_r};
      end
      TRN_FPT_ST_FRAC: begin
        div_num = {{(NUM_W - MAG_W - TRN_FPT_FRAC_BITS) {1'b0}}, slope_r, {TRN_FPT_FRAC_BITS{1'b0}}} +
            {{(NUM_W - MAG_W - 3) {1'b0}}, curve_r};
        div_den = {{(DEN_W - MAG_W - 4) {1'b0}}, curve_r, 1'b0};
      end
      TRN_FPT_ST_DRIFT_DIV: begin
        div_num = {{(NUM_W - DV_W - 1) {1'b0}}, drift_abs_r, 1'b0} +
            {{(NUM_W - TRN_FPT_SYM_W - TRN_FPT_DRIFT_FRAC) {1'b0}}, drift_count_r,
            {TRN_FPT_DRIFT_FRAC{1'b0}}};
        div_den = {
          {(DEN_W - TRN_FPT_SYM_W - TRN_FPT_DRIFT_FRAC - 1) {1'b0}},
          drift_count_r,
          {(TRN_FPT_DRIFT_FRAC + 1) {1'b0}}
        };
      end
      default: begin
        div_num = {{(NUM_W - MAG_W) {1'b0}}, mid_r};
        div_den = {
          {(DEN_W - TRN_FPT_SYM_W - TRN_FPT_AMP_SHIFT) {1'b0}}, symbols_r, {TRN_FPT_AMP_SHIFT{1'b0}}
        };
      end
    endcase
  end

  // Multiplier operands by step
  always @* begin
    if (state_r == TRN_FPT_ST_NOISE_MUL) begin
      mul_a = noise_mult_r;
      mul_b = {{(TRN_FPT_MUL_B_W - SUM_W) {1'b0}}, noise_sum_r};
    end else begin
      mul_a = peak_frac_r;
      mul_b = {{(TRN_FPT_MUL_B_W - MAG_W) {1'b0}}, peak_mag_r};
    end
  end

  trn_fpt_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .mul_clear(op_clear),
      .mul_start(mul_start),
      .mul_a    (mul_a),
      .mul_b    (mul_b),
      .mul_done (mul_done),
      .mul_prod (mul_prod)
  );

  trn_fpt_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_clear(op_clear),
      .div_start(div_start),
      .div_num  (div_num),
      .div_den  (div_den),
      .div_done (div_done),
      .div_quo  (div_quo)
  );

endmodule

// Carrier offset estimate

module trn_acq_cfo (
    clk,
    rst_n,
    clear,
    start,
    peak_index,
    candidate_strong,
    period,
    cfg_acq_cfo_symbols,
    cfg_recip_p,
    cfg_nco_freq,
    quarters_i_s2,
    quarters_q_s2,
    index_s2,
    pulse_i_s4,
    pulse_q_s4,
    acq_detect,
    acq_peak_index,
    acq_cfo_done,
    acq_cfo_freq,
    acq_nco_load,
    acq_nco_freq,
    acq_nco_index,
    acq_coh_start,
    acq_coh_origin,
    acq_coh_strong,
    test_fail,
    capture_missed
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_acq_defs.vh"

  localparam integer QUARTER_BITS = ACQ_QUARTERS * TRN_QSUM_W;
  localparam integer RECIP_W = 18;
  localparam integer HALF_RECIP_W = RECIP_W / 2;
  localparam integer MUL_W = 2 * TRN_MF_W;
  localparam integer LAGS = 4;
  localparam integer HIST = 8;
  localparam integer UNWRAP_W = 20;
  localparam integer PARTIAL_W = UNWRAP_W + HALF_RECIP_W + 1;
  localparam integer FPROD_W = UNWRAP_W + RECIP_W + 2;
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_CAPTURE = 3'd1;
  localparam [2:0] PHASE_ANGLE_Q = 3'd2;
  localparam [2:0] PHASE_ANGLE_S = 3'd3;
  localparam [2:0] PHASE_FREQ = 3'd4;
  localparam [2:0] PHASE_ISSUE = 3'd5;
  localparam [2:0] PHASE_EVENT = 3'd6;
  localparam [2:0] PHASE_DONE = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [TRN_INDEX_W-1:0] peak_index;
  input wire candidate_strong;
  input wire [ACQ_P_W-1:0] period;
  input wire [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  input wire [RECIP_W-1:0] cfg_recip_p;
  input wire [TRN_FREQ_W-1:0] cfg_nco_freq;
  input wire [TRN_LANES*QUARTER_BITS-1:0] quarters_i_s2;
  input wire [TRN_LANES*QUARTER_BITS-1:0] quarters_q_s2;
  input wire [TRN_INDEX_W-1:0] index_s2;
  input wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_i_s4;
  input wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_q_s4;
  output reg acq_detect;
  output reg [TRN_INDEX_W-1:0] acq_peak_index;
  output reg acq_cfo_done;
  output reg [TRN_FREQ_W-1:0] acq_cfo_freq;
  output reg acq_nco_load;
  output reg [TRN_FREQ_W-1:0] acq_nco_freq;
  output reg [TRN_INDEX_W-1:0] acq_nco_index;
  output reg acq_coh_start;
  output reg [TRN_INDEX_W-1:0] acq_coh_origin;
  output reg acq_coh_strong;
  output reg test_fail;
  output wire capture_missed;

  reg [2:0] phase;
  reg [ACQ_SYM_W-1:0] symbols;
  reg [1:0] last_lag;
  reg [TRN_INDEX_W-1:0] peak;
  wire [TRN_INDEX_W-1:0] period_ext;
  wire [ACQ_SYM_W-1:0] symbols_cfg;
  wire quarter_mode = (symbols == 4'd1);
  wire quarter_test = (symbols <= 4'd4);

  // Capture state
  reg [TRN_INDEX_W-1:0] target;
  reg [ACQ_SYM_W-1:0] captures_left;
  reg [ACQ_SYM_W-1:0] taken;
  reg [1:0] y_wait;
  reg [1:0] y_lane;
  reg [QUARTER_BITS-1:0] capture_i;
  reg [QUARTER_BITS-1:0] capture_q;
  reg [TRN_MF_W-1:0] y_now_i;
  reg [TRN_MF_W-1:0] y_now_q;
  reg [HIST*TRN_MF_W-1:0] hist_i;
  reg [HIST*TRN_MF_W-1:0] hist_q;
  wire [TRN_INDEX_W-1:0] target_distance;
  wire capture_hit;
  wire y_pending = (y_wait != 2'd0);
  wire y_take = (y_wait == 2'd1);
  wire [1:0] pulse_lane = (y_lane == 2'd2) ? 2'd0 : y_lane + 2'd1;
  // The floor shift by two drops the low bits of the pulse filter
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACQ_PULSE_W-1:0] pulse_pick_i = pulse_i_s4[pulse_lane*ACQ_PULSE_W+:ACQ_PULSE_W];
  wire [ACQ_PULSE_W-1:0] pulse_pick_q = pulse_q_s4[pulse_lane*ACQ_PULSE_W+:ACQ_PULSE_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Product state
  reg product_busy;
  reg step_quarter;
  reg [ACQ_STEP_W-1:0] step;
  reg [ACQ_STEP_W-1:0] step_last;
  reg [TRN_MF_W-1:0] factor_a;
  reg [TRN_MF_W-1:0] factor_b;
  reg product_valid;
  reg product_quarter;
  reg [1:0] product_lag;
  reg product_imag;
  reg product_negate;
  reg [MUL_W-1:0] product;
  reg [ACQ_ZQ_W-1:0] zq_re;
  reg [ACQ_ZQ_W-1:0] zq_im;
  reg [LAGS*ACQ_ZS_W-1:0] zs_re;
  reg [LAGS*ACQ_ZS_W-1:0] zs_im;

  // Angle and frequency state
  reg cordic_start;
  reg [ACQ_CORDIC_W-1:0] cordic_x;
  reg [ACQ_CORDIC_W-1:0] cordic_y;
  wire cordic_done;
  wire [TRN_ANGLE_W-1:0] cordic_angle;
  reg [1:0] angle_lag;
  wire [1:0] next_lag = angle_lag + 2'd1;
  reg [UNWRAP_W-1:0] unwrapped;
  reg [PARTIAL_W-1:0] partial_low;
  reg [PARTIAL_W-1:0] partial_high;
  reg [FPROD_W-1:0] freq_product;
  reg [1:0] freq_step;
  wire [UNWRAP_W-1:0] theta;
  wire [UNWRAP_W-1:0] unwrap_next;
  // The floor shift and the turn count drop low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FPROD_W-1:0] freq_scaled;
  wire [UNWRAP_W-1:0] unwrap_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UNWRAP_W-TRN_ANGLE_W-1:0] unwrap_turns;
  wire [TRN_FREQ_W-1:0] residual;

  // Origin state
  reg origin_busy;
  reg origin_ready;
  reg [TRN_INDEX_W-1:0] origin;
  wire [TRN_INDEX_W-1:0] origin_margin;

  // Preamble test
  reg [TRN_MF_W-1:0] square_factor;
  wire magnitude_valid = ((phase == PHASE_ANGLE_S) || (phase == PHASE_ANGLE_Q)) && cordic_done;
  wire [ACQ_CORDIC_W-1:0] cordic_magnitude;
  wire test_pass;
  wire decide;
  // Only the bound checker reads the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACQ_ENERGY_W-1:0] test_energy;
  wire [ACQ_XSUM_W-1:0] test_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  assign period_ext = {{(TRN_INDEX_W - ACQ_P_W) {1'b0}}, period};
  assign symbols_cfg = (cfg_acq_cfo_symbols == {TRN_ACQ_CFO_SYM_W{1'b0}}) ? 4'd1 :
      cfg_acq_cfo_symbols;

  // Find the target output among the three lanes
  assign target_distance = target - index_s2;
  assign capture_hit = (phase == PHASE_CAPTURE) && (captures_left != {ACQ_SYM_W{1'b0}}) &&
      (target_distance < 32'd3);
  assign capture_missed = (phase == PHASE_CAPTURE) && (captures_left != {ACQ_SYM_W{1'b0}}) &&
      target_distance[TRN_INDEX_W-1];

  // Pick the factors of one product step
  wire [1:0] pair = step[3:2];
  wire [1:0] term = step[1:0];
  wire [1:0] pair_next = pair + 2'd1;
  reg [TRN_MF_W-1:0] u_i;
  reg [TRN_MF_W-1:0] u_q;
  reg [TRN_MF_W-1:0] v_i;
  reg [TRN_MF_W-1:0] v_q;

  always @(*) begin
    if (step_quarter) begin
      u_i = capture_i[pair_next*TRN_QSUM_W+:TRN_QSUM_W];
      u_q = capture_q[pair_next*TRN_QSUM_W+:TRN_QSUM_W];
      v_i = capture_i[pair*TRN_QSUM_W+:TRN_QSUM_W];
      v_q = capture_q[pair*TRN_QSUM_W+:TRN_QSUM_W];
    end else begin
      u_i = y_now_i;
      u_q = y_now_q;
      case (pair)
        2'd0: begin
          v_i = hist_i[0*TRN_MF_W+:TRN_MF_W];
          v_q = hist_q[0*TRN_MF_W+:TRN_MF_W];
        end
        2'd1: begin
          v_i = hist_i[1*TRN_MF_W+:TRN_MF_W];
          v_q = hist_q[1*TRN_MF_W+:TRN_MF_W];
        end
        2'd2: begin
          v_i = hist_i[3*TRN_MF_W+:TRN_MF_W];
          v_q = hist_q[3*TRN_MF_W+:TRN_MF_W];
        end
        default: begin
          v_i = hist_i[7*TRN_MF_W+:TRN_MF_W];
          v_q = hist_q[7*TRN_MF_W+:TRN_MF_W];
        end
      endcase
    end
    case (term)
      2'd0: square_factor = u_i;
      2'd1: square_factor = u_q;
      2'd2: square_factor = v_i;
      default: square_factor = v_q;
    endcase
    case (term)
      2'd0: begin
        factor_a = u_i;
        factor_b = v_i;
      end
      2'd1: begin
        factor_a = u_q;
        factor_b = v_q;
      end
      2'd2: begin
        factor_a = u_q;
        factor_b = v_i;
      end
      default: begin
        factor_a = u_i;
        factor_b = v_q;
      end
    endcase
  end

  // Count the lag products of a capture, lags 1, 2, 4 and 8 behind it, then the quarter products
  reg [ACQ_STEP_W-1:0] lag_steps;
  always @(*) begin
    if (taken >= 4'd8) lag_steps = 4'd15;
    else if (taken >= 4'd4) lag_steps = 4'd11;
    else if (taken >= 4'd2) lag_steps = 4'd7;
    else lag_steps = 4'd3;
  end
  wire lag_products = (taken != {ACQ_SYM_W{1'b0}});
  wire lags_done = !(product_busy && !step_quarter) && !(product_valid && !product_quarter);
  wire products_done = !product_busy && !product_valid;

  // Unwrap the angle of a longer lag with twice the estimate of the shorter one
  assign theta = {{(UNWRAP_W - TRN_ANGLE_W) {cordic_angle[TRN_ANGLE_W-1]}}, cordic_angle};
  // Only the turn count above bit 15 needs a carry, so the rounding adds the half-turn bit there
  assign unwrap_gap = {unwrapped[UNWRAP_W-2:0], 1'b0} - theta;
  assign unwrap_turns = unwrap_gap[UNWRAP_W-1:TRN_ANGLE_W] +
      {{(UNWRAP_W - TRN_ANGLE_W - 1) {1'b0}}, unwrap_gap[TRN_ANGLE_W-1]};
  assign unwrap_next = {theta[UNWRAP_W-1:TRN_ANGLE_W] + unwrap_turns, theta[TRN_ANGLE_W-1:0]};

  // Scale by the reciprocal symbol length and the lag
  wire [4:0] freq_shift = TRN_ANGLE_W[4:0] + {3'd0, last_lag};
  assign freq_scaled = $signed(freq_product) >>> freq_shift;
  assign residual = freq_scaled[TRN_FREQ_W-1:0];

  // Test the origin against one symbol after the load
  assign origin_margin = origin - acq_nco_index - period_ext;

  // Decide in the last scaling step at the earliest. The test result of the last magnitude
  // passes three registers after the CORDIC is done, so it settles exactly in that step.
  assign decide = (((phase == PHASE_FREQ) && (freq_step == 2'd2)) || (phase == PHASE_ISSUE)) &&
      origin_ready;

  // Angle unit for every sum
  trn_acq_cordic cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || start),
      .start    (cordic_start),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .done     (cordic_done),
      .angle    (cordic_angle),
      .magnitude(cordic_magnitude)
  );

  // Energy of the products against the magnitudes of their sums
  trn_acq_preamble_test test (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .bypass         (!candidate_strong),
      .square_enable  (product_busy),
      .square_factor  (square_factor),
      .magnitude_valid(magnitude_valid),
      .magnitude      (cordic_magnitude),
      .energy         (test_energy),
      .magnitude_sum  (test_magnitude),
      .pass           (test_pass)
  );

  // Capture, multiply and accumulate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      symbols <= {ACQ_SYM_W{1'b0}};
      last_lag <= 2'd0;
      peak <= {TRN_INDEX_W{1'b0}};
      target <= {TRN_INDEX_W{1'b0}};
      captures_left <= {ACQ_SYM_W{1'b0}};
      taken <= {ACQ_SYM_W{1'b0}};
      y_wait <= 2'd0;
      y_lane <= 2'd0;
      capture_i <= {QUARTER_BITS{1'b0}};
      capture_q <= {QUARTER_BITS{1'b0}};
      y_now_i <= {TRN_MF_W{1'b0}};
      y_now_q <= {TRN_MF_W{1'b0}};
      hist_i <= {HIST * TRN_MF_W{1'b0}};
      hist_q <= {HIST * TRN_MF_W{1'b0}};
      product_busy <= 1'b0;
      step_quarter <= 1'b0;
      step <= {ACQ_STEP_W{1'b0}};
      step_last <= {ACQ_STEP_W{1'b0}};
      product_valid <= 1'b0;
      product_quarter <= 1'b0;
      product_lag <= 2'd0;
      product_imag <= 1'b0;
      product_negate <= 1'b0;
      product <= {MUL_W{1'b0}};
      zq_re <= {ACQ_ZQ_W{1'b0}};
      zq_im <= {ACQ_ZQ_W{1'b0}};
      zs_re <= {LAGS * ACQ_ZS_W{1'b0}};
      zs_im <= {LAGS * ACQ_ZS_W{1'b0}};
      cordic_start <= 1'b0;
      cordic_x <= {ACQ_CORDIC_W{1'b0}};
      cordic_y <= {ACQ_CORDIC_W{1'b0}};
      angle_lag <= 2'd0;
      unwrapped <= {UNWRAP_W{1'b0}};
      partial_low <= {PARTIAL_W{1'b0}};
      partial_high <= {PARTIAL_W{1'b0}};
      freq_product <= {FPROD_W{1'b0}};
      freq_step <= 2'd0;
      origin_busy <= 1'b0;
      origin_ready <= 1'b0;
      origin <= {TRN_INDEX_W{1'b0}};
      acq_detect <= 1'b0;
      acq_peak_index <= {TRN_INDEX_W{1'b0}};
      acq_cfo_done <= 1'b0;
      acq_cfo_freq <= {TRN_FREQ_W{1'b0}};
      acq_nco_load <= 1'b0;
      acq_nco_freq <= {TRN_FREQ_W{1'b0}};
      acq_nco_index <= {TRN_INDEX_W{1'b0}};
      acq_coh_start <= 1'b0;
      acq_coh_origin <= {TRN_INDEX_W{1'b0}};
      acq_coh_strong <= 1'b0;
      test_fail <= 1'b0;
    end else if (clear) begin
      phase <= PHASE_IDLE;
      captures_left <= {ACQ_SYM_W{1'b0}};
      y_wait <= 2'd0;
      product_busy <= 1'b0;
      product_valid <= 1'b0;
      cordic_start <= 1'b0;
      origin_busy <= 1'b0;
      origin_ready <= 1'b0;
      acq_detect <= 1'b0;
      acq_cfo_done <= 1'b0;
      acq_nco_load <= 1'b0;
      acq_coh_start <= 1'b0;
      test_fail <= 1'b0;
    end else if (start) begin
      // Drop the candidate under test and arm the first capture two symbols after the peak
      cordic_start <= 1'b0;
      acq_detect <= 1'b0;
      acq_cfo_done <= 1'b0;
      acq_nco_load <= 1'b0;
      acq_coh_start <= 1'b0;
      test_fail <= 1'b0;
      phase <= PHASE_CAPTURE;
      symbols <= symbols_cfg;
      captures_left <= symbols_cfg;
      if (symbols_cfg >= 4'd9) last_lag <= 2'd3;
      else if (symbols_cfg >= 4'd5) last_lag <= 2'd2;
      else if (symbols_cfg >= 4'd3) last_lag <= 2'd1;
      else last_lag <= 2'd0;
      peak <= peak_index;
      target <= peak_index + {period_ext[TRN_INDEX_W-2:0], 1'b0};
      taken <= {ACQ_SYM_W{1'b0}};
      y_wait <= 2'd0;
      product_busy <= 1'b0;
      product_valid <= 1'b0;
      zq_re <= {ACQ_ZQ_W{1'b0}};
      zq_im <= {ACQ_ZQ_W{1'b0}};
      zs_re <= {LAGS * ACQ_ZS_W{1'b0}};
      zs_im <= {LAGS * ACQ_ZS_W{1'b0}};
      origin_busy <= 1'b0;
      origin_ready <= 1'b0;
    end else begin
      cordic_start <= 1'b0;
      acq_detect <= 1'b0;
      acq_cfo_done <= 1'b0;
      acq_nco_load <= 1'b0;
      acq_coh_start <= 1'b0;
      test_fail <= 1'b0;

      // Detect a weak candidate or one that passes the test
      if (decide) begin
        acq_detect <= test_pass;
        if (test_pass) begin
          acq_peak_index <= peak;
        end
      end

      // Take the quarter sums of the target lane
      if (capture_hit) begin
        capture_i <= quarters_i_s2[target_distance[1:0]*QUARTER_BITS+:QUARTER_BITS];
        capture_q <= quarters_q_s2[target_distance[1:0]*QUARTER_BITS+:QUARTER_BITS];
        y_lane <= target_distance[1:0];
        if (quarter_mode) y_wait <= 2'd1;
        else if (target_distance[1:0] == 2'd2) y_wait <= 2'd3;
        else y_wait <= 2'd2;
        target <= target + period_ext;
        captures_left <= captures_left - 1'b1;
        if (captures_left == 4'd1) begin
          acq_nco_index <= target + TRN_NCO_LEAD;
          origin <= target - {2'b00, period_ext[TRN_INDEX_W-1:2]};
          origin_busy <= 1'b1;
        end
      end else if (capture_missed) begin
        target <= target + period_ext;
      end

      // Take the pulse filter output centred on the target once its newest output is in, keep
      // the last eight. The centre of pulse lane k is the output one before lane k of its cycle.
      if (y_pending && !y_take) y_wait <= y_wait - 2'd1;
      if (y_take) begin
        y_wait <= 2'd0;
        hist_i <= {hist_i[(HIST-1)*TRN_MF_W-1:0], y_now_i};
        hist_q <= {hist_q[(HIST-1)*TRN_MF_W-1:0], y_now_q};
        y_now_i <= pulse_pick_i[ACQ_PULSE_W-1:2];
        y_now_q <= pulse_pick_q[ACQ_PULSE_W-1:2];
        product_busy <= lag_products || quarter_test;
        step_quarter <= !lag_products;
        step_last <= lag_products ? lag_steps : 4'd11;
        step <= {ACQ_STEP_W{1'b0}};
        taken <= taken + 1'b1;
      end

      // Multiply one pair of rails per cycle, the lag products first
      product_valid <= product_busy;
      if (product_busy) begin
        product <= $signed(factor_a) * $signed(factor_b);
        product_quarter <= step_quarter;
        product_lag <= pair;
        product_imag <= term[1];
        product_negate <= (term == 2'd3);
        step <= step + 1'b1;
        if (step == step_last) begin
          if (!step_quarter && quarter_test) begin
            step_quarter <= 1'b1;
            step <= {ACQ_STEP_W{1'b0}};
            step_last <= 4'd11;
          end else begin
            product_busy <= 1'b0;
          end
        end
      end

      // Accumulate the products
      if (product_valid) begin
        if (product_quarter) begin
          if (product_imag) begin
            zq_im <= product_negate ? zq_im - product : zq_im + product;
          end else begin
            zq_re <= zq_re + product;
          end
        end else if (product_imag) begin
          zs_im[product_lag*ACQ_ZS_W+:ACQ_ZS_W] <= product_negate ?
              zs_im[product_lag*ACQ_ZS_W+:ACQ_ZS_W] -
              {{(ACQ_ZS_W - MUL_W) {product[MUL_W-1]}}, product} :
              zs_im[product_lag*ACQ_ZS_W+:ACQ_ZS_W] +
              {{(ACQ_ZS_W - MUL_W) {product[MUL_W-1]}}, product};
        end else begin
          zs_re[product_lag*ACQ_ZS_W+:ACQ_ZS_W] <= zs_re[product_lag*ACQ_ZS_W+:ACQ_ZS_W] +
              {{(ACQ_ZS_W - MUL_W) {product[MUL_W-1]}}, product};
        end
      end

      // Place the coherent origin one symbol after the load
      if (origin_busy) begin
        if (origin_margin[TRN_INDEX_W-1]) begin
          origin <= origin + period_ext;
        end else begin
          origin_busy  <= 1'b0;
          origin_ready <= 1'b1;
        end
      end

      case (phase)
        PHASE_CAPTURE: begin
          // Turn the first sum into an angle once its products are in. The quarter products of
          // the last capture still run behind the lag products, and they end long before their
          // own CORDIC pass, which comes after every lag.
          if ((captures_left == {ACQ_SYM_W{1'b0}}) && !y_pending &&
              (quarter_mode ? products_done : lags_done)) begin
            cordic_start <= 1'b1;
            angle_lag <= 2'd0;
            if (quarter_mode) begin
              cordic_x <= {{(ACQ_CORDIC_W - ACQ_ZQ_W) {zq_re[ACQ_ZQ_W-1]}}, zq_re};
              cordic_y <= {{(ACQ_CORDIC_W - ACQ_ZQ_W) {zq_im[ACQ_ZQ_W-1]}}, zq_im};
              phase <= PHASE_ANGLE_Q;
            end else begin
              cordic_x <= {{(ACQ_CORDIC_W - ACQ_ZS_W) {zs_re[ACQ_ZS_W-1]}}, zs_re[0+:ACQ_ZS_W]};
              cordic_y <= {{(ACQ_CORDIC_W - ACQ_ZS_W) {zs_im[ACQ_ZS_W-1]}}, zs_im[0+:ACQ_ZS_W]};
              phase <= PHASE_ANGLE_S;
            end
          end
        end
        PHASE_ANGLE_Q: begin
          // Keep the quarter angle only as the estimate of one symbol
          if (cordic_done) begin
            if (quarter_mode) begin
              unwrapped <= {theta[UNWRAP_W-3:0], 2'b00};
            end
            freq_step <= 2'd0;
            phase <= PHASE_FREQ;
          end
        end
        PHASE_ANGLE_S: begin
          // Take lag 1 as it is, then unwrap each longer lag and start the next
          if (cordic_done) begin
            unwrapped <= (angle_lag == 2'd0) ? theta : unwrap_next;
            if (angle_lag == last_lag) begin
              if (quarter_test) begin
                cordic_start <= 1'b1;
                cordic_x <= {{(ACQ_CORDIC_W - ACQ_ZQ_W) {zq_re[ACQ_ZQ_W-1]}}, zq_re};
                cordic_y <= {{(ACQ_CORDIC_W - ACQ_ZQ_W) {zq_im[ACQ_ZQ_W-1]}}, zq_im};
                phase <= PHASE_ANGLE_Q;
              end else begin
                freq_step <= 2'd0;
                phase <= PHASE_FREQ;
              end
            end else begin
              cordic_start <= 1'b1;
              angle_lag <= angle_lag + 1'b1;
              cordic_x <= {
                {(ACQ_CORDIC_W - ACQ_ZS_W) {zs_re[next_lag*ACQ_ZS_W+ACQ_ZS_W-1]}},
                zs_re[next_lag*ACQ_ZS_W+:ACQ_ZS_W]
              };
              cordic_y <= {
                {(ACQ_CORDIC_W - ACQ_ZS_W) {zs_im[next_lag*ACQ_ZS_W+ACQ_ZS_W-1]}},
                zs_im[next_lag*ACQ_ZS_W+:ACQ_ZS_W]
              };
            end
          end
        end
        PHASE_FREQ: begin
          // Multiply in two halves, sum, then scale and add the search frequency
          freq_step <= freq_step + 1'b1;
          if (freq_step == 2'd0) begin
            partial_low <= $signed(unwrapped) * $signed({1'b0, cfg_recip_p[HALF_RECIP_W-1:0]});
            partial_high <= $signed(
                unwrapped
            ) * $signed(
                {1'b0, cfg_recip_p[RECIP_W-1:HALF_RECIP_W]}
            );
          end else if (freq_step == 2'd1) begin
            freq_product <= {{(FPROD_W - PARTIAL_W) {partial_low[PARTIAL_W-1]}}, partial_low} + {
              {(FPROD_W - PARTIAL_W - HALF_RECIP_W) {partial_high[PARTIAL_W-1]}},
              partial_high,
              {HALF_RECIP_W{1'b0}}
            };
          end else begin
            acq_nco_freq <= cfg_nco_freq + residual;
            acq_cfo_freq <= cfg_nco_freq + residual;
            phase <= decide ? PHASE_EVENT : PHASE_ISSUE;
          end
        end
        PHASE_ISSUE: begin
          if (decide) begin
            phase <= PHASE_EVENT;
          end
        end
        PHASE_EVENT: begin
          // Load and start after a detection, otherwise leave the test in the cycle of the load
          if (acq_detect) begin
            acq_coh_origin <= origin;
            acq_coh_strong <= candidate_strong;
            acq_nco_load <= 1'b1;
            acq_cfo_done <= 1'b1;
            acq_coh_start <= 1'b1;
            phase <= PHASE_DONE;
          end else begin
            test_fail <= 1'b1;
            phase <= PHASE_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule

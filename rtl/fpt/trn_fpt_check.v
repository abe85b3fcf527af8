// STS first-path run and cross-check

module trn_fpt_check (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_sts_blocks,
    cfg_frame_l,
    cfg_code,
    cfg_sts_pnr_min,
    cfg_sts_amp_min,
    cfg_path_limit,
    cfg_path_mult,
    pre_done,
    pre_error,
    pre_error_code,
    pre_ts,
    pre_amp,
    sts_done,
    sts_stale,
    sts_origin,
    sts_drift_ref,
    sts_drift_sum,
    sts_drift_count,
    fe_mid_valid,
    fe_mid_phase,
    run_sts_done,
    fpt_sts_ts,
    fpt_sts_pnr,
    fpt_sts_amp,
    run_sts_fine,
    run_path_done,
    run_path_mag,
    run_path_ref,
    run_sts_start,
    run_sts_symbols,
    run_sts_origin,
    run_sts_drift_ref,
    run_sts_drift_sum,
    run_sts_drift_count,
    run_path_start,
    run_path_tap,
    chk_done,
    chk_error,
    chk_error_code,
    fpt_mid_phase
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer SUM_W = TRN_FPT_SUM_W;
  localparam integer MULT_W = TRN_FPT_PATH_MULT_W;
  localparam integer FINE_W = TRN_FPT_POS_W + TRN_FPT_FRAC_BITS + 1;
  localparam integer SPOT_W = TRN_FPT_PATH_POS_W;
  localparam integer FLOOR_W = MULT_W + SUM_W;
  localparam integer NEAR_W = SPOT_W - 2;
  localparam integer SPAN_FINE = TRN_FPT_PATH_SPAN * TRN_TIME_PER_SAMPLE;
  localparam [SPOT_W-1:0] SPOT_END = SPAN_FINE[SPOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_frame_sts_blocks;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire [2*TRN_L_MAX-1:0] cfg_code;
  input wire [TRN_FPT_PNR_W-1:0] cfg_sts_pnr_min;
  input wire [TRN_FPT_AMP_W-1:0] cfg_sts_amp_min;
  input wire [TRN_CHK_LIMIT_W-1:0] cfg_path_limit;
  input wire [MULT_W-1:0] cfg_path_mult;
  input wire pre_done;
  input wire pre_error;
  input wire [TRN_CODE_W-1:0] pre_error_code;
  input wire [TRN_TIME_W-1:0] pre_ts;
  input wire [TRN_FPT_AMP_W-1:0] pre_amp;
  input wire sts_done;
  input wire sts_stale;
  input wire [TRN_STS_ORIGIN_W-1:0] sts_origin;
  input wire [TRN_FPT_DRIFT_W-1:0] sts_drift_ref;
  input wire [TRN_FPT_DSUM_W-1:0] sts_drift_sum;
  input wire [TRN_FPT_SYM_W-1:0] sts_drift_count;
  input wire fe_mid_valid;
  input wire [TRN_FPT_PHASE_W-1:0] fe_mid_phase;
  input wire run_sts_done;
  input wire [TRN_TIME_W-1:0] fpt_sts_ts;
  input wire [TRN_FPT_PNR_W-1:0] fpt_sts_pnr;
  input wire [TRN_FPT_AMP_W-1:0] fpt_sts_amp;
  input signed [FINE_W-1:0] run_sts_fine;
  input wire run_path_done;
  input wire [MAG_W-1:0] run_path_mag;
  input wire [SUM_W-1:0] run_path_ref;
  output reg run_sts_start;
  output wire [TRN_FPT_SYM_W-1:0] run_sts_symbols;
  output wire [TRN_STS_ORIGIN_W-1:0] run_sts_origin;
  output reg [TRN_FPT_DRIFT_W-1:0] run_sts_drift_ref;
  output reg [TRN_FPT_DSUM_W-1:0] run_sts_drift_sum;
  output reg [TRN_FPT_SYM_W-1:0] run_sts_drift_count;
  output reg run_path_start;
  output reg [TRN_STS_TAP_AW-1:0] run_path_tap;
  output reg chk_done;
  output reg chk_error;
  output reg [TRN_CODE_W-1:0] chk_error_code;
  output reg [TRN_FPT_PHASE_W-1:0] fpt_mid_phase;

  reg [TRN_CHK_STATE_W-1:0] state;
  reg [TRN_STS_BLOCK_W-1:0] blocks;
  reg [TRN_FPT_PNR_W-1:0] pnr_min;
  reg [TRN_FPT_AMP_W-1:0] amp_min;
  reg [TRN_CHK_LIMIT_W-1:0] limit;
  reg [MULT_W-1:0] mult;
  reg pre_seen;
  reg sts_seen;
  reg stale;
  reg [TRN_STS_ORIGIN_W-1:0] origin;
  reg [TRN_TIME_W-1:0] reference_ts;
  reg [TRN_FPT_AMP_W-1:0] reference_amp;
  reg [TRN_TIME_W-1:0] distance;
  reg late_r;
  reg early_r;
  reg in_window_r;
  reg [MAG_W-1:0] path_peak;
  reg [FLOOR_W-1:0] path_floor;
  reg [TRN_CHK_RATIO_W-1:0] amp_floor;
  reg [TRN_CHK_RATIO_W-1:0] amp_scaled;
  reg [TRN_L_W-1:0] nonzero;
  reg attempt;
  reg [TRN_L_W-1:0] chip_index;

  wire [TRN_TIME_W-1:0] difference;
  wire signed [TRN_TIME_W:0] distance_ext;
  wire signed [TRN_TIME_W:0] limit_ext;
  wire late;
  wire early;
  wire signed [SPOT_W-1:0] spot;
  wire in_window;
  wire path_found;
  wire [TRN_STS_BLOCK_W-1:0] blocks_clamped;
  wire [TRN_FPT_AMP_W+TRN_L_W-1:0] amp_product;
  wire chip_nonzero;
  wire low_pnr;
  wire low_amp;

  // Register the limits at the start of an attempt
  assign blocks_clamped =
      (cfg_frame_sts_blocks < TRN_STS_BLOCKS_MIN[TRN_STS_BLOCK_W-1:0]) ?
      TRN_STS_BLOCKS_MIN[TRN_STS_BLOCK_W-1:0] :
      (cfg_frame_sts_blocks > TRN_STS_BLOCKS_MAX[TRN_STS_BLOCK_W-1:0]) ?
      TRN_STS_BLOCKS_MAX[TRN_STS_BLOCK_W-1:0] : cfg_frame_sts_blocks;
  assign run_sts_symbols = {{(TRN_FPT_SYM_W - TRN_STS_BLOCK_W - 1) {1'b0}}, blocks, 1'b0};
  assign run_sts_origin = origin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks  <= {TRN_STS_BLOCK_W{1'b0}};
      pnr_min <= {TRN_FPT_PNR_W{1'b0}};
      amp_min <= {TRN_FPT_AMP_W{1'b0}};
      limit   <= {TRN_CHK_LIMIT_W{1'b0}};
      mult    <= {MULT_W{1'b0}};
    end else if (seq_start) begin
      blocks  <= blocks_clamped;
      pnr_min <= cfg_sts_pnr_min;
      amp_min <= cfg_sts_amp_min;
      limit   <= cfg_path_limit;
      mult    <= cfg_path_mult;
    end
  end

  // Count the +1 and -1 chips of the code, one chip per cycle after the start. The count is
  // needed thousands of cycles later, so a sequential count replaces a 127-input adder.
  assign chip_nonzero = cfg_code[2*chip_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_index <= {TRN_L_W{1'b0}};
      nonzero <= {TRN_L_W{1'b0}};
    end else if (seq_start) begin
      chip_index <= {TRN_L_W{1'b0}};
      nonzero <= {TRN_L_W{1'b0}};
    end else if (chip_index < cfg_frame_l) begin
      chip_index <= chip_index + 1'b1;
      if (chip_nonzero) begin
        nonzero <= nonzero + 1'b1;
      end
    end
  end

  // Keep the NCO phase at the middle STS pulse for the whole attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt <= 1'b0;
      fpt_mid_phase <= {TRN_FPT_PHASE_W{1'b0}};
    end else if (seq_start) begin
      attempt <= 1'b1;
      fpt_mid_phase <= {TRN_FPT_PHASE_W{1'b0}};
    end else if (seq_stop) begin
      attempt <= 1'b0;
    end else if (attempt && fe_mid_valid) begin
      fpt_mid_phase <= fe_mid_phase;
    end
  end

  // Collect the preamble result and the end of the STS window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_seen <= 1'b0;
      sts_seen <= 1'b0;
      stale <= 1'b0;
      origin <= {TRN_STS_ORIGIN_W{1'b0}};
      run_sts_drift_ref <= {TRN_FPT_DRIFT_W{1'b0}};
      run_sts_drift_sum <= {TRN_FPT_DSUM_W{1'b0}};
      run_sts_drift_count <= {TRN_FPT_SYM_W{1'b0}};
      reference_ts <= {TRN_TIME_W{1'b0}};
      reference_amp <= {TRN_FPT_AMP_W{1'b0}};
    end else if (seq_start) begin
      pre_seen <= 1'b0;
      sts_seen <= 1'b0;
      stale <= 1'b0;
      origin <= {TRN_STS_ORIGIN_W{1'b0}};
      run_sts_drift_ref <= {TRN_FPT_DRIFT_W{1'b0}};
      run_sts_drift_sum <= {TRN_FPT_DSUM_W{1'b0}};
      run_sts_drift_count <= {TRN_FPT_SYM_W{1'b0}};
    end else begin
      if (pre_done) begin
        pre_seen <= 1'b1;
        reference_ts <= pre_ts;
        reference_amp <= pre_amp;
      end
      if (sts_done) begin
        sts_seen <= 1'b1;
        stale <= sts_stale;
        origin <= sts_origin;
        run_sts_drift_ref <= sts_drift_ref;
        run_sts_drift_sum <= sts_drift_sum;
        run_sts_drift_count <= sts_drift_count;
      end
    end
  end

  // Start the STS run of the engine once both are in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TRN_CHK_IDLE;
      run_sts_start <= 1'b0;
      run_path_start <= 1'b0;
      run_path_tap <= {TRN_STS_TAP_AW{1'b0}};
    end else if (seq_start) begin
      state <= TRN_CHK_WAIT;
      run_sts_start <= 1'b0;
      run_path_start <= 1'b0;
    end else if (seq_stop) begin
      state <= TRN_CHK_IDLE;
      run_sts_start <= 1'b0;
      run_path_start <= 1'b0;
    end else begin
      run_sts_start  <= 1'b0;
      run_path_start <= 1'b0;
      case (state)
        TRN_CHK_WAIT: begin
          if (pre_error) begin
            state <= TRN_CHK_IDLE;
          end else if (pre_seen && sts_seen) begin
            state <= TRN_CHK_START;
            run_sts_start <= 1'b1;
          end
        end
        TRN_CHK_START:   state <= TRN_CHK_RUN;
        TRN_CHK_RUN: begin
          if (run_sts_done) begin
            state <= TRN_CHK_MEASURE;
          end
        end
        TRN_CHK_MEASURE: state <= TRN_CHK_LOCATE;

        // Read the path taps only when the STS timestamp is late and the preamble one in the window
        TRN_CHK_LOCATE: begin
          if (late && in_window && mult != {MULT_W{1'b0}}) begin
            state <= TRN_CHK_PATH;
            run_path_start <= 1'b1;
            run_path_tap <= spot[TRN_FPT_FRAC_BITS+:TRN_STS_TAP_AW];
          end else begin
            state <= TRN_CHK_DECIDE;
          end
        end
        TRN_CHK_PATH: begin
          if (run_path_done) begin
            state <= TRN_CHK_DECIDE;
          end
        end
        TRN_CHK_DECIDE: state <= TRN_CHK_IDLE;
        default: state <= state;
      endcase
    end
  end

  // Measure the STS results against the preamble
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distance   <= {TRN_TIME_W{1'b0}};
      amp_floor  <= {TRN_CHK_RATIO_W{1'b0}};
      amp_scaled <= {TRN_CHK_RATIO_W{1'b0}};
    end else if (state == TRN_CHK_MEASURE) begin
      distance <= difference;
      amp_floor <= amp_min * reference_amp;
      amp_scaled <= {
        {(TRN_CHK_RATIO_W - TRN_FPT_AMP_W - TRN_L_W - TRN_CHK_AMP_SHIFT) {1'b0}},
        amp_product,
        {TRN_CHK_AMP_SHIFT{1'b0}}
      };
    end
  end

  // Scale the STS amplitude per pulse to the preamble amplitude per chip
  assign amp_product = fpt_sts_amp * nonzero;

  // Compare the two timestamps as a signed 40-bit difference
  assign difference = fpt_sts_ts - reference_ts;
  assign distance_ext = {distance[TRN_TIME_W-1], distance};
  assign limit_ext = {{(TRN_TIME_W - TRN_CHK_LIMIT_W + 1) {1'b0}}, limit};
  assign late = distance_ext > limit_ext;
  assign early = distance_ext < -limit_ext;

  // Place the preamble timestamp in the STS window. A late distance of 2^(SPOT_W-2) or more
  // puts it before tap 0, and the short subtraction keeps the step within one cycle.
  assign spot = {{(SPOT_W - FINE_W) {run_sts_fine[FINE_W-1]}}, run_sts_fine} - $signed(
      {2'b00, distance[NEAR_W-1:0]}
  );
  assign in_window = (distance[TRN_TIME_W-1:NEAR_W] == 0) && !spot[SPOT_W-1] && (spot < SPOT_END);

  // Keep the distance tests, the larger path tap and the reference level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_r <= 1'b0;
      early_r <= 1'b0;
      in_window_r <= 1'b0;
      path_peak <= {MAG_W{1'b0}};
      path_floor <= {FLOOR_W{1'b0}};
    end else begin
      if (state == TRN_CHK_LOCATE) begin
        late_r <= late;
        early_r <= early;
        in_window_r <= in_window;
      end
      if (state == TRN_CHK_PATH) begin
        path_peak  <= run_path_mag;
        path_floor <= mult * run_path_ref;
      end
    end
  end

  // Decide the outcome, the quality errors first
  assign low_pnr = (pnr_min != {TRN_FPT_PNR_W{1'b0}}) && (fpt_sts_pnr < pnr_min);
  assign low_amp = (amp_scaled < amp_floor);
  assign path_found = (mult != {MULT_W{1'b0}}) && in_window_r &&
      ({{(FLOOR_W - MAG_W - TRN_FPT_PATH_SHIFT) {1'b0}}, path_peak, {TRN_FPT_PATH_SHIFT{1'b0}}} >
       path_floor);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_done <= 1'b0;
      chk_error <= 1'b0;
      chk_error_code <= TRN_OK;
    end else begin
      chk_done  <= 1'b0;
      chk_error <= 1'b0;
      if (state == TRN_CHK_WAIT && pre_error && !seq_stop && !seq_start) begin
        chk_error <= 1'b1;
        chk_error_code <= pre_error_code;
      end else if (state == TRN_CHK_DECIDE && !seq_stop && !seq_start) begin
        if (stale || low_pnr || low_amp) begin
          chk_error <= 1'b1;
          chk_error_code <= TRN_ERR_STS_QUALITY;
        end else if (early_r || late_r && !path_found) begin
          chk_error <= 1'b1;
          chk_error_code <= TRN_ERR_PATH_MISMATCH;
        end else begin
          chk_done <= 1'b1;
        end
      end
    end
  end

endmodule

// First-path engine

module trn_fpt_engine (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_fp_noise_mult,
    cfg_fp_peak_frac,
    cfg_fp_back,
    cfg_fp_noise_offset,
    cfg_fp_noise_log2,
    cfg_ant_delay,
    cfg_fp_pnr_min,
    pac_sfd,
    pac_sfd_time,
    pac_done,
    pac_symbols,
    pac_slip_pending,
    pac_drift_ref,
    pac_drift_sum,
    run_sts_start,
    run_sts_symbols,
    run_sts_origin,
    run_sts_drift_ref,
    run_sts_drift_sum,
    run_sts_drift_count,
    run_path_start,
    run_path_tap,
    eng_rd_valid,
    eng_rd_data,
    eng_rd_error,
    eng_rd_req,
    eng_rd_tap,
    eng_sts,
    fpt_pre_valid,
    fpt_error,
    fpt_error_code,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    fpt_drift,
    run_sts_done,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp,
    run_sts_fine,
    run_path_done,
    run_path_mag,
    run_path_ref
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_regs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer TAP_W = TRN_FPT_TAP_W;
  parameter integer LEN_W = TRN_FPT_LEN_W;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer LANE_W = $clog2(TAPS);
  localparam integer DATA_W = TAPS * TRN_CIR_DATA_W;
  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer SUM_W = TRN_FPT_SUM_W;
  localparam integer QUO_W = TRN_FPT_QUO_W;
  localparam integer FRAC_W = TRN_FPT_FRAC_W;
  localparam integer FP_W = TRN_FPT_FP_W;
  localparam integer TIME_W = TRN_TIME_W;
  localparam integer SHIFT_W = $clog2(TRN_FPT_LOG2_MAX + 1);
  localparam integer OFFSET_W = POS_W + TRN_FPT_FRAC_BITS + 1;
  localparam integer DPROD_W = TRN_FPT_DPROD_W;
  localparam integer DV_W = TRN_FPT_DV_W;
  localparam integer REF_W = $clog2(TRN_FPT_REF_READS);
  localparam integer REF_COUNT = TRN_FPT_REF_READS - 1;
  localparam integer REF_START = TRN_FPT_REF_FIRST * TRN_FPT_REF_STEP;
  localparam [REF_W-1:0] REF_LAST = REF_COUNT[REF_W-1:0];
  localparam [TRN_STS_TAP_AW-1:0] REF_OFFSET = REF_START[TRN_STS_TAP_AW-1:0];
  localparam [TRN_STS_TAP_AW-1:0] REF_STEP = TRN_FPT_REF_STEP[TRN_STS_TAP_AW-1:0];
  localparam integer RAW_W = TRN_L_W + 5;
  localparam [RAW_W-1:0] RAW_MAX = TRN_FPT_LEN_MAX[RAW_W-1:0];
  localparam [RAW_W-1:0] RAW_MIN = TRN_FPT_LEN_MIN[RAW_W-1:0];
  localparam [TRN_FP_NOISE_LOG2_W-1:0] LOG2_MAX = TRN_FPT_LOG2_MAX[TRN_FP_NOISE_LOG2_W-1:0];

  // Marker distance from the last code chip, 2S + 1024 samples
  localparam [TIME_W-1:0] MARKER_S4 = (2 * 4 + 2 * TRN_GAP_CHIPS) * TRN_TIME_PER_SAMPLE;
  localparam [TIME_W-1:0] MARKER_S16 = (2 * 16 + 2 * TRN_GAP_CHIPS) * TRN_TIME_PER_SAMPLE;

  // STS run settings
  localparam [LEN_W-1:0] STS_LEN = TRN_STS_TAPS[LEN_W-1:0];
  localparam [TRN_FP_BACK_W-1:0] STS_BACK_MAX = TRN_FPT_STS_BACK_MAX[TRN_FP_BACK_W-1:0];
  localparam [TRN_FP_BACK_W-1:0] STS_OFFSET = TRN_FPT_STS_OFFSET[TRN_FP_BACK_W-1:0];
  localparam integer STS_LOG2 = TRN_FPT_STS_LOG2;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  input wire [7:0] cfg_fp_noise_mult;
  input wire [7:0] cfg_fp_peak_frac;
  input wire [TRN_FP_BACK_W-1:0] cfg_fp_back;
  input wire [TRN_FP_BACK_W-1:0] cfg_fp_noise_offset;
  input wire [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  input wire [TRN_FPT_ANT_W-1:0] cfg_ant_delay;
  input wire [TRN_FPT_PNR_W-1:0] cfg_fp_pnr_min;
  input wire pac_sfd;
  input wire [TIME_W-1:0] pac_sfd_time;
  input wire pac_done;
  input wire [TRN_FPT_SYM_W-1:0] pac_symbols;
  input wire [TRN_FPT_SLIP_W-1:0] pac_slip_pending;
  input wire [TRN_FPT_DRIFT_W-1:0] pac_drift_ref;
  input wire [TRN_FPT_DSUM_W-1:0] pac_drift_sum;
  input wire run_sts_start;
  input wire [TRN_FPT_SYM_W-1:0] run_sts_symbols;
  input wire [TRN_STS_ORIGIN_W-1:0] run_sts_origin;
  input wire [TRN_FPT_DRIFT_W-1:0] run_sts_drift_ref;
  input wire [TRN_FPT_DSUM_W-1:0] run_sts_drift_sum;
  input wire [TRN_FPT_SYM_W-1:0] run_sts_drift_count;
  input wire run_path_start;
  input wire [TRN_STS_TAP_AW-1:0] run_path_tap;
  input wire eng_rd_valid;
  input wire [DATA_W-1:0] eng_rd_data;
  input wire eng_rd_error;
  output wire eng_rd_req;
  output wire [TAP_W-1:0] eng_rd_tap;
  output reg eng_sts;
  output wire fpt_pre_valid;
  output wire fpt_error;
  output wire [TRN_CODE_W-1:0] fpt_error_code;
  output wire [TIME_W-1:0] fpt_ts;
  output wire [FP_W-1:0] fpt_fp;
  output wire [TRN_FPT_PNR_W-1:0] fpt_pnr;
  output wire [TRN_CIR_W-1:0] fpt_tap_i;
  output wire [TRN_CIR_W-1:0] fpt_tap_q;
  output wire [TRN_FPT_AMP_W-1:0] fpt_amp;
  output wire [TRN_FPT_DRIFT_W-1:0] fpt_drift;
  output wire run_sts_done;
  output wire [TIME_W-1:0] fpt_sts_ts;
  output wire [FP_W-1:0] fpt_sts_fp;
  output wire [TRN_FPT_PNR_W-1:0] fpt_sts_pnr;
  output wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  output wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  output wire [TRN_FPT_AMP_W-1:0] fpt_sts_amp;
  output signed [OFFSET_W-1:0] run_sts_fine;
  output reg run_path_done;
  output reg [MAG_W-1:0] run_path_mag;
  output wire [SUM_W-1:0] run_path_ref;

  // Attempt settings
  reg [LEN_W-1:0] len_r;
  reg [TIME_W-1:0] marker_r;
  reg [7:0] noise_mult_r;
  reg [7:0] peak_frac_r;
  reg [TRN_FP_BACK_W-1:0] back_raw_r;
  reg [TRN_FP_BACK_W-1:0] back_r;
  reg [TRN_FP_BACK_W-1:0] offset_r;
  reg [SHIFT_W-1:0] log2_r;
  reg [TRN_FPT_ANT_W-1:0] ant_r;
  reg [TRN_FPT_PNR_W-1:0] pnr_min_r;

  // Captured from the accumulator
  reg [TIME_W-1:0] sfd_time_r;
  reg [TRN_FPT_SYM_W-1:0] symbols_r;
  reg [TRN_FPT_SYM_W-1:0] drift_count_r;
  reg [TRN_FPT_SLIP_W-1:0] slip_r;
  reg [TRN_FPT_DRIFT_W-1:0] drift_ref_r;
  reg [TRN_FPT_DSUM_W-1:0] drift_sum_r;

  // Drift correction
  reg signed [DPROD_W-1:0] drift_prod_r;
  reg [DV_W-1:0] drift_abs_r;
  reg drift_neg_r;
  reg [TRN_FPT_DRIFT_W-1:0] drift_r;

  // Intermediate results
  reg [TRN_FPT_ST_W-1:0] state_r;
  reg [TAP_W-1:0] peak_tap_r;
  reg [MAG_W-1:0] peak_mag_r;
  reg [LEN_W-1:0] wrap_r;
  reg [SUM_W-1:0] noise_sum_r;
  reg [MAG_W-1:0] thr_noise_r;
  reg [MAG_W-1:0] thr_peak_r;
  reg [QUO_W-1:0] pnr_r;
  reg signed [POS_W-1:0] first_r;
  reg [TAP_W-1:0] first_tap_r;
  reg [MAG_W-1:0] mid_r;
  reg signed [MAG_W+2:0] curve_r;
  reg [MAG_W-1:0] slope_r;
  reg slope_neg_r;
  reg signed [FRAC_W-1:0] frac_r;
  reg [QUO_W-1:0] amp_r;
  reg [TRN_CIR_W-1:0] tap_i_r;
  reg [TRN_CIR_W-1:0] tap_q_r;
  reg [TIME_W-1:0] stamp_r;
  reg signed [OFFSET_W-1:0] offset_fine_r;

  // Path test reads
  reg [TRN_STS_TAP_AW-1:0] ref_tap_r;
  reg [REF_W-1:0] ref_left_r;

  // Launch pulses for the sequential blocks
  reg rd_start_r;
  reg signed [POS_W-1:0] rd_first_r;
  reg signed [POS_W-1:0] rd_last_r;
  reg peak_clear_r;
  reg noise_clear_r;
  reg edge_clear_r;
  reg mul_start_r;
  reg div_start_r;

  wire rd_clear;
  wire grp_valid;
  wire [DATA_W-1:0] grp_data;
  wire rd_error;
  wire peak_done;
  wire [TAP_W-1:0] peak_tap;
  wire [MAG_W-1:0] peak_mag;
  wire noise_done;
  wire [SUM_W-1:0] noise_sum;
  wire edge_done;
  wire signed [POS_W-1:0] edge_pos;
  wire [MAG_W-1:0] edge_prev;
  wire [MAG_W-1:0] edge_mid;
  wire [MAG_W-1:0] edge_next;
  wire mul_done;
  wire div_done;
  wire [QUO_W-1:0] div_quo;

  wire stop;
  wire sts_load;
  wire path_load;
  wire signed [POS_W-1:0] ref_first;
  wire publish;
  wire [TRN_FP_BACK_W-1:0] sts_back;
  wire [RAW_W-1:0] len_raw;
  wire [LEN_W-1:0] len_next;
  wire [LEN_W-1:0] len_less;
  wire [TRN_FP_BACK_W-1:0] back_limit;
  wire [LEN_W-1:0] wrap_start;
  wire signed [POS_W-1:0] edge_low;
  wire signed [POS_W-1:0] edge_high;
  wire [MAG_W-1:0] thr_noise_next;
  wire [MAG_W-1:0] thr_peak_next;
  wire signed [MAG_W+2:0] curve;
  wire signed [MAG_W+1:0] slope;
  wire [FRAC_W-2:0] frac_mag;
  wire signed [DPROD_W-1:0] drift_prod_next;
  wire drift_neg_next;
  wire [DV_W-1:0] drift_abs_next;
  wire [QUO_W-1:0] drift_quo;
  wire [TAP_W-1:0] first_wrap;
  wire signed [POS_W:0] first_slip;
  wire signed [OFFSET_W-1:0] fine_pos;
  wire signed [OFFSET_W-1:0] fine_wrap;
  wire [TIME_W-1:0] ant_ext;
  wire signed [OFFSET_W-1:0] frac_ext;
  wire [TIME_W-1:0] drift_ext;

  assign stop = seq_stop || rd_error;
  assign rd_clear = stop || seq_start;
  assign sts_load = run_sts_start && (state_r == TRN_FPT_ST_IDLE) && !stop && !seq_start;
  assign path_load = run_path_start && eng_sts && (state_r == TRN_FPT_ST_IDLE) && !stop && !seq_start;
  assign publish = (state_r == TRN_FPT_ST_SUM) && !stop && !seq_start;
  assign sts_back = (back_raw_r < STS_BACK_MAX) ? back_raw_r : STS_BACK_MAX;

  // Symbol length P = 2LS, limited to 8 .. 1024
  assign len_raw = cfg_frame_s16 ? {cfg_frame_l, 5'b00000} : {2'b00, cfg_frame_l, 3'b000};
  assign len_next = (len_raw > RAW_MAX) ? RAW_MAX[LEN_W-1:0] :
      (len_raw < RAW_MIN) ? RAW_MIN[LEN_W-1:0] : len_raw[LEN_W-1:0];

  // Search depth B = min(BACK, P - 1)
  assign len_less = len_r - 1'b1;
  assign back_limit = ({1'b0, back_raw_r} < len_less) ? back_raw_r : len_less[TRN_FP_BACK_W-1:0];

  // Noise window start before reduction modulo P
  assign wrap_start = {1'b0, peak_tap} + {1'b0, offset_r};

  // Search window pk - B to pk
  assign edge_high = $signed({{(POS_W - TAP_W) {1'b0}}, peak_tap_r});
  assign edge_low = edge_high - $signed({{(POS_W - TRN_FP_BACK_W) {1'b0}}, back_r});

  // First path as a tap number in 0 .. P-1
  assign first_wrap = first_r[TAP_W-1:0] + len_r[TAP_W-1:0];

  // Fine position 64F + frac and its slip-corrected form
  assign first_slip = {first_r[POS_W-1], first_r} + {{(POS_W - 1) {slip_r[1]}}, slip_r};
  assign frac_ext = {{(OFFSET_W - FRAC_W) {frac_r[FRAC_W-1]}}, frac_r};
  assign fine_pos = $signed({first_slip, {TRN_FPT_FRAC_BITS{1'b0}}}) + frac_ext;
  assign fine_wrap = $signed({first_r[POS_W-1], first_r, {TRN_FPT_FRAC_BITS{1'b0}}}) + frac_ext;
  assign ant_ext = {{(TIME_W - TRN_FPT_ANT_W) {ant_r[TRN_FPT_ANT_W-1]}}, ant_r};
  assign run_sts_fine = fine_wrap;
  assign run_path_ref = noise_sum;
  assign ref_first = $signed({{(POS_W - TRN_STS_TAP_AW) {1'b0}}, ref_tap_r});
  assign drift_ext = {{(TIME_W - TRN_FPT_DRIFT_W) {drift_r[TRN_FPT_DRIFT_W-1]}}, drift_r};

  // Register the attempt settings, then the fixed STS settings when the STS run starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_r <= TRN_FPT_LEN_MIN[LEN_W-1:0];
      marker_r <= {TIME_W{1'b0}};
      noise_mult_r <= 8'd0;
      peak_frac_r <= 8'd0;
      back_raw_r <= {TRN_FP_BACK_W{1'b0}};
      offset_r <= {TRN_FP_BACK_W{1'b0}};
      log2_r <= {SHIFT_W{1'b0}};
      ant_r <= {TRN_FPT_ANT_W{1'b0}};
      pnr_min_r <= {TRN_FPT_PNR_W{1'b0}};
    end else if (seq_start) begin
      len_r <= len_next;
      marker_r <= cfg_frame_s16 ? MARKER_S16 : MARKER_S4;
      noise_mult_r <= cfg_fp_noise_mult;
      peak_frac_r <= cfg_fp_peak_frac;
      back_raw_r <= cfg_fp_back;
      offset_r <= cfg_fp_noise_offset;
      log2_r <= (cfg_fp_noise_log2 > LOG2_MAX) ? LOG2_MAX[SHIFT_W-1:0] :
          cfg_fp_noise_log2[SHIFT_W-1:0];
      ant_r <= cfg_ant_delay;
      pnr_min_r <= cfg_fp_pnr_min;
    end else if (sts_load) begin
      len_r <= STS_LEN;
      marker_r <= {
        {(TIME_W - TRN_STS_ORIGIN_W - TRN_FPT_FRAC_BITS) {1'b0}},
        run_sts_origin,
        {TRN_FPT_FRAC_BITS{1'b0}}
      };
      offset_r <= STS_OFFSET;
      log2_r <= STS_LOG2[SHIFT_W-1:0];
    end
  end

  // Run the steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_r <= TRN_FPT_ST_IDLE;
      back_r <= {TRN_FP_BACK_W{1'b0}};
      sfd_time_r <= {TIME_W{1'b0}};
      symbols_r <= {TRN_FPT_SYM_W{1'b0}};
      drift_count_r <= {TRN_FPT_SYM_W{1'b0}};
      slip_r <= {TRN_FPT_SLIP_W{1'b0}};
      drift_ref_r <= {TRN_FPT_DRIFT_W{1'b0}};
      drift_sum_r <= {TRN_FPT_DSUM_W{1'b0}};
      drift_prod_r <= {DPROD_W{1'b0}};
      drift_abs_r <= {DV_W{1'b0}};
      drift_neg_r <= 1'b0;
      drift_r <= {TRN_FPT_DRIFT_W{1'b0}};
      peak_tap_r <= {TAP_W{1'b0}};
      peak_mag_r <= {MAG_W{1'b0}};
      wrap_r <= {LEN_W{1'b0}};
      noise_sum_r <= {SUM_W{1'b0}};
      thr_noise_r <= {MAG_W{1'b0}};
      thr_peak_r <= {MAG_W{1'b0}};
      pnr_r <= {QUO_W{1'b0}};
      first_r <= {POS_W{1'b0}};
      first_tap_r <= {TAP_W{1'b0}};
      mid_r <= {MAG_W{1'b0}};
      curve_r <= {(MAG_W + 3) {1'b0}};
      slope_r <= {MAG_W{1'b0}};
      slope_neg_r <= 1'b0;
      frac_r <= {FRAC_W{1'b0}};
      amp_r <= {QUO_W{1'b0}};
      tap_i_r <= {TRN_CIR_W{1'b0}};
      tap_q_r <= {TRN_CIR_W{1'b0}};
      stamp_r <= {TIME_W{1'b0}};
      offset_fine_r <= {OFFSET_W{1'b0}};
      ref_tap_r <= {TRN_STS_TAP_AW{1'b0}};
      ref_left_r <= {REF_W{1'b0}};
      run_path_done <= 1'b0;
      run_path_mag <= {MAG_W{1'b0}};
      rd_start_r <= 1'b0;
      rd_first_r <= {POS_W{1'b0}};
      rd_last_r <= {POS_W{1'b0}};
      peak_clear_r <= 1'b0;
      noise_clear_r <= 1'b0;
      edge_clear_r <= 1'b0;
      mul_start_r <= 1'b0;
      div_start_r <= 1'b0;
      eng_sts <= 1'b0;
    end else begin
      run_path_done <= 1'b0;
      rd_start_r <= 1'b0;
      peak_clear_r <= 1'b0;
      noise_clear_r <= 1'b0;
      edge_clear_r <= 1'b0;
      mul_start_r <= 1'b0;
      div_start_r <= 1'b0;

      if (stop) begin
        state_r <= TRN_FPT_ST_IDLE;
        eng_sts <= 1'b0;
      end else if (seq_start) begin
        state_r <= TRN_FPT_ST_WAIT;
        eng_sts <= 1'b0;
        sfd_time_r <= {TIME_W{1'b0}};
        symbols_r <= {TRN_FPT_SYM_W{1'b0}};
        drift_count_r <= {TRN_FPT_SYM_W{1'b0}};
        slip_r <= {TRN_FPT_SLIP_W{1'b0}};
        drift_ref_r <= {TRN_FPT_DRIFT_W{1'b0}};
        drift_sum_r <= {TRN_FPT_DSUM_W{1'b0}};
      end else begin
        case (state_r)

          // Start the STS run on the sequence window, with its own drift fractions and no slip
          TRN_FPT_ST_IDLE: begin
            if (sts_load) begin
              eng_sts <= 1'b1;
              symbols_r <= run_sts_symbols;
              slip_r <= {TRN_FPT_SLIP_W{1'b0}};
              drift_ref_r <= run_sts_drift_ref;
              drift_sum_r <= run_sts_drift_sum;
              drift_count_r <= run_sts_drift_count;
              back_r <= sts_back;
              rd_start_r <= 1'b1;
              rd_first_r <= {POS_W{1'b0}};
              rd_last_r <= $signed({{(POS_W - LEN_W) {1'b0}}, STS_LEN}) - 1;
              peak_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_PEAK;
            end else if (path_load) begin
              rd_start_r <= 1'b1;
              rd_first_r <= $signed({{(POS_W - TRN_STS_TAP_AW) {1'b0}}, run_path_tap});
              rd_last_r <= $signed({{(POS_W - TRN_STS_TAP_AW) {1'b0}}, run_path_tap}) + 1;
              ref_tap_r <= run_path_tap + REF_OFFSET;
              peak_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_PATH;
            end
          end

          // Wait for the final CIR, then sweep all taps for the peak
          TRN_FPT_ST_WAIT: begin
            if (pac_sfd) begin
              sfd_time_r <= pac_sfd_time;
            end
            if (pac_done) begin
              symbols_r <= pac_symbols;
              drift_count_r <= pac_symbols;
              slip_r <= pac_slip_pending;
              drift_ref_r <= pac_drift_ref;
              drift_sum_r <= pac_drift_sum;
              back_r <= back_limit;
              rd_start_r <= 1'b1;
              rd_first_r <= {POS_W{1'b0}};
              rd_last_r <= $signed({{(POS_W - LEN_W) {1'b0}}, len_r}) - 1;
              peak_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_PEAK;
            end
          end

          TRN_FPT_ST_PEAK: begin
            if (peak_done) begin
              peak_tap_r <= peak_tap;
              peak_mag_r <= peak_mag;
              wrap_r <= wrap_start;
              state_r <= TRN_FPT_ST_WRAP;
            end
          end

          // Reduce the noise window start modulo P, one subtraction a cycle
          TRN_FPT_ST_WRAP: begin
            if (wrap_r >= len_r) begin
              wrap_r <= wrap_r - len_r;
            end else begin
              rd_start_r <= 1'b1;
              rd_first_r <= $signed({{(POS_W - LEN_W) {1'b0}}, wrap_r});
              rd_last_r <= $signed({{(POS_W - LEN_W) {1'b0}}, wrap_r}) + (1 << log2_r) - 1;
              noise_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_NOISE;
            end
          end

          TRN_FPT_ST_NOISE: begin
            if (noise_done) begin
              noise_sum_r <= noise_sum;
              mul_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_NOISE_MUL;
            end
          end

          TRN_FPT_ST_NOISE_MUL: begin
            if (mul_done) begin
              state_r <= TRN_FPT_ST_NOISE_THR;
            end
          end

          // Limit the noise threshold to the magnitude range
          TRN_FPT_ST_NOISE_THR: begin
            thr_noise_r <= thr_noise_next;
            mul_start_r <= 1'b1;
            state_r <= TRN_FPT_ST_PEAK_MUL;
          end

          TRN_FPT_ST_PEAK_MUL: begin
            if (mul_done) begin
              thr_peak_r <= thr_peak_next;
              div_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_PNR;
            end
          end

          // Peak to noise, then sweep back from the peak
          TRN_FPT_ST_PNR: begin
            if (div_done) begin
              pnr_r <= div_quo;
              rd_start_r <= 1'b1;
              rd_first_r <= $signed(
                  {{(POS_W - TAP_W) {1'b0}}, peak_tap_r}
              ) - $signed(
                  {{(POS_W - TRN_FP_BACK_W) {1'b0}}, back_r}
              ) - 1;
              rd_last_r <= $signed({{(POS_W - TAP_W) {1'b0}}, peak_tap_r}) + 1;
              edge_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_EDGE;
            end
          end

          TRN_FPT_ST_EDGE: begin
            if (edge_done) begin
              first_r <= edge_pos;
              mid_r   <= edge_mid;
              state_r <= TRN_FPT_ST_CURVE;
            end
          end

          TRN_FPT_ST_CURVE: begin
            first_tap_r <= first_r[POS_W-1] ? first_wrap : first_r[TAP_W-1:0];
            curve_r <= curve;
            slope_neg_r <= slope[MAG_W+1];
            slope_r <= slope[MAG_W+1] ? -slope[MAG_W-1:0] : slope[MAG_W-1:0];
            state_r <= TRN_FPT_ST_SHAPE;
          end

          // Interpolate only when the parabola has a maximum
          TRN_FPT_ST_SHAPE: begin
            if (curve_r > 0) begin
              div_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_FRAC;
            end else begin
              frac_r <= {FRAC_W{1'b0}};
              div_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_AMP;
            end
          end

          TRN_FPT_ST_FRAC: begin
            if (div_done) begin
              frac_r <= slope_neg_r ? -$signed({1'b0, frac_mag}) : $signed({1'b0, frac_mag});
              div_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_AMP;
            end
          end

          // Amplitude per symbol, then fetch the first-path tap
          TRN_FPT_ST_AMP: begin
            if (div_done) begin
              amp_r <= div_quo;
              rd_start_r <= 1'b1;
              rd_first_r <= $signed({{(POS_W - TAP_W) {1'b0}}, first_tap_r});
              rd_last_r <= $signed({{(POS_W - TAP_W) {1'b0}}, first_tap_r});
              state_r <= TRN_FPT_ST_FETCH;
            end
          end

          TRN_FPT_ST_FETCH: begin
            if (grp_valid) begin
              tap_i_r <= grp_data[first_tap_r[LANE_W-1:0]*TRN_CIR_DATA_W+:TRN_CIR_W];
              tap_q_r <= grp_data[first_tap_r[LANE_W-1:0]*TRN_CIR_DATA_W+TRN_CIR_W+:TRN_CIR_W];
              stamp_r <= sfd_time_r + ant_ext;
              offset_fine_r <= fine_pos;
              state_r <= TRN_FPT_ST_STAMP;
            end
          end

          TRN_FPT_ST_STAMP: begin
            stamp_r <= stamp_r + marker_r;
            drift_prod_r <= drift_prod_next;
            state_r <= TRN_FPT_ST_DRIFT_MUL;
          end

          // Drift correction, 64 (N R - T) / (N 2^14) rounded half away from zero
          TRN_FPT_ST_DRIFT_MUL: begin
            drift_abs_r <= drift_abs_next;
            drift_neg_r <= drift_neg_next;
            if (drift_count_r == {TRN_FPT_SYM_W{1'b0}}) begin
              drift_r <= {TRN_FPT_DRIFT_W{1'b0}};
              state_r <= TRN_FPT_ST_SUM;
            end else begin
              div_start_r <= 1'b1;
              state_r <= TRN_FPT_ST_DRIFT_DIV;
            end
          end

          TRN_FPT_ST_DRIFT_DIV: begin
            if (div_done) begin
              drift_r <= drift_neg_r ? -drift_quo : drift_quo;
              state_r <= TRN_FPT_ST_DRIFT_ADD;
            end
          end

          TRN_FPT_ST_DRIFT_ADD: begin
            stamp_r <= stamp_r + drift_ext;
            state_r <= TRN_FPT_ST_SUM;
          end

          // Hand the run to the result registers
          TRN_FPT_ST_SUM: begin
            state_r <= TRN_FPT_ST_IDLE;
          end

          // Larger path tap, then the reference taps of the same rows, one pair a sweep
          TRN_FPT_ST_PATH: begin
            if (peak_done) begin
              run_path_mag <= peak_mag;
              rd_start_r <= 1'b1;
              rd_first_r <= ref_first;
              rd_last_r <= ref_first + 1;
              ref_tap_r <= ref_tap_r + REF_STEP;
              ref_left_r <= REF_LAST;
              noise_clear_r <= 1'b1;
              state_r <= TRN_FPT_ST_REF;
            end
          end

          TRN_FPT_ST_REF: begin
            if (noise_done && ref_left_r == {REF_W{1'b0}}) begin
              run_path_done <= 1'b1;
              state_r <= TRN_FPT_ST_IDLE;
            end else if (noise_done) begin
              rd_start_r <= 1'b1;
              rd_first_r <= ref_first;
              rd_last_r  <= ref_first + 1;
              ref_tap_r  <= ref_tap_r + REF_STEP;
              ref_left_r <= ref_left_r - 1'b1;
            end
          end

          default: begin
            state_r <= state_r;
          end

        endcase
      end
    end
  end

  trn_fpt_sweep #(
      .TAPS (TAPS),
      .TAP_W(TAP_W),
      .LEN_W(LEN_W),
      .POS_W(POS_W)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_clear    (rd_clear),
      .rd_start    (rd_start_r),
      .rd_first    (rd_first_r),
      .rd_last     (rd_last_r),
      .cir_len     (len_r),
      .eng_rd_valid(eng_rd_valid),
      .eng_rd_data (eng_rd_data),
      .eng_rd_error(eng_rd_error),
      .eng_rd_req  (eng_rd_req),
      .eng_rd_tap  (eng_rd_tap),
      .peak_clear  (peak_clear_r),
      .peak_en     (state_r == TRN_FPT_ST_PEAK || state_r == TRN_FPT_ST_PATH),
      .noise_clear (noise_clear_r),
      .noise_en    (state_r == TRN_FPT_ST_NOISE || state_r == TRN_FPT_ST_REF),
      .edge_clear  (edge_clear_r),
      .edge_en     (state_r == TRN_FPT_ST_EDGE),
      .edge_low    (edge_low),
      .edge_high   (edge_high),
      .thr_noise   (thr_noise_r),
      .thr_peak    (thr_peak_r),
      .grp_valid   (grp_valid),
      .grp_data    (grp_data),
      .rd_error    (rd_error),
      .peak_done   (peak_done),
      .peak_tap    (peak_tap),
      .peak_mag    (peak_mag),
      .noise_done  (noise_done),
      .noise_sum   (noise_sum),
      .edge_done   (edge_done),
      .edge_pos    (edge_pos),
      .edge_prev   (edge_prev),
      .edge_mid    (edge_mid),
      .edge_next   (edge_next)
  );

  trn_fpt_ops u_ops (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_clear       (rd_clear),
      .mul_start      (mul_start_r),
      .div_start      (div_start_r),
      .state_r        (state_r),
      .log2_r         (log2_r),
      .noise_mult_r   (noise_mult_r),
      .peak_frac_r    (peak_frac_r),
      .noise_sum_r    (noise_sum_r),
      .peak_mag_r     (peak_mag_r),
      .mid_r          (mid_r),
      .curve_r        (curve_r),
      .slope_r        (slope_r),
      .symbols_r      (symbols_r),
      .drift_count_r  (drift_count_r),
      .drift_ref_r    (drift_ref_r),
      .drift_sum_r    (drift_sum_r),
      .drift_prod_r   (drift_prod_r),
      .drift_abs_r    (drift_abs_r),
      .edge_prev      (edge_prev),
      .edge_mid       (edge_mid),
      .edge_next      (edge_next),
      .mul_done       (mul_done),
      .div_done       (div_done),
      .div_quo        (div_quo),
      .thr_noise_next (thr_noise_next),
      .thr_peak_next  (thr_peak_next),
      .curve          (curve),
      .slope          (slope),
      .frac_mag       (frac_mag),
      .drift_prod_next(drift_prod_next),
      .drift_neg_next (drift_neg_next),
      .drift_abs_next (drift_abs_next),
      .drift_quo      (drift_quo)
  );

  trn_fpt_result #(
      .TAP_W(TAP_W),
      .POS_W(POS_W)
  ) u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .res_clear     (seq_start && !stop),
      .res_publish   (publish),
      .res_sts       (eng_sts),
      .cir_len       (len_r[TAP_W-1:0]),
      .pnr_min       (pnr_min_r),
      .stamp_base    (stamp_r),
      .stamp_fine    (offset_fine_r),
      .fine_pos      (fine_wrap),
      .pnr           (pnr_r),
      .amp           (amp_r),
      .drift         (drift_r),
      .tap_i         (tap_i_r),
      .tap_q         (tap_q_r),
      .fpt_pre_valid (fpt_pre_valid),
      .fpt_error     (fpt_error),
      .fpt_error_code(fpt_error_code),
      .fpt_ts        (fpt_ts),
      .fpt_fp        (fpt_fp),
      .fpt_pnr       (fpt_pnr),
      .fpt_tap_i     (fpt_tap_i),
      .fpt_tap_q     (fpt_tap_q),
      .fpt_amp       (fpt_amp),
      .fpt_drift     (fpt_drift),
      .run_sts_done  (run_sts_done),
      .fpt_sts_ts    (fpt_sts_ts),
      .fpt_sts_fp    (fpt_sts_fp),
      .fpt_sts_pnr   (fpt_sts_pnr),
      .fpt_sts_tap_i (fpt_sts_tap_i),
      .fpt_sts_tap_q (fpt_sts_tap_q),
      .fpt_sts_amp   (fpt_sts_amp)
  );

endmodule

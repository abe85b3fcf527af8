// Configuration shadow

module trn_seq_shadow (
    clk,
    rst_n,
    arm_go,
    reg_frame,
    reg_sfd_pattern,
    code_image,
    reg_fe_dc,
    reg_fe_gain,
    reg_agc_cfg,
    reg_agc_target,
    reg_agc_timing,
    reg_nco_freq,
    reg_trk_cfg,
    reg_trk_step,
    reg_trk_limit,
    reg_drift_ratio,
    reg_acq_cfg,
    reg_acq_thresh,
    reg_acq_timeout,
    reg_recip_p,
    reg_sfd_cfg,
    reg_sfd_thresh,
    reg_fp_cfg,
    reg_fp_noise,
    reg_ant_delay,
    reg_fp_quality,
    reg_sts_limits,
    reg_path_limit,
    reg_sts_cfg,
    reg_pld_cfg,
    sts_key,
    sts_counter,
    sts_fresh,
    cfg_code,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_frame_sfd16,
    cfg_frame_sts_blocks,
    cfg_frame_pld_en,
    cfg_frame_pld_burst,
    cfg_sfd_pattern,
    cfg_fe_dc_en,
    cfg_fe_dc_shift,
    cfg_fe_dgain,
    cfg_agc_en,
    cfg_agc_win_log2,
    cfg_agc_step,
    cfg_agc_init_gain,
    cfg_agc_target_lo,
    cfg_agc_target_hi,
    cfg_agc_sat_max,
    cfg_agc_holdoff,
    cfg_agc_settle,
    cfg_nco_freq,
    cfg_trk_en,
    cfg_trk_kp_shift,
    cfg_trk_ki_shift,
    cfg_trk_drift_en,
    cfg_trk_kp_start,
    cfg_trk_ki_start,
    cfg_trk_events,
    cfg_trk_limit,
    cfg_drift_ratio,
    cfg_acq_mag_shift,
    cfg_acq_leak_shift,
    cfg_acq_confirm,
    cfg_acq_cfo_symbols,
    cfg_acq_thr,
    cfg_acq_timeout,
    cfg_recip_p,
    cfg_sfd_timeout,
    cfg_sfd_mismatch_max,
    cfg_sfd_plus,
    cfg_sfd_corr,
    cfg_sfd_false,
    cfg_fp_noise_mult,
    cfg_fp_peak_frac,
    cfg_fp_back,
    cfg_fp_noise_offset,
    cfg_fp_noise_log2,
    cfg_ant_delay,
    cfg_fp_pnr_min,
    cfg_sts_key,
    cfg_sts_counter,
    cfg_sts_fresh,
    cfg_sts_trk_en,
    cfg_sts_pnr_min,
    cfg_sts_amp_min,
    cfg_path_limit,
    cfg_path_mult,
    cfg_pld_trk_en,
    cfg_pld_soft_shift
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire arm_go;
  input wire [31:0] reg_frame;
  input wire [31:0] reg_sfd_pattern;
  input wire [2*TRN_L_MAX-1:0] code_image;
  input wire [31:0] reg_fe_dc;
  input wire [31:0] reg_fe_gain;
  input wire [31:0] reg_agc_cfg;
  input wire [31:0] reg_agc_target;
  input wire [31:0] reg_agc_timing;
  input wire [31:0] reg_nco_freq;
  input wire [31:0] reg_trk_cfg;
  input wire [31:0] reg_trk_step;
  input wire [31:0] reg_trk_limit;
  input wire [31:0] reg_drift_ratio;
  input wire [31:0] reg_acq_cfg;
  input wire [31:0] reg_acq_thresh;
  input wire [31:0] reg_acq_timeout;
  input wire [31:0] reg_recip_p;
  input wire [31:0] reg_sfd_cfg;
  input wire [31:0] reg_sfd_thresh;
  input wire [31:0] reg_fp_cfg;
  input wire [31:0] reg_fp_noise;
  input wire [31:0] reg_ant_delay;
  input wire [31:0] reg_fp_quality;
  input wire [31:0] reg_sts_limits;
  input wire [31:0] reg_path_limit;
  input wire [31:0] reg_sts_cfg;
  input wire [31:0] reg_pld_cfg;
  input wire [TRN_AES_W-1:0] sts_key;
  input wire [TRN_AES_W-1:0] sts_counter;
  input wire sts_fresh;
  output reg [2*TRN_L_MAX-1:0] cfg_code;
  output reg [TRN_L_W-1:0] cfg_frame_l;
  output reg cfg_frame_s16;
  output reg cfg_frame_sfd16;
  output reg [TRN_FRAME_STS_BLOCKS_W-1:0] cfg_frame_sts_blocks;
  output reg cfg_frame_pld_en;
  output reg [TRN_FRAME_PLD_BURST_W-1:0] cfg_frame_pld_burst;
  output reg [31:0] cfg_sfd_pattern;
  output reg cfg_fe_dc_en;
  output reg [TRN_DC_SHIFT_W-1:0] cfg_fe_dc_shift;
  output reg [7:0] cfg_fe_dgain;
  output reg cfg_agc_en;
  output reg [TRN_AGC_WIN_W-1:0] cfg_agc_win_log2;
  output reg [TRN_AGC_STEP_W-1:0] cfg_agc_step;
  output reg [TRN_GAIN_W-1:0] cfg_agc_init_gain;
  output reg [7:0] cfg_agc_target_lo;
  output reg [7:0] cfg_agc_target_hi;
  output reg [TRN_AGC_SAT_W-1:0] cfg_agc_sat_max;
  output reg [TRN_AGC_HOLDOFF_W-1:0] cfg_agc_holdoff;
  output reg [TRN_AGC_SETTLE_W-1:0] cfg_agc_settle;
  output reg [TRN_FREQ_W-1:0] cfg_nco_freq;
  output reg cfg_trk_en;
  output reg [TRN_TRK_KP_W-1:0] cfg_trk_kp_shift;
  output reg [TRN_TRK_KI_W-1:0] cfg_trk_ki_shift;
  output reg cfg_trk_drift_en;
  output reg [TRN_TRK_KP_W-1:0] cfg_trk_kp_start;
  output reg [TRN_TRK_KI_W-1:0] cfg_trk_ki_start;
  output reg [TRN_TRK_EVENTS_W-1:0] cfg_trk_events;
  output reg [TRN_TRK_LIMIT_W-1:0] cfg_trk_limit;
  output reg [15:0] cfg_drift_ratio;
  output reg [TRN_ACQ_MAG_SHIFT_W-1:0] cfg_acq_mag_shift;
  output reg [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  output reg [TRN_ACQ_CONFIRM_W-1:0] cfg_acq_confirm;
  output reg [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  output reg [11:0] cfg_acq_thr;
  output reg [TRN_SEQ_TIMEOUT_W-1:0] cfg_acq_timeout;
  output reg [17:0] cfg_recip_p;
  output reg [TRN_SFD_TIMEOUT_W-1:0] cfg_sfd_timeout;
  output reg [TRN_SFD_MISMATCH_W-1:0] cfg_sfd_mismatch_max;
  output reg [7:0] cfg_sfd_plus;
  output reg [7:0] cfg_sfd_corr;
  output reg [7:0] cfg_sfd_false;
  output reg [7:0] cfg_fp_noise_mult;
  output reg [7:0] cfg_fp_peak_frac;
  output reg [TRN_FP_BACK_W-1:0] cfg_fp_back;
  output reg [TRN_POS_W-1:0] cfg_fp_noise_offset;
  output reg [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  output reg [15:0] cfg_ant_delay;
  output reg [TRN_FP_PNR_MIN_W-1:0] cfg_fp_pnr_min;
  output reg [TRN_AES_W-1:0] cfg_sts_key;
  output reg [TRN_AES_W-1:0] cfg_sts_counter;
  output reg cfg_sts_fresh;
  output reg cfg_sts_trk_en;
  output reg [15:0] cfg_sts_pnr_min;
  output reg [15:0] cfg_sts_amp_min;
  output reg [15:0] cfg_path_limit;
  output reg [7:0] cfg_path_mult;
  output reg cfg_pld_trk_en;
  output reg [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] cfg_pld_soft_shift;

  // Register bits that no field uses
  wire unused_bits;

  assign unused_bits = ^{
    reg_fe_gain[31:8],
    reg_agc_target[31:28],
    reg_agc_timing[31:24],
    reg_nco_freq[31:24],
    reg_trk_step[31:20],
    reg_trk_step[15:13],
    reg_trk_step[7:4],
    reg_trk_limit[31:16],
    reg_drift_ratio[31:16],
    reg_acq_cfg[31:20],
    reg_acq_cfg[15],
    reg_acq_cfg[11:7],
    reg_acq_thresh[31:12],
    reg_acq_timeout[31:24],
    reg_recip_p[31:18],
    reg_sfd_cfg[31:16],
    reg_sfd_thresh[31:24],
    reg_fp_cfg[31:26],
    reg_fp_noise[31:20],
    reg_fp_noise[15:10],
    reg_ant_delay[31:16],
    reg_fp_quality[31:16],
    reg_path_limit[31:24]
  };

  // Copy the key and counter set at arm
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sts_key <= {TRN_AES_W{1'b0}};
      cfg_sts_counter <= {TRN_AES_W{1'b0}};
      cfg_sts_fresh <= 1'b0;
      cfg_sts_trk_en <= TRN_STS_CFG_RESET[TRN_STS_CFG_TRK_EN];
      cfg_sts_pnr_min <= TRN_STS_LIMITS_RESET[TRN_STS_PNR_MIN_LSB+:16];
      cfg_sts_amp_min <= TRN_STS_LIMITS_RESET[TRN_STS_AMP_MIN_LSB+:16];
      cfg_path_limit <= TRN_PATH_LIMIT_RESET[TRN_PATH_LIMIT_LSB+:16];
      cfg_path_mult <= TRN_PATH_LIMIT_RESET[TRN_PATH_MULT_LSB+:8];
    end else if (arm_go) begin
      cfg_sts_key <= sts_key;
      cfg_sts_counter <= sts_counter;
      cfg_sts_fresh <= sts_fresh;
      cfg_sts_trk_en <= reg_sts_cfg[TRN_STS_CFG_TRK_EN];
      cfg_sts_pnr_min <= reg_sts_limits[TRN_STS_PNR_MIN_LSB+:16];
      cfg_sts_amp_min <= reg_sts_limits[TRN_STS_AMP_MIN_LSB+:16];
      cfg_path_limit <= reg_path_limit[TRN_PATH_LIMIT_LSB+:16];
      cfg_path_mult <= reg_path_limit[TRN_PATH_MULT_LSB+:8];
    end
  end

  // Load the shadow copy at arm
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_code <= {(2 * TRN_L_MAX) {1'b0}};
      cfg_frame_l <= TRN_SEQ_RESET_FRAME[TRN_FRAME_L_LSB+:TRN_L_W];
      cfg_frame_s16 <= TRN_SEQ_RESET_FRAME[TRN_FRAME_S16];
      cfg_frame_sfd16 <= TRN_SEQ_RESET_FRAME[TRN_FRAME_SFD16];
      cfg_frame_sts_blocks <= TRN_SEQ_RESET_FRAME[TRN_FRAME_STS_BLOCKS_LSB+:TRN_FRAME_STS_BLOCKS_W];
      cfg_frame_pld_en <= TRN_SEQ_RESET_FRAME[TRN_FRAME_PLD_EN];
      cfg_frame_pld_burst <= TRN_SEQ_RESET_FRAME[TRN_FRAME_PLD_BURST_LSB+:TRN_FRAME_PLD_BURST_W];
      cfg_sfd_pattern <= 32'd0;
      cfg_fe_dc_en <= TRN_SEQ_RESET_FE_DC[TRN_DC_EN];
      cfg_fe_dc_shift <= TRN_SEQ_RESET_FE_DC[TRN_DC_SHIFT_LSB+:TRN_DC_SHIFT_W];
      cfg_fe_dgain <= TRN_SEQ_RESET_FE_GAIN[7:0];
      cfg_agc_en <= TRN_SEQ_RESET_AGC_CFG[TRN_AGC_EN];
      cfg_agc_win_log2 <= TRN_SEQ_RESET_AGC_CFG[TRN_AGC_WIN_LSB+:TRN_AGC_WIN_W];
      cfg_agc_step <= TRN_SEQ_RESET_AGC_CFG[TRN_AGC_STEP_LSB+:TRN_AGC_STEP_W];
      cfg_agc_init_gain <= TRN_SEQ_RESET_AGC_CFG[TRN_AGC_INIT_LSB+:TRN_GAIN_W];
      cfg_agc_target_lo <= TRN_SEQ_RESET_AGC_TARGET[TRN_AGC_LO_LSB+:8];
      cfg_agc_target_hi <= TRN_SEQ_RESET_AGC_TARGET[TRN_AGC_HI_LSB+:8];
      cfg_agc_sat_max <= TRN_SEQ_RESET_AGC_TARGET[TRN_AGC_SAT_LSB+:TRN_AGC_SAT_W];
      cfg_agc_holdoff <= TRN_SEQ_RESET_AGC_TIMING[TRN_AGC_HOLDOFF_LSB+:TRN_AGC_HOLDOFF_W];
      cfg_agc_settle <= TRN_SEQ_RESET_AGC_TIMING[TRN_AGC_SETTLE_LSB+:TRN_AGC_SETTLE_W];
      cfg_nco_freq <= {TRN_FREQ_W{1'b0}};
      cfg_trk_en <= TRN_SEQ_RESET_TRK_CFG[TRN_TRK_EN];
      cfg_trk_kp_shift <= TRN_SEQ_RESET_TRK_CFG[TRN_TRK_KP_LSB+:TRN_TRK_KP_W];
      cfg_trk_ki_shift <= TRN_SEQ_RESET_TRK_CFG[TRN_TRK_KI_LSB+:TRN_TRK_KI_W];
      cfg_trk_drift_en <= TRN_SEQ_RESET_TRK_CFG[TRN_TRK_DRIFT_EN];
      cfg_trk_kp_start <= TRN_SEQ_RESET_TRK_STEP[TRN_TRK_KP_START_LSB+:TRN_TRK_KP_W];
      cfg_trk_ki_start <= TRN_SEQ_RESET_TRK_STEP[TRN_TRK_KI_START_LSB+:TRN_TRK_KI_W];
      cfg_trk_events <= TRN_SEQ_RESET_TRK_STEP[TRN_TRK_EVENTS_LSB+:TRN_TRK_EVENTS_W];
      cfg_trk_limit <= TRN_SEQ_RESET_TRK_LIMIT[TRN_TRK_LIMIT_W-1:0];
      cfg_drift_ratio <= TRN_SEQ_RESET_DRIFT[15:0];
      cfg_acq_mag_shift <= TRN_SEQ_RESET_ACQ_CFG[TRN_ACQ_MAG_SHIFT_LSB+:TRN_ACQ_MAG_SHIFT_W];
      cfg_acq_leak_shift <= TRN_SEQ_RESET_ACQ_CFG[TRN_ACQ_LEAK_LSB+:TRN_ACQ_LEAK_W];
      cfg_acq_confirm <= TRN_SEQ_RESET_ACQ_CFG[TRN_ACQ_CONFIRM_LSB+:TRN_ACQ_CONFIRM_W];
      cfg_acq_cfo_symbols <= TRN_SEQ_RESET_ACQ_CFG[TRN_ACQ_CFO_SYM_LSB+:TRN_ACQ_CFO_SYM_W];
      cfg_acq_thr <= TRN_SEQ_RESET_ACQ_THRESH[11:0];
      cfg_acq_timeout <= {TRN_SEQ_TIMEOUT_W{1'b0}};
      cfg_recip_p <= TRN_SEQ_RESET_RECIP_P[17:0];
      cfg_sfd_timeout <= TRN_SEQ_RESET_SFD_CFG[TRN_SFD_TIMEOUT_LSB+:TRN_SFD_TIMEOUT_W];
      cfg_sfd_mismatch_max <= TRN_SEQ_RESET_SFD_CFG[TRN_SFD_MISMATCH_LSB+:TRN_SFD_MISMATCH_W];
      cfg_sfd_plus <= TRN_SEQ_RESET_SFD_THRESH[TRN_SFD_PLUS_LSB+:8];
      cfg_sfd_corr <= TRN_SEQ_RESET_SFD_THRESH[TRN_SFD_CORR_LSB+:8];
      cfg_sfd_false <= TRN_SEQ_RESET_SFD_THRESH[TRN_SFD_FALSE_LSB+:8];
      cfg_fp_noise_mult <= TRN_SEQ_RESET_FP_CFG[TRN_FP_NOISE_MULT_LSB+:8];
      cfg_fp_peak_frac <= TRN_SEQ_RESET_FP_CFG[TRN_FP_PEAK_FRAC_LSB+:8];
      cfg_fp_back <= TRN_SEQ_RESET_FP_CFG[TRN_FP_BACK_LSB+:TRN_FP_BACK_W];
      cfg_fp_noise_offset <= TRN_SEQ_RESET_FP_NOISE[TRN_FP_NOISE_OFFSET_LSB+:TRN_POS_W];
      cfg_fp_noise_log2 <= TRN_SEQ_RESET_FP_NOISE[TRN_FP_NOISE_LOG2_LSB+:TRN_FP_NOISE_LOG2_W];
      cfg_ant_delay <= 16'd0;
      cfg_fp_pnr_min <= TRN_SEQ_RESET_FP_QUALITY[TRN_FP_PNR_MIN_W-1:0];
      cfg_pld_trk_en <= TRN_PLD_CFG_RESET[TRN_PLD_CFG_TRK_EN_LSB];
      cfg_pld_soft_shift <= TRN_PLD_CFG_RESET[TRN_PLD_CFG_SOFT_SHIFT_LSB+:TRN_PLD_CFG_SOFT_SHIFT_W];
    end else if (arm_go) begin
      cfg_code <= code_image;
      cfg_frame_l <= reg_frame[TRN_FRAME_L_LSB+:TRN_L_W];
      cfg_frame_s16 <= reg_frame[TRN_FRAME_S16];
      cfg_frame_sfd16 <= reg_frame[TRN_FRAME_SFD16];
      cfg_frame_sts_blocks <= reg_frame[TRN_FRAME_STS_BLOCKS_LSB+:TRN_FRAME_STS_BLOCKS_W];
      cfg_frame_pld_en <= reg_frame[TRN_FRAME_PLD_EN];
      cfg_frame_pld_burst <= reg_frame[TRN_FRAME_PLD_BURST_LSB+:TRN_FRAME_PLD_BURST_W];
      cfg_sfd_pattern <= reg_sfd_pattern;
      cfg_fe_dc_en <= reg_fe_dc[TRN_DC_EN];
      cfg_fe_dc_shift <= reg_fe_dc[TRN_DC_SHIFT_LSB+:TRN_DC_SHIFT_W];
      cfg_fe_dgain <= reg_fe_gain[7:0];
      cfg_agc_en <= reg_agc_cfg[TRN_AGC_EN];
      cfg_agc_win_log2 <= reg_agc_cfg[TRN_AGC_WIN_LSB+:TRN_AGC_WIN_W];
      cfg_agc_step <= reg_agc_cfg[TRN_AGC_STEP_LSB+:TRN_AGC_STEP_W];
      cfg_agc_init_gain <= reg_agc_cfg[TRN_AGC_INIT_LSB+:TRN_GAIN_W];
      cfg_agc_target_lo <= reg_agc_target[TRN_AGC_LO_LSB+:8];
      cfg_agc_target_hi <= reg_agc_target[TRN_AGC_HI_LSB+:8];
      cfg_agc_sat_max <= reg_agc_target[TRN_AGC_SAT_LSB+:TRN_AGC_SAT_W];
      cfg_agc_holdoff <= reg_agc_timing[TRN_AGC_HOLDOFF_LSB+:TRN_AGC_HOLDOFF_W];
      cfg_agc_settle <= reg_agc_timing[TRN_AGC_SETTLE_LSB+:TRN_AGC_SETTLE_W];
      cfg_nco_freq <= reg_nco_freq[TRN_FREQ_W-1:0];
      cfg_trk_en <= reg_trk_cfg[TRN_TRK_EN];
      cfg_trk_kp_shift <= reg_trk_cfg[TRN_TRK_KP_LSB+:TRN_TRK_KP_W];
      cfg_trk_ki_shift <= reg_trk_cfg[TRN_TRK_KI_LSB+:TRN_TRK_KI_W];
      cfg_trk_drift_en <= reg_trk_cfg[TRN_TRK_DRIFT_EN];
      cfg_trk_kp_start <= reg_trk_step[TRN_TRK_KP_START_LSB+:TRN_TRK_KP_W];
      cfg_trk_ki_start <= reg_trk_step[TRN_TRK_KI_START_LSB+:TRN_TRK_KI_W];
      cfg_trk_events <= reg_trk_step[TRN_TRK_EVENTS_LSB+:TRN_TRK_EVENTS_W];
      cfg_trk_limit <= reg_trk_limit[TRN_TRK_LIMIT_W-1:0];
      cfg_drift_ratio <= reg_drift_ratio[15:0];
      cfg_acq_mag_shift <= reg_acq_cfg[TRN_ACQ_MAG_SHIFT_LSB+:TRN_ACQ_MAG_SHIFT_W];
      cfg_acq_leak_shift <= reg_acq_cfg[TRN_ACQ_LEAK_LSB+:TRN_ACQ_LEAK_W];
      cfg_acq_confirm <= reg_acq_cfg[TRN_ACQ_CONFIRM_LSB+:TRN_ACQ_CONFIRM_W];
      cfg_acq_cfo_symbols <= reg_acq_cfg[TRN_ACQ_CFO_SYM_LSB+:TRN_ACQ_CFO_SYM_W];
      cfg_acq_thr <= reg_acq_thresh[11:0];
      cfg_acq_timeout <= reg_acq_timeout[TRN_SEQ_TIMEOUT_W-1:0];
      cfg_recip_p <= reg_recip_p[17:0];
      cfg_sfd_timeout <= reg_sfd_cfg[TRN_SFD_TIMEOUT_LSB+:TRN_SFD_TIMEOUT_W];
      cfg_sfd_mismatch_max <= reg_sfd_cfg[TRN_SFD_MISMATCH_LSB+:TRN_SFD_MISMATCH_W];
      cfg_sfd_plus <= reg_sfd_thresh[TRN_SFD_PLUS_LSB+:8];
      cfg_sfd_corr <= reg_sfd_thresh[TRN_SFD_CORR_LSB+:8];
      cfg_sfd_false <= reg_sfd_thresh[TRN_SFD_FALSE_LSB+:8];
      cfg_fp_noise_mult <= reg_fp_cfg[TRN_FP_NOISE_MULT_LSB+:8];
      cfg_fp_peak_frac <= reg_fp_cfg[TRN_FP_PEAK_FRAC_LSB+:8];
      cfg_fp_back <= reg_fp_cfg[TRN_FP_BACK_LSB+:TRN_FP_BACK_W];
      cfg_fp_noise_offset <= reg_fp_noise[TRN_FP_NOISE_OFFSET_LSB+:TRN_POS_W];
      cfg_fp_noise_log2 <= reg_fp_noise[TRN_FP_NOISE_LOG2_LSB+:TRN_FP_NOISE_LOG2_W];
      cfg_ant_delay <= reg_ant_delay[15:0];
      cfg_fp_pnr_min <= reg_fp_quality[TRN_FP_PNR_MIN_W-1:0];
      cfg_pld_trk_en <= reg_pld_cfg[TRN_PLD_CFG_TRK_EN_LSB];
      cfg_pld_soft_shift <= reg_pld_cfg[TRN_PLD_CFG_SOFT_SHIFT_LSB+:TRN_PLD_CFG_SOFT_SHIFT_W];
    end
  end

endmodule

// Trnava-UWB receive chain

module trn_rx (
    clk,
    rst_n,
    adc_i,
    adc_q,
    rf_gain,
    tb_time,
    tb_sync,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    irq
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [3*TRN_ADC_W-1:0] adc_i;
  input wire [3*TRN_ADC_W-1:0] adc_q;
  output wire [TRN_GAIN_W-1:0] rf_gain;
  input wire [TRN_TIME_W-1:0] tb_time;
  input wire tb_sync;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [TRN_APB_AW-1:0] paddr;
  input wire [TRN_APB_DW-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [TRN_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [31:0] m_axis_tdata;
  output wire [3:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire irq;

  wire rst_n_sync;
  wire [3*TRN_SMP_W-1:0] fe_i;
  wire [3*TRN_SMP_W-1:0] fe_q;
  wire [TRN_INDEX_W-1:0] fe_index;
  wire [TRN_TIME_W-1:0] fe_time;
  wire fe_sync;
  wire [TRN_INDEX_W-1:0] fe_pin_index;
  wire fe_tag_valid;
  wire [TRN_INDEX_W-1:0] fe_tag_index;
  wire [TRN_RATIO_W-1:0] fe_tag_ratio;
  wire fe_slip_valid;
  wire fe_slip_late;
  wire [TRN_INDEX_W-1:0] fe_slip_index;
  wire [TRN_FREQ_W-1:0] fe_freq;
  wire fe_gain_step;
  wire fe_sat_window;
  wire [3*TRN_MF_W-1:0] acq_mf_i;
  wire [3*TRN_MF_W-1:0] acq_mf_q;
  wire [3*TRN_MAG_W-1:0] acq_mag;
  wire [TRN_INDEX_W-1:0] acq_mf_index;
  wire [TRN_TIME_W-1:0] acq_mf_time;
  wire acq_mf_sync;
  wire acq_detect;
  wire [TRN_INDEX_W-1:0] acq_peak_index;
  wire acq_cfo_done;
  wire [TRN_FREQ_W-1:0] acq_cfo_freq;
  wire acq_nco_load;
  wire [TRN_FREQ_W-1:0] acq_nco_freq;
  wire [TRN_INDEX_W-1:0] acq_nco_index;
  wire acq_coh_start;
  wire [TRN_INDEX_W-1:0] acq_coh_origin;
  wire acq_srch_restart;
  wire [TRN_INDEX_W-1:0] acq_srch_origin;
  wire acq_testing;
  wire acq_coh_strong;
  wire [TRN_LANES-1:0] pac_srch_valid;
  wire [3*TRN_ESUM_W-1:0] pac_srch_sum;
  wire [3*TRN_POS_W-1:0] pac_srch_pos;
  wire [TRN_INDEX_W-1:0] pac_srch_index;
  wire pac_sfd;
  wire [TRN_INDEX_W-1:0] pac_sfd_index;
  wire [TRN_TIME_W-1:0] pac_sfd_time;
  wire pac_done;
  wire pac_error;
  wire [TRN_CODE_W-1:0] pac_error_code;
  wire [TRN_POS_W-1:0] pac_peak_tap;
  wire [15:0] pac_symbols;
  wire [1:0] pac_slip_pending;
  wire pac_saturated;
  wire [7:0] pac_slips;
  wire pac_corrected;
  wire pac_reject;
  wire fe_drift_valid;
  wire [15:0] fe_drift_frac;
  wire [TRN_INDEX_W-1:0] fe_drift_index;
  wire fe_mid_valid;
  wire [15:0] fe_mid_phase;
  wire pac_freeze;
  wire [TRN_INDEX_W-1:0] pac_freeze_index;
  wire pac_trk_valid;
  wire [31:0] pac_trk_re;
  wire [31:0] pac_trk_im;
  wire [TRN_INDEX_W-1:0] pac_trk_index;

  // The first-path unit does not take the drift correction yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] pac_drift_ref;
  wire [31:0] pac_drift_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pac_rd_valid;
  wire [TRN_FPT_TAPS*TRN_CIR_DATA_W-1:0] pac_rd_data;
  wire pac_rd_error;
  wire pac_win_valid;
  wire [TRN_CIR_DATA_W-1:0] pac_win_data;
  wire pac_win_error;
  wire fpt_rd_req;
  wire [TRN_POS_W-1:0] fpt_rd_tap;
  wire fpt_done;
  wire [TRN_TIME_W-1:0] fpt_ts;
  wire [15:0] fpt_fp;
  wire [15:0] fpt_pnr;
  wire [TRN_CIR_W-1:0] fpt_tap_i;
  wire [TRN_CIR_W-1:0] fpt_tap_q;
  wire [15:0] fpt_amp;
  wire fpt_error;
  wire [TRN_CODE_W-1:0] fpt_error_code;
  wire [15:0] fpt_mid_phase;
  wire seq_start;
  wire [TRN_INDEX_W-1:0] seq_arm_index;
  wire seq_stop;
  wire seq_cir_hold;
  wire seq_win_req;
  wire [TRN_POS_W-1:0] seq_win_tap;
  wire [2*TRN_L_MAX-1:0] cfg_code;
  wire [TRN_L_W-1:0] cfg_frame_l;
  wire cfg_frame_s16;
  wire cfg_frame_sfd16;
  wire [TRN_FRAME_STS_BLOCKS_W-1:0] cfg_frame_sts_blocks;
  wire cfg_frame_pld_en;
  wire [TRN_FRAME_PLD_BURST_W-1:0] cfg_frame_pld_burst;
  wire [31:0] cfg_sfd_pattern;
  wire cfg_fe_dc_en;
  wire [TRN_DC_SHIFT_W-1:0] cfg_fe_dc_shift;
  wire [7:0] cfg_fe_dgain;
  wire cfg_agc_en;
  wire [TRN_AGC_WIN_W-1:0] cfg_agc_win_log2;
  wire [TRN_AGC_STEP_W-1:0] cfg_agc_step;
  wire [TRN_GAIN_W-1:0] cfg_agc_init_gain;
  wire [7:0] cfg_agc_target_lo;
  wire [7:0] cfg_agc_target_hi;
  wire [TRN_AGC_SAT_W-1:0] cfg_agc_sat_max;
  wire [TRN_AGC_HOLDOFF_W-1:0] cfg_agc_holdoff;
  wire [TRN_AGC_SETTLE_W-1:0] cfg_agc_settle;
  wire [TRN_FREQ_W-1:0] cfg_nco_freq;
  wire cfg_trk_en;
  wire [TRN_TRK_KP_W-1:0] cfg_trk_kp_shift;
  wire [TRN_TRK_KI_W-1:0] cfg_trk_ki_shift;
  wire cfg_trk_drift_en;
  wire [TRN_TRK_KP_W-1:0] cfg_trk_kp_start;
  wire [TRN_TRK_KI_W-1:0] cfg_trk_ki_start;
  wire [TRN_TRK_EVENTS_W-1:0] cfg_trk_events;
  wire [TRN_TRK_LIMIT_W-1:0] cfg_trk_limit;
  wire [15:0] cfg_drift_ratio;
  wire [TRN_ACQ_MAG_SHIFT_W-1:0] cfg_acq_mag_shift;
  wire [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  wire [TRN_ACQ_CONFIRM_W-1:0] cfg_acq_confirm;
  wire [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  wire [11:0] cfg_acq_thr;
  wire [TRN_SEQ_TIMEOUT_W-1:0] cfg_acq_timeout;
  wire [17:0] cfg_recip_p;
  wire [TRN_SFD_TIMEOUT_W-1:0] cfg_sfd_timeout;
  wire [TRN_SFD_MISMATCH_W-1:0] cfg_sfd_mismatch_max;
  wire [7:0] cfg_sfd_plus;
  wire [7:0] cfg_sfd_corr;
  wire [7:0] cfg_sfd_false;
  wire [7:0] cfg_fp_noise_mult;
  wire [7:0] cfg_fp_peak_frac;
  wire [TRN_FP_BACK_W-1:0] cfg_fp_back;
  wire [TRN_POS_W-1:0] cfg_fp_noise_offset;
  wire [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  wire [15:0] cfg_ant_delay;
  wire [TRN_FP_PNR_MIN_W-1:0] cfg_fp_pnr_min;
  wire [TRN_AES_W-1:0] cfg_sts_key;
  wire [TRN_AES_W-1:0] cfg_sts_counter;
  wire cfg_sts_fresh;
  wire cfg_sts_trk_en;
  wire sts_trk_valid;
  wire [TRN_STS_TRK_W-1:0] sts_trk_re;
  wire [TRN_STS_TRK_W-1:0] sts_trk_im;
  wire [TRN_INDEX_W-1:0] sts_trk_index;
  wire sts_mid_valid;
  wire [TRN_INDEX_W-1:0] sts_mid_index;
  wire sts_key_used;
  wire sts_done;
  wire sts_saturated;
  wire sts_stale;
  wire sts_rd_valid;
  wire [TRN_STS_ROW_W-1:0] sts_rd_data;
  wire sts_win_valid;
  wire [TRN_STS_TAP_W-1:0] sts_win_data;
  wire seq_sts_win_req;
  wire [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  wire [TRN_STS_ORIGIN_W-1:0] sts_origin;
  wire [TRN_STS_DRIFT_W-1:0] sts_drift_ref;
  wire [TRN_STS_DSUM_W-1:0] sts_drift_sum;
  wire [TRN_STS_DCOUNT_W-1:0] sts_drift_count;
  wire fpt_sts_rd_req;
  wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  wire fpt_pre_valid;
  wire [TRN_TIME_W-1:0] fpt_sts_ts;
  wire [15:0] fpt_sts_fp;
  wire [15:0] fpt_sts_pnr;
  wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  wire [15:0] fpt_sts_amp;
  wire [15:0] cfg_sts_pnr_min;
  wire [15:0] cfg_sts_amp_min;
  wire [15:0] cfg_path_limit;
  wire [7:0] cfg_path_mult;

  wire [TRN_FP_DRIFT_W-1:0] fpt_drift;

  // Payload unit
  wire pld_rd_req;
  wire [TRN_POS_W-1:0] pld_rd_tap;
  wire pac_pld_rd_valid;
  wire pld_trk_valid;
  wire [31:0] pld_trk_re;
  wire [31:0] pld_trk_im;
  wire [TRN_INDEX_W-1:0] pld_trk_index;
  wire pld_length_valid;
  wire [TRN_PLD_LEN_W-1:0] pld_length;
  wire pld_done;
  wire pld_error;
  wire [TRN_CODE_W-1:0] pld_error_code;
  wire [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  wire [31:0] pld_rd_data;
  wire [TRN_PLD_STATUS_W-1:0] pld_status;
  wire cfg_pld_trk_en;
  wire [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] cfg_pld_soft_shift;

  wire unused_outputs;

  // Reset synchronizer
  trn_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Front end
  trn_fe u_fe (
      .clk(clk),
      .rst_n(rst_n_sync),
      .adc_i(adc_i),
      .adc_q(adc_q),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .rf_gain(rf_gain),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .cfg_fe_dc_en(cfg_fe_dc_en),
      .cfg_fe_dc_shift(cfg_fe_dc_shift),
      .cfg_fe_dgain(cfg_fe_dgain),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_agc_en(cfg_agc_en),
      .cfg_agc_win_log2(cfg_agc_win_log2),
      .cfg_agc_step(cfg_agc_step),
      .cfg_agc_init_gain(cfg_agc_init_gain),
      .cfg_agc_target_lo(cfg_agc_target_lo),
      .cfg_agc_target_hi(cfg_agc_target_hi),
      .cfg_agc_sat_max(cfg_agc_sat_max),
      .cfg_agc_holdoff(cfg_agc_holdoff),
      .cfg_agc_settle(cfg_agc_settle),
      .cfg_trk_en(cfg_trk_en),
      .cfg_trk_kp_shift(cfg_trk_kp_shift),
      .cfg_trk_ki_shift(cfg_trk_ki_shift),
      .cfg_trk_kp_start(cfg_trk_kp_start),
      .cfg_trk_ki_start(cfg_trk_ki_start),
      .cfg_trk_events(cfg_trk_events),
      .cfg_trk_limit(cfg_trk_limit),
      .cfg_trk_drift_en(cfg_trk_drift_en),
      .cfg_nco_freq(cfg_nco_freq),
      .cfg_drift_ratio(cfg_drift_ratio),
      .acq_nco_load(acq_nco_load),
      .acq_nco_freq(acq_nco_freq),
      .acq_nco_index(acq_nco_index),
      .pac_trk_valid(pac_trk_valid),
      .pac_trk_re(pac_trk_re),
      .pac_trk_im(pac_trk_im),
      .pac_trk_index(pac_trk_index),
      .sts_trk_valid(sts_trk_valid),
      .sts_trk_re(sts_trk_re),
      .sts_trk_im(sts_trk_im),
      .sts_trk_index(sts_trk_index),
      .pld_trk_valid(pld_trk_valid),
      .pld_trk_re(pld_trk_re),
      .pld_trk_im(pld_trk_im),
      .pld_trk_index(pld_trk_index),
      .acq_coh_start(acq_coh_start),
      .acq_coh_origin(acq_coh_origin),
      .sts_mid_valid(sts_mid_valid),
      .sts_mid_index(sts_mid_index),
      .pac_freeze(pac_freeze),
      .pac_freeze_index(pac_freeze_index),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_time(fe_time),
      .fe_sync(fe_sync),
      .fe_pin_index(fe_pin_index),
      .fe_tag_valid(fe_tag_valid),
      .fe_tag_index(fe_tag_index),
      .fe_tag_ratio(fe_tag_ratio),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .fe_drift_valid(fe_drift_valid),
      .fe_drift_frac(fe_drift_frac),
      .fe_drift_index(fe_drift_index),
      .fe_mid_valid(fe_mid_valid),
      .fe_mid_phase(fe_mid_phase),
      .fe_freq(fe_freq),
      .fe_gain_step(fe_gain_step),
      .fe_sat_window(fe_sat_window)
  );

  // Acquisition
  trn_acq u_acq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .cfg_code(cfg_code),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_nco_freq(cfg_nco_freq),
      .cfg_acq_mag_shift(cfg_acq_mag_shift),
      .cfg_acq_leak_shift(cfg_acq_leak_shift),
      .cfg_acq_confirm(cfg_acq_confirm),
      .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
      .cfg_acq_thr(cfg_acq_thr),
      .cfg_recip_p(cfg_recip_p),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_time(fe_time),
      .fe_sync(fe_sync),
      .fe_tag_valid(fe_tag_valid),
      .fe_tag_index(fe_tag_index),
      .fe_tag_ratio(fe_tag_ratio),
      .pac_srch_valid(pac_srch_valid),
      .pac_srch_sum(pac_srch_sum),
      .pac_srch_pos(pac_srch_pos),
      .pac_srch_index(pac_srch_index),
      .acq_mf_i(acq_mf_i),
      .acq_mf_q(acq_mf_q),
      .acq_mag(acq_mag),
      .acq_mf_index(acq_mf_index),
      .acq_mf_time(acq_mf_time),
      .acq_mf_sync(acq_mf_sync),
      .acq_detect(acq_detect),
      .acq_peak_index(acq_peak_index),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_freq(acq_cfo_freq),
      .acq_nco_load(acq_nco_load),
      .acq_nco_freq(acq_nco_freq),
      .acq_nco_index(acq_nco_index),
      .acq_coh_start(acq_coh_start),
      .acq_coh_origin(acq_coh_origin),
      .acq_srch_restart(acq_srch_restart),
      .acq_srch_origin(acq_srch_origin),
      .acq_testing(acq_testing),
      .acq_coh_strong(acq_coh_strong)
  );

  // Preamble accumulator and SFD
  trn_pac u_pac (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .seq_cir_hold(seq_cir_hold),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sfd16(cfg_frame_sfd16),
      .cfg_sfd_pattern(cfg_sfd_pattern),
      .cfg_acq_leak_shift(cfg_acq_leak_shift),
      .cfg_sfd_timeout(cfg_sfd_timeout),
      .cfg_sfd_mismatch_max(cfg_sfd_mismatch_max),
      .cfg_sfd_plus(cfg_sfd_plus),
      .cfg_sfd_corr(cfg_sfd_corr),
      .cfg_sfd_false(cfg_sfd_false),
      .acq_mf_i(acq_mf_i),
      .acq_mf_q(acq_mf_q),
      .acq_mag(acq_mag),
      .acq_mf_index(acq_mf_index),
      .acq_mf_time(acq_mf_time),
      .acq_coh_start(acq_coh_start),
      .acq_coh_origin(acq_coh_origin),
      .acq_srch_restart(acq_srch_restart),
      .acq_srch_origin(acq_srch_origin),
      .acq_coh_strong(acq_coh_strong),
      .fe_tag_valid(fe_tag_valid),
      .fe_tag_index(fe_tag_index),
      .fe_tag_ratio(fe_tag_ratio),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .fe_drift_valid(fe_drift_valid),
      .fe_drift_frac(fe_drift_frac),
      .fe_drift_index(fe_drift_index),
      .fpt_rd_req(fpt_rd_req),
      .fpt_rd_tap(fpt_rd_tap),
      .pld_rd_req(pld_rd_req),
      .pld_rd_tap(pld_rd_tap),
      .seq_win_req(seq_win_req),
      .seq_win_tap(seq_win_tap),
      .pac_srch_valid(pac_srch_valid),
      .pac_srch_sum(pac_srch_sum),
      .pac_srch_pos(pac_srch_pos),
      .pac_srch_index(pac_srch_index),
      .pac_sfd(pac_sfd),
      .pac_sfd_index(pac_sfd_index),
      .pac_sfd_time(pac_sfd_time),
      .pac_done(pac_done),
      .pac_error(pac_error),
      .pac_error_code(pac_error_code),
      .pac_peak_tap(pac_peak_tap),
      .pac_symbols(pac_symbols),
      .pac_slip_pending(pac_slip_pending),
      .pac_saturated(pac_saturated),
      .pac_slips(pac_slips),
      .pac_corrected(pac_corrected),
      .pac_reject(pac_reject),
      .pac_freeze(pac_freeze),
      .pac_freeze_index(pac_freeze_index),
      .pac_drift_ref(pac_drift_ref),
      .pac_drift_sum(pac_drift_sum),
      .pac_trk_valid(pac_trk_valid),
      .pac_trk_re(pac_trk_re),
      .pac_trk_im(pac_trk_im),
      .pac_trk_index(pac_trk_index),
      .pac_rd_valid(pac_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pac_rd_error(pac_rd_error),
      .pac_pld_rd_valid(pac_pld_rd_valid),
      .pac_win_valid(pac_win_valid),
      .pac_win_data(pac_win_data),
      .pac_win_error(pac_win_error)
  );

  // Sequence unit
  trn_sts u_sts (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_sts_key(cfg_sts_key),
      .cfg_sts_counter(cfg_sts_counter),
      .cfg_sts_fresh(cfg_sts_fresh),
      .cfg_sts_trk_en(cfg_sts_trk_en),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .fe_drift_valid(fe_drift_valid),
      .fe_drift_frac(fe_drift_frac),
      .fe_drift_index(fe_drift_index),
      .pac_sfd(pac_sfd),
      .pac_sfd_index(pac_sfd_index),
      .pac_peak_tap(pac_peak_tap),
      .pac_slip_pending(pac_slip_pending),
      .fpt_sts_rd_req(fpt_sts_rd_req),
      .fpt_sts_rd_row(fpt_sts_rd_row),
      .seq_sts_win_req(seq_sts_win_req),
      .seq_sts_win_tap(seq_sts_win_tap),
      .sts_trk_valid(sts_trk_valid),
      .sts_trk_re(sts_trk_re),
      .sts_trk_im(sts_trk_im),
      .sts_trk_index(sts_trk_index),
      .sts_mid_valid(sts_mid_valid),
      .sts_mid_index(sts_mid_index),
      .sts_key_used(sts_key_used),
      .sts_done(sts_done),
      .sts_saturated(sts_saturated),
      .sts_stale(sts_stale),
      .sts_rd_valid(sts_rd_valid),
      .sts_rd_data(sts_rd_data),
      .sts_win_valid(sts_win_valid),
      .sts_win_data(sts_win_data),
      .sts_origin(sts_origin),
      .sts_drift_ref(sts_drift_ref),
      .sts_drift_sum(sts_drift_sum),
      .sts_drift_count(sts_drift_count)
  );

  // First path and timestamp of both CIRs, and the cross-check
  trn_fpt u_fpt (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_code(cfg_code),
      .cfg_fp_noise_mult(cfg_fp_noise_mult),
      .cfg_fp_peak_frac(cfg_fp_peak_frac),
      .cfg_fp_back(cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2(cfg_fp_noise_log2),
      .cfg_ant_delay(cfg_ant_delay),
      .cfg_fp_pnr_min(cfg_fp_pnr_min),
      .cfg_sts_pnr_min(cfg_sts_pnr_min),
      .cfg_sts_amp_min(cfg_sts_amp_min),
      .cfg_path_limit(cfg_path_limit),
      .cfg_path_mult(cfg_path_mult),
      .pac_sfd(pac_sfd),
      .pac_sfd_time(pac_sfd_time),
      .pac_done(pac_done),
      .pac_symbols(pac_symbols),
      .pac_slip_pending(pac_slip_pending),
      .pac_drift_ref(pac_drift_ref),
      .pac_drift_sum(pac_drift_sum),
      .fe_mid_valid(fe_mid_valid),
      .fe_mid_phase(fe_mid_phase),
      .pac_rd_valid(pac_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pac_rd_error(pac_rd_error),
      .fpt_rd_req(fpt_rd_req),
      .fpt_rd_tap(fpt_rd_tap),
      .sts_done(sts_done),
      .sts_stale(sts_stale),
      .sts_origin(sts_origin),
      .sts_drift_ref(sts_drift_ref),
      .sts_drift_sum(sts_drift_sum),
      .sts_drift_count(sts_drift_count),
      .sts_rd_valid(sts_rd_valid),
      .sts_rd_data(sts_rd_data),
      .fpt_sts_rd_req(fpt_sts_rd_req),
      .fpt_sts_rd_row(fpt_sts_rd_row),
      .fpt_pre_valid(fpt_pre_valid),
      .fpt_done(fpt_done),
      .fpt_error(fpt_error),
      .fpt_error_code(fpt_error_code),
      .fpt_ts(fpt_ts),
      .fpt_fp(fpt_fp),
      .fpt_pnr(fpt_pnr),
      .fpt_tap_i(fpt_tap_i),
      .fpt_tap_q(fpt_tap_q),
      .fpt_amp(fpt_amp),
      .fpt_drift(fpt_drift),
      .fpt_mid_phase(fpt_mid_phase),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_fp(fpt_sts_fp),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_tap_i(fpt_sts_tap_i),
      .fpt_sts_tap_q(fpt_sts_tap_q),
      .fpt_sts_amp(fpt_sts_amp)
  );

  // Payload
  trn_pld u_pld (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .cfg_frame_pld_burst(cfg_frame_pld_burst),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_pld_trk_en(cfg_pld_trk_en),
      .cfg_pld_soft_shift(cfg_pld_soft_shift),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .pac_sfd(pac_sfd),
      .pac_sfd_index(pac_sfd_index),
      .fpt_pre_valid(fpt_pre_valid),
      .fpt_fp(fpt_fp),
      .pld_rd_req(pld_rd_req),
      .pld_rd_tap(pld_rd_tap),
      .pac_pld_rd_valid(pac_pld_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pld_trk_valid(pld_trk_valid),
      .pld_trk_re(pld_trk_re),
      .pld_trk_im(pld_trk_im),
      .pld_trk_index(pld_trk_index),
      .pld_length_valid(pld_length_valid),
      .pld_length(pld_length),
      .pld_done(pld_done),
      .pld_error(pld_error),
      .pld_error_code(pld_error_code),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .pld_rd_data(pld_rd_data),
      .pld_status(pld_status)
  );

  // Sequencer, registers and ports
  trn_seq u_seq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .rf_gain(rf_gain),
      .fe_pin_index(fe_pin_index),
      .fe_freq(fe_freq),
      .fe_gain_step(fe_gain_step),
      .fe_sat_window(fe_sat_window),
      .acq_detect(acq_detect),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_freq(acq_cfo_freq),
      .acq_testing(acq_testing),
      .acq_srch_restart(acq_srch_restart),
      .pac_sfd(pac_sfd),
      .pac_done(pac_done),
      .pac_error(pac_error),
      .pac_error_code(pac_error_code),
      .pac_peak_tap(pac_peak_tap),
      .pac_symbols(pac_symbols),
      .pac_saturated(pac_saturated),
      .pac_slips(pac_slips),
      .pac_corrected(pac_corrected),
      .pac_reject(pac_reject),
      .pac_win_valid(pac_win_valid),
      .pac_win_data(pac_win_data),
      .pac_win_error(pac_win_error),
      .fpt_done(fpt_done),
      .fpt_ts(fpt_ts),
      .fpt_fp(fpt_fp),
      .fpt_pnr(fpt_pnr),
      .fpt_tap_i(fpt_tap_i),
      .fpt_tap_q(fpt_tap_q),
      .fpt_amp(fpt_amp),
      .fpt_error(fpt_error),
      .fpt_error_code(fpt_error_code),
      .fpt_drift(fpt_drift),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .seq_cir_hold(seq_cir_hold),
      .seq_win_req(seq_win_req),
      .seq_win_tap(seq_win_tap),
      .cfg_code(cfg_code),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sfd16(cfg_frame_sfd16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .cfg_frame_pld_burst(cfg_frame_pld_burst),
      .cfg_sfd_pattern(cfg_sfd_pattern),
      .cfg_fe_dc_en(cfg_fe_dc_en),
      .cfg_fe_dc_shift(cfg_fe_dc_shift),
      .cfg_fe_dgain(cfg_fe_dgain),
      .cfg_agc_en(cfg_agc_en),
      .cfg_agc_win_log2(cfg_agc_win_log2),
      .cfg_agc_step(cfg_agc_step),
      .cfg_agc_init_gain(cfg_agc_init_gain),
      .cfg_agc_target_lo(cfg_agc_target_lo),
      .cfg_agc_target_hi(cfg_agc_target_hi),
      .cfg_agc_sat_max(cfg_agc_sat_max),
      .cfg_agc_holdoff(cfg_agc_holdoff),
      .cfg_agc_settle(cfg_agc_settle),
      .cfg_nco_freq(cfg_nco_freq),
      .cfg_trk_en(cfg_trk_en),
      .cfg_trk_kp_shift(cfg_trk_kp_shift),
      .cfg_trk_ki_shift(cfg_trk_ki_shift),
      .cfg_trk_drift_en(cfg_trk_drift_en),
      .cfg_trk_kp_start(cfg_trk_kp_start),
      .cfg_trk_ki_start(cfg_trk_ki_start),
      .cfg_trk_events(cfg_trk_events),
      .cfg_trk_limit(cfg_trk_limit),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acq_mag_shift(cfg_acq_mag_shift),
      .cfg_acq_leak_shift(cfg_acq_leak_shift),
      .cfg_acq_confirm(cfg_acq_confirm),
      .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
      .cfg_acq_thr(cfg_acq_thr),
      .cfg_acq_timeout(cfg_acq_timeout),
      .cfg_recip_p(cfg_recip_p),
      .cfg_sfd_timeout(cfg_sfd_timeout),
      .cfg_sfd_mismatch_max(cfg_sfd_mismatch_max),
      .cfg_sfd_plus(cfg_sfd_plus),
      .cfg_sfd_corr(cfg_sfd_corr),
      .cfg_sfd_false(cfg_sfd_false),
      .cfg_fp_noise_mult(cfg_fp_noise_mult),
      .cfg_fp_peak_frac(cfg_fp_peak_frac),
      .cfg_fp_back(cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2(cfg_fp_noise_log2),
      .cfg_ant_delay(cfg_ant_delay),
      .cfg_fp_pnr_min(cfg_fp_pnr_min),
      .sts_key_used(sts_key_used),
      .sts_done(sts_done),
      .sts_saturated(sts_saturated),
      .sts_stale(sts_stale),
      .sts_win_valid(sts_win_valid),
      .sts_win_data(sts_win_data),
      .seq_sts_win_req(seq_sts_win_req),
      .seq_sts_win_tap(seq_sts_win_tap),
      .cfg_sts_key(cfg_sts_key),
      .cfg_sts_counter(cfg_sts_counter),
      .cfg_sts_fresh(cfg_sts_fresh),
      .cfg_sts_trk_en(cfg_sts_trk_en),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_fp(fpt_sts_fp),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_tap_i(fpt_sts_tap_i),
      .fpt_sts_tap_q(fpt_sts_tap_q),
      .fpt_sts_amp(fpt_sts_amp),
      .cfg_sts_pnr_min(cfg_sts_pnr_min),
      .cfg_sts_amp_min(cfg_sts_amp_min),
      .cfg_path_limit(cfg_path_limit),
      .cfg_path_mult(cfg_path_mult),
      .fpt_mid_phase(fpt_mid_phase),
      .pld_length_valid(pld_length_valid),
      .pld_length(pld_length),
      .pld_done(pld_done),
      .pld_error(pld_error),
      .pld_error_code(pld_error_code),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .pld_rd_data(pld_rd_data),
      .pld_status(pld_status),
      .cfg_pld_trk_en(cfg_pld_trk_en),
      .cfg_pld_soft_shift(cfg_pld_soft_shift)
  );

  // Collect outputs that no unit of this release reads
  assign unused_outputs = ^{acq_mf_sync, acq_peak_index, cfg_acq_timeout};

endmodule

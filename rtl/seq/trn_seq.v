// Sequencer, registers and ports

module trn_seq (
    clk,
    rst_n,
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
    irq,
    tb_time,
    tb_sync,
    rf_gain,
    fe_pin_index,
    fe_freq,
    fe_gain_step,
    fe_sat_window,
    acq_detect,
    acq_cfo_done,
    acq_cfo_freq,
    acq_testing,
    acq_srch_restart,
    pac_sfd,
    pac_done,
    pac_error,
    pac_error_code,
    pac_peak_tap,
    pac_symbols,
    pac_saturated,
    pac_slips,
    pac_corrected,
    pac_reject,
    pac_win_valid,
    pac_win_data,
    pac_win_error,
    fpt_done,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    fpt_error,
    fpt_error_code,
    fpt_drift,
    seq_start,
    seq_arm_index,
    seq_stop,
    seq_cir_hold,
    seq_win_req,
    seq_win_tap,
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
    sts_key_used,
    sts_done,
    sts_saturated,
    sts_stale,
    sts_win_valid,
    sts_win_data,
    seq_sts_win_req,
    seq_sts_win_tap,
    cfg_sts_key,
    cfg_sts_counter,
    cfg_sts_fresh,
    cfg_sts_trk_en,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp,
    cfg_sts_pnr_min,
    cfg_sts_amp_min,
    cfg_path_limit,
    cfg_path_mult,
    fpt_mid_phase,
    pld_length_valid,
    pld_length,
    pld_done,
    pld_error,
    pld_error_code,
    seq_pld_rd_addr,
    pld_rd_data,
    pld_status,
    cfg_pld_trk_en,
    cfg_pld_soft_shift
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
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
  output wire [TRN_SEQ_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire irq;
  input wire [TRN_TIME_W-1:0] tb_time;
  input wire tb_sync;
  input wire [TRN_GAIN_W-1:0] rf_gain;
  input wire [TRN_INDEX_W-1:0] fe_pin_index;
  input wire [TRN_FREQ_W-1:0] fe_freq;
  input wire fe_gain_step;
  input wire fe_sat_window;
  input wire acq_detect;
  input wire acq_cfo_done;
  input wire [TRN_FREQ_W-1:0] acq_cfo_freq;
  input wire acq_testing;
  input wire acq_srch_restart;
  input wire pac_sfd;
  input wire pac_done;
  input wire pac_error;
  input wire [TRN_CODE_W-1:0] pac_error_code;
  input wire [TRN_POS_W-1:0] pac_peak_tap;
  input wire [15:0] pac_symbols;
  input wire pac_saturated;
  input wire [7:0] pac_slips;
  input wire pac_corrected;
  input wire pac_reject;
  input wire pac_win_valid;
  input wire [TRN_CIR_DATA_W-1:0] pac_win_data;
  input wire pac_win_error;
  input wire fpt_done;
  input wire [TRN_TIME_W-1:0] fpt_ts;
  input wire [15:0] fpt_fp;
  input wire [15:0] fpt_pnr;
  input wire [TRN_CIR_W-1:0] fpt_tap_i;
  input wire [TRN_CIR_W-1:0] fpt_tap_q;
  input wire [15:0] fpt_amp;
  input wire fpt_error;
  input wire [TRN_CODE_W-1:0] fpt_error_code;
  input wire [TRN_FP_DRIFT_W-1:0] fpt_drift;
  output wire seq_start;
  output wire [TRN_INDEX_W-1:0] seq_arm_index;
  output wire seq_stop;
  output wire seq_cir_hold;
  output wire seq_win_req;
  output wire [TRN_POS_W-1:0] seq_win_tap;
  output wire [2*TRN_L_MAX-1:0] cfg_code;
  output wire [TRN_L_W-1:0] cfg_frame_l;
  output wire cfg_frame_s16;
  output wire cfg_frame_sfd16;
  output wire [TRN_FRAME_STS_BLOCKS_W-1:0] cfg_frame_sts_blocks;
  output wire cfg_frame_pld_en;
  output wire [TRN_FRAME_PLD_BURST_W-1:0] cfg_frame_pld_burst;
  output wire [31:0] cfg_sfd_pattern;
  output wire cfg_fe_dc_en;
  output wire [TRN_DC_SHIFT_W-1:0] cfg_fe_dc_shift;
  output wire [7:0] cfg_fe_dgain;
  output wire cfg_agc_en;
  output wire [TRN_AGC_WIN_W-1:0] cfg_agc_win_log2;
  output wire [TRN_AGC_STEP_W-1:0] cfg_agc_step;
  output wire [TRN_GAIN_W-1:0] cfg_agc_init_gain;
  output wire [7:0] cfg_agc_target_lo;
  output wire [7:0] cfg_agc_target_hi;
  output wire [TRN_AGC_SAT_W-1:0] cfg_agc_sat_max;
  output wire [TRN_AGC_HOLDOFF_W-1:0] cfg_agc_holdoff;
  output wire [TRN_AGC_SETTLE_W-1:0] cfg_agc_settle;
  output wire [TRN_FREQ_W-1:0] cfg_nco_freq;
  output wire cfg_trk_en;
  output wire [TRN_TRK_KP_W-1:0] cfg_trk_kp_shift;
  output wire [TRN_TRK_KI_W-1:0] cfg_trk_ki_shift;
  output wire cfg_trk_drift_en;
  output wire [TRN_TRK_KP_W-1:0] cfg_trk_kp_start;
  output wire [TRN_TRK_KI_W-1:0] cfg_trk_ki_start;
  output wire [TRN_TRK_EVENTS_W-1:0] cfg_trk_events;
  output wire [TRN_TRK_LIMIT_W-1:0] cfg_trk_limit;
  output wire [15:0] cfg_drift_ratio;
  output wire [TRN_ACQ_MAG_SHIFT_W-1:0] cfg_acq_mag_shift;
  output wire [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  output wire [TRN_ACQ_CONFIRM_W-1:0] cfg_acq_confirm;
  output wire [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  output wire [11:0] cfg_acq_thr;
  output wire [TRN_SEQ_TIMEOUT_W-1:0] cfg_acq_timeout;
  output wire [17:0] cfg_recip_p;
  output wire [TRN_SFD_TIMEOUT_W-1:0] cfg_sfd_timeout;
  output wire [TRN_SFD_MISMATCH_W-1:0] cfg_sfd_mismatch_max;
  output wire [7:0] cfg_sfd_plus;
  output wire [7:0] cfg_sfd_corr;
  output wire [7:0] cfg_sfd_false;
  output wire [7:0] cfg_fp_noise_mult;
  output wire [7:0] cfg_fp_peak_frac;
  output wire [TRN_FP_BACK_W-1:0] cfg_fp_back;
  output wire [TRN_POS_W-1:0] cfg_fp_noise_offset;
  output wire [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  output wire [15:0] cfg_ant_delay;
  output wire [TRN_FP_PNR_MIN_W-1:0] cfg_fp_pnr_min;
  input wire sts_key_used;
  input wire sts_done;
  input wire sts_saturated;
  input wire sts_stale;
  input wire sts_win_valid;
  input wire [TRN_STS_TAP_W-1:0] sts_win_data;
  output wire seq_sts_win_req;
  output wire [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  output wire [TRN_AES_W-1:0] cfg_sts_key;
  output wire [TRN_AES_W-1:0] cfg_sts_counter;
  output wire cfg_sts_fresh;
  output wire cfg_sts_trk_en;
  input wire [TRN_TIME_W-1:0] fpt_sts_ts;
  input wire [15:0] fpt_sts_fp;
  input wire [15:0] fpt_sts_pnr;
  input wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  input wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  input wire [15:0] fpt_sts_amp;
  output wire [15:0] cfg_sts_pnr_min;
  output wire [15:0] cfg_sts_amp_min;
  output wire [15:0] cfg_path_limit;
  output wire [7:0] cfg_path_mult;
  input wire [15:0] fpt_mid_phase;
  input wire pld_length_valid;
  input wire [TRN_PLD_LEN_W-1:0] pld_length;
  input wire pld_done;
  input wire pld_error;
  input wire [TRN_CODE_W-1:0] pld_error_code;
  output wire [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  input wire [31:0] pld_rd_data;
  input wire [31:0] pld_status;
  output wire cfg_pld_trk_en;
  output wire [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] cfg_pld_soft_shift;

  wire [TRN_APB_DW-1:0] reg_rd_data;
  wire reg_rd_hit;
  wire reg_rd_readonly;
  wire reg_wr_en;
  wire [TRN_APB_AW-1:2] reg_wr_addr;
  wire [3:0] reg_wr_strb;
  wire cmd_arm;
  wire cmd_abort;
  wire cmd_release;
  wire ctrl_auto_rearm;
  wire ctrl_cir_hold;
  wire arm_go;
  wire [TRN_STATE_W-1:0] state_view;
  wire busy;
  wire running;
  wire cir_held;
  wire report_start;
  wire [TRN_CODE_W-1:0] report_code;
  wire [TRN_PLD_LEN_W-2:0] report_octets;
  wire [TRN_SEQ_WORD_IDX_W-1:0] word_index;
  wire [31:0] word_data;
  wire writer_busy;
  wire writer_wait;
  wire writer_wait_event;
  wire writer_done;
  wire push;
  wire [31:0] push_data;
  wire [TRN_SEQ_KEEP_W-1:0] push_keep;
  wire push_last;
  wire [TRN_SEQ_WORDS_W-1:0] fifo_words;
  wire win_launch;
  wire win_outstanding;
  wire win_allowed;
  wire win_busy;
  wire unused_pprot;
  wire [31:0] reg_frame;
  wire [31:0] reg_sfd_pattern;
  wire [31:0] reg_fe_dc;
  wire [31:0] reg_fe_gain;
  wire [31:0] reg_agc_cfg;
  wire [31:0] reg_agc_target;
  wire [31:0] reg_agc_timing;
  wire [31:0] reg_nco_freq;
  wire [31:0] reg_trk_cfg;
  wire [31:0] reg_trk_step;
  wire [31:0] reg_trk_limit;
  wire [31:0] reg_drift_ratio;
  wire [31:0] reg_acq_cfg;
  wire [31:0] reg_acq_thresh;
  wire [31:0] reg_acq_timeout;
  wire [31:0] reg_recip_p;
  wire [31:0] reg_sfd_cfg;
  wire [31:0] reg_sfd_thresh;
  wire [31:0] reg_fp_cfg;
  wire [31:0] reg_fp_noise;
  wire [31:0] reg_ant_delay;
  wire [31:0] reg_fp_quality;
  wire [31:0] reg_sts_limits;
  wire [31:0] reg_path_limit;
  wire [31:0] reg_sts_cfg;
  wire [31:0] reg_pld_cfg;
  wire [2*TRN_L_MAX-1:0] code_image;
  wire [TRN_AES_W-1:0] sts_key;
  wire [TRN_AES_W-1:0] sts_counter;
  wire sts_fresh;

  // Serve windows while idle or while the CIR is held
  assign win_allowed = !running || cir_held;

  // Hold an arm back while a window read runs
  assign win_busy = win_outstanding || win_launch;

  // Protection bits are ignored
  assign unused_pprot = ^pprot;

  // APB slave
  trn_seq_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_rd_data(reg_rd_data),
      .reg_rd_hit(reg_rd_hit),
      .reg_rd_readonly(reg_rd_readonly),
      .reg_wr_en(reg_wr_en),
      .reg_wr_addr(reg_wr_addr),
      .reg_wr_strb(reg_wr_strb),
      .win_allowed(win_allowed),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .win_launch(win_launch),
      .win_outstanding(win_outstanding),
      .seq_win_req(seq_win_req),
      .seq_win_tap(seq_win_tap),
      .pac_win_valid(pac_win_valid),
      .pac_win_data(pac_win_data),
      .pac_win_error(pac_win_error),
      .seq_sts_win_req(seq_sts_win_req),
      .seq_sts_win_tap(seq_sts_win_tap),
      .sts_win_valid(sts_win_valid),
      .sts_win_data(sts_win_data)
  );

  // Registers and configuration
  trn_seq_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rd_addr(paddr[TRN_APB_AW-1:2]),
      .rd_data(reg_rd_data),
      .rd_hit(reg_rd_hit),
      .rd_readonly(reg_rd_readonly),
      .wr_en(reg_wr_en),
      .wr_addr(reg_wr_addr),
      .wr_data(pwdata),
      .wr_strb(reg_wr_strb),
      .cmd_arm(cmd_arm),
      .cmd_abort(cmd_abort),
      .cmd_release(cmd_release),
      .ctrl_auto_rearm(ctrl_auto_rearm),
      .ctrl_cir_hold(ctrl_cir_hold),
      .arm_go(arm_go),
      .state_view(state_view),
      .busy(busy),
      .cir_held(cir_held),
      .writer_busy(writer_busy),
      .writer_wait(writer_wait),
      .writer_wait_event(writer_wait_event),
      .writer_done(writer_done),
      .report_code(report_code),
      .fifo_words(fifo_words),
      .rf_gain(rf_gain),
      .fe_freq(fe_freq),
      .fpt_drift(fpt_drift),
      .fe_gain_step(fe_gain_step),
      .fe_sat_window(fe_sat_window),
      .pac_corrected(pac_corrected),
      .pac_reject(pac_reject),
      .tb_sync(tb_sync),
      .irq(irq),
      .pac_sfd(pac_sfd),
      .sts_key_used(sts_key_used),
      .sts_done(sts_done),
      .sts_saturated(sts_saturated),
      .sts_stale(sts_stale),
      .pld_status(pld_status),
      .reg_frame(reg_frame),
      .reg_sfd_pattern(reg_sfd_pattern),
      .code_image(code_image),
      .reg_fe_dc(reg_fe_dc),
      .reg_fe_gain(reg_fe_gain),
      .reg_agc_cfg(reg_agc_cfg),
      .reg_agc_target(reg_agc_target),
      .reg_agc_timing(reg_agc_timing),
      .reg_nco_freq(reg_nco_freq),
      .reg_trk_cfg(reg_trk_cfg),
      .reg_trk_step(reg_trk_step),
      .reg_trk_limit(reg_trk_limit),
      .reg_drift_ratio(reg_drift_ratio),
      .reg_acq_cfg(reg_acq_cfg),
      .reg_acq_thresh(reg_acq_thresh),
      .reg_acq_timeout(reg_acq_timeout),
      .reg_recip_p(reg_recip_p),
      .reg_sfd_cfg(reg_sfd_cfg),
      .reg_sfd_thresh(reg_sfd_thresh),
      .reg_fp_cfg(reg_fp_cfg),
      .reg_fp_noise(reg_fp_noise),
      .reg_ant_delay(reg_ant_delay),
      .reg_fp_quality(reg_fp_quality),
      .reg_sts_limits(reg_sts_limits),
      .reg_path_limit(reg_path_limit),
      .reg_sts_cfg(reg_sts_cfg),
      .reg_pld_cfg(reg_pld_cfg),
      .sts_key(sts_key),
      .sts_counter(sts_counter),
      .sts_fresh(sts_fresh)
  );

  // Configuration shadow
  trn_seq_shadow u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .arm_go(arm_go),
      .reg_frame(reg_frame),
      .reg_sfd_pattern(reg_sfd_pattern),
      .code_image(code_image),
      .reg_fe_dc(reg_fe_dc),
      .reg_fe_gain(reg_fe_gain),
      .reg_agc_cfg(reg_agc_cfg),
      .reg_agc_target(reg_agc_target),
      .reg_agc_timing(reg_agc_timing),
      .reg_nco_freq(reg_nco_freq),
      .reg_trk_cfg(reg_trk_cfg),
      .reg_trk_step(reg_trk_step),
      .reg_trk_limit(reg_trk_limit),
      .reg_drift_ratio(reg_drift_ratio),
      .reg_acq_cfg(reg_acq_cfg),
      .reg_acq_thresh(reg_acq_thresh),
      .reg_acq_timeout(reg_acq_timeout),
      .reg_recip_p(reg_recip_p),
      .reg_sfd_cfg(reg_sfd_cfg),
      .reg_sfd_thresh(reg_sfd_thresh),
      .reg_fp_cfg(reg_fp_cfg),
      .reg_fp_noise(reg_fp_noise),
      .reg_ant_delay(reg_ant_delay),
      .reg_fp_quality(reg_fp_quality),
      .reg_sts_limits(reg_sts_limits),
      .reg_path_limit(reg_path_limit),
      .reg_sts_cfg(reg_sts_cfg),
      .reg_pld_cfg(reg_pld_cfg),
      .sts_key(sts_key),
      .sts_counter(sts_counter),
      .sts_fresh(sts_fresh),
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
      .cfg_sts_key(cfg_sts_key),
      .cfg_sts_counter(cfg_sts_counter),
      .cfg_sts_fresh(cfg_sts_fresh),
      .cfg_sts_trk_en(cfg_sts_trk_en),
      .cfg_sts_pnr_min(cfg_sts_pnr_min),
      .cfg_sts_amp_min(cfg_sts_amp_min),
      .cfg_path_limit(cfg_path_limit),
      .cfg_path_mult(cfg_path_mult),
      .cfg_pld_trk_en(cfg_pld_trk_en),
      .cfg_pld_soft_shift(cfg_pld_soft_shift)
  );

  // Frame state machine
  trn_seq_fsm u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_arm(cmd_arm),
      .cmd_abort(cmd_abort),
      .cmd_release(cmd_release),
      .ctrl_auto_rearm(ctrl_auto_rearm),
      .ctrl_cir_hold(ctrl_cir_hold),
      .writer_busy(writer_busy),
      .writer_done(writer_done),
      .win_busy(win_busy),
      .cfg_acq_timeout(cfg_acq_timeout),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .fe_pin_index(fe_pin_index),
      .fe_gain_step(fe_gain_step),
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
      .fpt_done(fpt_done),
      .fpt_error(fpt_error),
      .fpt_error_code(fpt_error_code),
      .fpt_ts(fpt_ts),
      .fpt_fp(fpt_fp),
      .fpt_pnr(fpt_pnr),
      .fpt_tap_i(fpt_tap_i),
      .fpt_tap_q(fpt_tap_q),
      .fpt_amp(fpt_amp),
      .sts_done(sts_done),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_fp(fpt_sts_fp),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_tap_i(fpt_sts_tap_i),
      .fpt_sts_tap_q(fpt_sts_tap_q),
      .fpt_sts_amp(fpt_sts_amp),
      .fpt_mid_phase(fpt_mid_phase),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .pld_length_valid(pld_length_valid),
      .pld_length(pld_length),
      .pld_done(pld_done),
      .pld_error(pld_error),
      .pld_error_code(pld_error_code),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .seq_cir_hold(seq_cir_hold),
      .arm_go(arm_go),
      .state_view(state_view),
      .busy(busy),
      .running(running),
      .cir_held(cir_held),
      .report_start(report_start),
      .report_code(report_code),
      .report_octets(report_octets),
      .word_index(word_index),
      .word_data(word_data)
  );

  // Report writer
  trn_seq_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .report_start(report_start),
      .report_octets(report_octets),
      .fifo_words(fifo_words),
      .word_index(word_index),
      .word_data(word_data),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .pld_rd_data(pld_rd_data),
      .push(push),
      .push_data(push_data),
      .push_keep(push_keep),
      .push_last(push_last),
      .writer_busy(writer_busy),
      .writer_wait(writer_wait),
      .writer_wait_event(writer_wait_event),
      .writer_done(writer_done)
  );

  // Output FIFO
  trn_seq_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .push_keep(push_keep),
      .push_last(push_last),
      .fifo_words(fifo_words),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast)
  );

endmodule

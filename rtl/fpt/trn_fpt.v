// First path and timestamp

module trn_fpt (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_frame_sts_blocks,
    cfg_code,
    cfg_fp_noise_mult,
    cfg_fp_peak_frac,
    cfg_fp_back,
    cfg_fp_noise_offset,
    cfg_fp_noise_log2,
    cfg_ant_delay,
    cfg_fp_pnr_min,
    cfg_sts_pnr_min,
    cfg_sts_amp_min,
    cfg_path_limit,
    cfg_path_mult,
    pac_sfd,
    pac_sfd_time,
    pac_done,
    pac_symbols,
    pac_slip_pending,
    pac_drift_ref,
    pac_drift_sum,
    fe_mid_valid,
    fe_mid_phase,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error,
    fpt_rd_req,
    fpt_rd_tap,
    sts_done,
    sts_stale,
    sts_origin,
    sts_drift_ref,
    sts_drift_sum,
    sts_drift_count,
    sts_rd_valid,
    sts_rd_data,
    fpt_sts_rd_req,
    fpt_sts_rd_row,
    fpt_pre_valid,
    fpt_done,
    fpt_error,
    fpt_error_code,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    fpt_drift,
    fpt_mid_phase,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_regs.vh"

  localparam integer DATA_W = TRN_FPT_TAPS * TRN_CIR_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_frame_sts_blocks;
  input wire [2*TRN_L_MAX-1:0] cfg_code;
  input wire [7:0] cfg_fp_noise_mult;
  input wire [7:0] cfg_fp_peak_frac;
  input wire [TRN_FP_BACK_W-1:0] cfg_fp_back;
  input wire [TRN_FP_BACK_W-1:0] cfg_fp_noise_offset;
  input wire [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  input wire [TRN_FPT_ANT_W-1:0] cfg_ant_delay;
  input wire [TRN_FPT_PNR_W-1:0] cfg_fp_pnr_min;
  input wire [TRN_FPT_PNR_W-1:0] cfg_sts_pnr_min;
  input wire [TRN_FPT_AMP_W-1:0] cfg_sts_amp_min;
  input wire [TRN_CHK_LIMIT_W-1:0] cfg_path_limit;
  input wire [TRN_FPT_PATH_MULT_W-1:0] cfg_path_mult;
  input wire pac_sfd;
  input wire [TRN_TIME_W-1:0] pac_sfd_time;
  input wire pac_done;
  input wire [TRN_FPT_SYM_W-1:0] pac_symbols;
  input wire [TRN_FPT_SLIP_W-1:0] pac_slip_pending;
  input wire [TRN_FPT_DRIFT_W-1:0] pac_drift_ref;
  input wire [TRN_FPT_DSUM_W-1:0] pac_drift_sum;
  input wire fe_mid_valid;
  input wire [TRN_FPT_PHASE_W-1:0] fe_mid_phase;
  input wire pac_rd_valid;
  input wire [DATA_W-1:0] pac_rd_data;
  input wire pac_rd_error;
  output wire fpt_rd_req;
  output wire [TRN_FPT_TAP_W-1:0] fpt_rd_tap;
  input wire sts_done;
  input wire sts_stale;
  input wire [TRN_STS_ORIGIN_W-1:0] sts_origin;
  input wire [TRN_FPT_DRIFT_W-1:0] sts_drift_ref;
  input wire [TRN_FPT_DSUM_W-1:0] sts_drift_sum;
  input wire [TRN_FPT_SYM_W-1:0] sts_drift_count;
  input wire sts_rd_valid;
  input wire [TRN_STS_ROW_W-1:0] sts_rd_data;
  output wire fpt_sts_rd_req;
  output wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  output wire fpt_pre_valid;
  output wire fpt_done;
  output wire fpt_error;
  output wire [TRN_CODE_W-1:0] fpt_error_code;
  output wire [TRN_TIME_W-1:0] fpt_ts;
  output wire [TRN_FPT_FP_W-1:0] fpt_fp;
  output wire [TRN_FPT_PNR_W-1:0] fpt_pnr;
  output wire [TRN_CIR_W-1:0] fpt_tap_i;
  output wire [TRN_CIR_W-1:0] fpt_tap_q;
  output wire [TRN_FPT_AMP_W-1:0] fpt_amp;
  output wire [TRN_FPT_DRIFT_W-1:0] fpt_drift;
  output wire [TRN_FPT_PHASE_W-1:0] fpt_mid_phase;
  output wire [TRN_TIME_W-1:0] fpt_sts_ts;
  output wire [TRN_FPT_FP_W-1:0] fpt_sts_fp;
  output wire [TRN_FPT_PNR_W-1:0] fpt_sts_pnr;
  output wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  output wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  output wire [TRN_FPT_AMP_W-1:0] fpt_sts_amp;

  wire pre_error;
  wire [TRN_CODE_W-1:0] pre_error_code;
  wire run_sts_start;
  wire [TRN_FPT_SYM_W-1:0] run_sts_symbols;
  wire [TRN_STS_ORIGIN_W-1:0] run_sts_origin;
  wire [TRN_FPT_DRIFT_W-1:0] run_sts_drift_ref;
  wire [TRN_FPT_DSUM_W-1:0] run_sts_drift_sum;
  wire [TRN_FPT_SYM_W-1:0] run_sts_drift_count;
  wire run_sts_done;
  wire signed [TRN_FPT_POS_W+TRN_FPT_FRAC_BITS:0] run_sts_fine;
  wire run_path_start;
  wire [TRN_STS_TAP_AW-1:0] run_path_tap;
  wire run_path_done;
  wire [TRN_FPT_MAG_W-1:0] run_path_mag;
  wire [TRN_FPT_SUM_W-1:0] run_path_ref;
  wire eng_sts;
  wire eng_rd_req;
  wire [TRN_FPT_TAP_W-1:0] eng_rd_tap;
  wire eng_rd_valid;
  wire [DATA_W-1:0] eng_rd_data;
  wire eng_rd_error;

  // One engine, the preamble CIR first and then the STS CIR
  trn_fpt_engine u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_fp_noise_mult(cfg_fp_noise_mult),
      .cfg_fp_peak_frac(cfg_fp_peak_frac),
      .cfg_fp_back(cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2(cfg_fp_noise_log2),
      .cfg_ant_delay(cfg_ant_delay),
      .cfg_fp_pnr_min(cfg_fp_pnr_min),
      .pac_sfd(pac_sfd),
      .pac_sfd_time(pac_sfd_time),
      .pac_done(pac_done),
      .pac_symbols(pac_symbols),
      .pac_slip_pending(pac_slip_pending),
      .pac_drift_ref(pac_drift_ref),
      .pac_drift_sum(pac_drift_sum),
      .run_sts_start(run_sts_start),
      .run_sts_symbols(run_sts_symbols),
      .run_sts_origin(run_sts_origin),
      .run_sts_drift_ref(run_sts_drift_ref),
      .run_sts_drift_sum(run_sts_drift_sum),
      .run_sts_drift_count(run_sts_drift_count),
      .run_path_start(run_path_start),
      .run_path_tap(run_path_tap),
      .eng_rd_valid(eng_rd_valid),
      .eng_rd_data(eng_rd_data),
      .eng_rd_error(eng_rd_error),
      .eng_rd_req(eng_rd_req),
      .eng_rd_tap(eng_rd_tap),
      .eng_sts(eng_sts),
      .fpt_pre_valid(fpt_pre_valid),
      .fpt_error(pre_error),
      .fpt_error_code(pre_error_code),
      .fpt_ts(fpt_ts),
      .fpt_fp(fpt_fp),
      .fpt_pnr(fpt_pnr),
      .fpt_tap_i(fpt_tap_i),
      .fpt_tap_q(fpt_tap_q),
      .fpt_amp(fpt_amp),
      .fpt_drift(fpt_drift),
      .run_sts_done(run_sts_done),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_fp(fpt_sts_fp),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_tap_i(fpt_sts_tap_i),
      .fpt_sts_tap_q(fpt_sts_tap_q),
      .fpt_sts_amp(fpt_sts_amp),
      .run_sts_fine(run_sts_fine),
      .run_path_done(run_path_done),
      .run_path_mag(run_path_mag),
      .run_path_ref(run_path_ref)
  );

  trn_fpt_src u_src (
      .eng_sts(eng_sts),
      .eng_rd_req(eng_rd_req),
      .eng_rd_tap(eng_rd_tap),
      .pac_rd_valid(pac_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pac_rd_error(pac_rd_error),
      .sts_rd_valid(sts_rd_valid),
      .sts_rd_data(sts_rd_data),
      .fpt_rd_req(fpt_rd_req),
      .fpt_rd_tap(fpt_rd_tap),
      .fpt_sts_rd_req(fpt_sts_rd_req),
      .fpt_sts_rd_row(fpt_sts_rd_row),
      .eng_rd_valid(eng_rd_valid),
      .eng_rd_data(eng_rd_data),
      .eng_rd_error(eng_rd_error)
  );

  trn_fpt_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_frame_l(cfg_frame_l),
      .cfg_code(cfg_code),
      .cfg_sts_pnr_min(cfg_sts_pnr_min),
      .cfg_sts_amp_min(cfg_sts_amp_min),
      .cfg_path_limit(cfg_path_limit),
      .cfg_path_mult(cfg_path_mult),
      .pre_done(fpt_pre_valid),
      .pre_error(pre_error),
      .pre_error_code(pre_error_code),
      .pre_ts(fpt_ts),
      .pre_amp(fpt_amp),
      .sts_done(sts_done),
      .sts_stale(sts_stale),
      .sts_origin(sts_origin),
      .sts_drift_ref(sts_drift_ref),
      .sts_drift_sum(sts_drift_sum),
      .sts_drift_count(sts_drift_count),
      .fe_mid_valid(fe_mid_valid),
      .fe_mid_phase(fe_mid_phase),
      .run_sts_done(run_sts_done),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_amp(fpt_sts_amp),
      .run_sts_fine(run_sts_fine),
      .run_path_done(run_path_done),
      .run_path_mag(run_path_mag),
      .run_path_ref(run_path_ref),
      .run_sts_start(run_sts_start),
      .run_sts_symbols(run_sts_symbols),
      .run_sts_origin(run_sts_origin),
      .run_sts_drift_ref(run_sts_drift_ref),
      .run_sts_drift_sum(run_sts_drift_sum),
      .run_sts_drift_count(run_sts_drift_count),
      .run_path_start(run_path_start),
      .run_path_tap(run_path_tap),
      .chk_done(fpt_done),
      .chk_error(fpt_error),
      .chk_error_code(fpt_error_code),
      .fpt_mid_phase(fpt_mid_phase)
  );

endmodule

// First-path unit against its M007 mutant

// depth: 3
// engine: smtbmc bitwuzla
module miter_M007 (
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
    fe_mid_valid,
    fe_mid_phase,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_regs.vh"

  localparam integer DATA_W = TRN_FPT_TAPS * TRN_CIR_DATA_W;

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

  wire gold_rd_req;
  wire [TRN_FPT_TAP_W-1:0] gold_rd_tap;
  wire gold_done;
  wire [TRN_TIME_W-1:0] gold_ts;
  wire [TRN_FPT_FP_W-1:0] gold_fp;
  wire [TRN_FPT_PNR_W-1:0] gold_pnr;
  wire [TRN_CIR_W-1:0] gold_tap_i;
  wire [TRN_CIR_W-1:0] gold_tap_q;
  wire [TRN_FPT_AMP_W-1:0] gold_amp;
  wire gold_error;
  wire [TRN_CODE_W-1:0] gold_error_code;
  wire [TRN_FPT_DRIFT_W-1:0] gold_drift;
  wire [TRN_FPT_PHASE_W-1:0] gold_mid_phase;
  wire mutant_rd_req;
  wire [TRN_FPT_TAP_W-1:0] mutant_rd_tap;
  wire mutant_done;
  wire [TRN_TIME_W-1:0] mutant_ts;
  wire [TRN_FPT_FP_W-1:0] mutant_fp;
  wire [TRN_FPT_PNR_W-1:0] mutant_pnr;
  wire [TRN_CIR_W-1:0] mutant_tap_i;
  wire [TRN_CIR_W-1:0] mutant_tap_q;
  wire [TRN_FPT_AMP_W-1:0] mutant_amp;
  wire mutant_error;
  wire [TRN_CODE_W-1:0] mutant_error_code;
  wire [TRN_FPT_DRIFT_W-1:0] mutant_drift;
  wire [TRN_FPT_PHASE_W-1:0] mutant_mid_phase;

  trn_fpt gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_start          (seq_start),
      .seq_stop           (seq_stop),
      .cfg_frame_l        (cfg_frame_l),
      .cfg_frame_s16      (cfg_frame_s16),
      .cfg_fp_noise_mult  (cfg_fp_noise_mult),
      .cfg_fp_peak_frac   (cfg_fp_peak_frac),
      .cfg_fp_back        (cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2  (cfg_fp_noise_log2),
      .cfg_ant_delay      (cfg_ant_delay),
      .cfg_fp_pnr_min     (cfg_fp_pnr_min),
      .pac_sfd            (pac_sfd),
      .pac_sfd_time       (pac_sfd_time),
      .pac_done           (pac_done),
      .pac_symbols        (pac_symbols),
      .pac_slip_pending   (pac_slip_pending),
      .pac_drift_ref      (pac_drift_ref),
      .pac_drift_sum      (pac_drift_sum),
      .fe_mid_valid       (fe_mid_valid),
      .fe_mid_phase       (fe_mid_phase),
      .pac_rd_valid       (pac_rd_valid),
      .pac_rd_data        (pac_rd_data),
      .pac_rd_error       (pac_rd_error),
      .fpt_rd_req         (gold_rd_req),
      .fpt_rd_tap         (gold_rd_tap),
      .fpt_done           (gold_done),
      .fpt_ts             (gold_ts),
      .fpt_fp             (gold_fp),
      .fpt_pnr            (gold_pnr),
      .fpt_tap_i          (gold_tap_i),
      .fpt_tap_q          (gold_tap_q),
      .fpt_amp            (gold_amp),
      .fpt_error          (gold_error),
      .fpt_error_code     (gold_error_code),
      .fpt_drift          (gold_drift),
      .fpt_mid_phase      (gold_mid_phase)
  );

  trn_fpt_mutant mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_start          (seq_start),
      .seq_stop           (seq_stop),
      .cfg_frame_l        (cfg_frame_l),
      .cfg_frame_s16      (cfg_frame_s16),
      .cfg_fp_noise_mult  (cfg_fp_noise_mult),
      .cfg_fp_peak_frac   (cfg_fp_peak_frac),
      .cfg_fp_back        (cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2  (cfg_fp_noise_log2),
      .cfg_ant_delay      (cfg_ant_delay),
      .cfg_fp_pnr_min     (cfg_fp_pnr_min),
      .pac_sfd            (pac_sfd),
      .pac_sfd_time       (pac_sfd_time),
      .pac_done           (pac_done),
      .pac_symbols        (pac_symbols),
      .pac_slip_pending   (pac_slip_pending),
      .pac_drift_ref      (pac_drift_ref),
      .pac_drift_sum      (pac_drift_sum),
      .fe_mid_valid       (fe_mid_valid),
      .fe_mid_phase       (fe_mid_phase),
      .pac_rd_valid       (pac_rd_valid),
      .pac_rd_data        (pac_rd_data),
      .pac_rd_error       (pac_rd_error),
      .fpt_rd_req         (mutant_rd_req),
      .fpt_rd_tap         (mutant_rd_tap),
      .fpt_done           (mutant_done),
      .fpt_ts             (mutant_ts),
      .fpt_fp             (mutant_fp),
      .fpt_pnr            (mutant_pnr),
      .fpt_tap_i          (mutant_tap_i),
      .fpt_tap_q          (mutant_tap_q),
      .fpt_amp            (mutant_amp),
      .fpt_error          (mutant_error),
      .fpt_error_code     (mutant_error_code),
      .fpt_drift          (mutant_drift),
      .fpt_mid_phase      (mutant_mid_phase)
  );

  // state except: peak_clear_r
  `include "state_equal.svh"

  // Start both from reset in the same state, and count the cycles since the
  // last reset, which may come at any time
  reg init = 1'b1;
  reg [1:0] after = 2'd0;
  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) after <= 2'd0;
    else if (after != 2'd3) after <= after + 2'd1;
  end
  always @(*) begin
    if (init) begin
      assume (!rst_n);
      assume (state_equal);
    end
  end

  // Compare every output and register after the first cycle. The peak clear
  // may differ only in the first cycle after a reset.
  always @(*) begin
    if (!init) begin
      assert (state_equal);
      if (rst_n && (after >= 2'd1)) assert (gold.peak_clear_r == mutant.peak_clear_r);
      assert (gold_rd_req == mutant_rd_req);
      assert (gold_rd_tap == mutant_rd_tap);
      assert (gold_done == mutant_done);
      assert (gold_ts == mutant_ts);
      assert (gold_fp == mutant_fp);
      assert (gold_pnr == mutant_pnr);
      assert (gold_tap_i == mutant_tap_i);
      assert (gold_tap_q == mutant_tap_q);
      assert (gold_amp == mutant_amp);
      assert (gold_error == mutant_error);
      assert (gold_error_code == mutant_error_code);
      assert (gold_drift == mutant_drift);
      assert (gold_mid_phase == mutant_mid_phase);
    end
  end

endmodule

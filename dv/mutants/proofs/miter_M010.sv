// First-path engine against its M010 mutant

// depth: 3
// engine: smtbmc yices
// state except: slip_r
// miter: shared registers
module miter_M010 (
    input wire clk,
    input wire rst_n,
    input wire seq_start,
    input wire seq_stop,
    input wire [6:0] cfg_frame_l,
    input wire cfg_frame_s16,
    input wire [7:0] cfg_fp_noise_mult,
    input wire [7:0] cfg_fp_peak_frac,
    input wire [9:0] cfg_fp_back,
    input wire [9:0] cfg_fp_noise_offset,
    input wire [3:0] cfg_fp_noise_log2,
    input wire [15:0] cfg_ant_delay,
    input wire [15:0] cfg_fp_pnr_min,
    input wire pac_sfd,
    input wire [39:0] pac_sfd_time,
    input wire pac_done,
    input wire [15:0] pac_symbols,
    input wire [1:0] pac_slip_pending,
    input wire [15:0] pac_drift_ref,
    input wire [31:0] pac_drift_sum,
    input wire run_sts_start,
    input wire [15:0] run_sts_symbols,
    input wire [11:0] run_sts_origin,
    input wire [15:0] run_sts_drift_ref,
    input wire [31:0] run_sts_drift_sum,
    input wire [15:0] run_sts_drift_count,
    input wire run_path_start,
    input wire [7:0] run_path_tap,
    input wire eng_rd_valid,
    input wire [447:0] eng_rd_data,
    input wire eng_rd_error
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  wire gold_eng_rd_req;
  wire [9:0] gold_eng_rd_tap;
  wire gold_eng_sts;
  wire gold_fpt_pre_valid;
  wire gold_fpt_error;
  wire [3:0] gold_fpt_error_code;
  wire [39:0] gold_fpt_ts;
  wire [15:0] gold_fpt_fp;
  wire [15:0] gold_fpt_pnr;
  wire [27:0] gold_fpt_tap_i;
  wire [27:0] gold_fpt_tap_q;
  wire [15:0] gold_fpt_amp;
  wire [15:0] gold_fpt_drift;
  wire gold_run_sts_done;
  wire [39:0] gold_fpt_sts_ts;
  wire [15:0] gold_fpt_sts_fp;
  wire [15:0] gold_fpt_sts_pnr;
  wire [19:0] gold_fpt_sts_tap_i;
  wire [19:0] gold_fpt_sts_tap_q;
  wire [15:0] gold_fpt_sts_amp;
  wire [19:0] gold_run_sts_fine;
  wire gold_run_path_done;
  wire [37:0] gold_run_path_mag;
  wire [47:0] gold_run_path_ref;
  wire mutant_eng_rd_req;
  wire [9:0] mutant_eng_rd_tap;
  wire mutant_eng_sts;
  wire mutant_fpt_pre_valid;
  wire mutant_fpt_error;
  wire [3:0] mutant_fpt_error_code;
  wire [39:0] mutant_fpt_ts;
  wire [15:0] mutant_fpt_fp;
  wire [15:0] mutant_fpt_pnr;
  wire [27:0] mutant_fpt_tap_i;
  wire [27:0] mutant_fpt_tap_q;
  wire [15:0] mutant_fpt_amp;
  wire [15:0] mutant_fpt_drift;
  wire mutant_run_sts_done;
  wire [39:0] mutant_fpt_sts_ts;
  wire [15:0] mutant_fpt_sts_fp;
  wire [15:0] mutant_fpt_sts_pnr;
  wire [19:0] mutant_fpt_sts_tap_i;
  wire [19:0] mutant_fpt_sts_tap_q;
  wire [15:0] mutant_fpt_sts_amp;
  wire [19:0] mutant_run_sts_fine;
  wire mutant_run_path_done;
  wire [37:0] mutant_run_path_mag;
  wire [47:0] mutant_run_path_ref;

  trn_fpt_engine gold (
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
      .eng_rd_req(gold_eng_rd_req),
      .eng_rd_tap(gold_eng_rd_tap),
      .eng_sts(gold_eng_sts),
      .fpt_pre_valid(gold_fpt_pre_valid),
      .fpt_error(gold_fpt_error),
      .fpt_error_code(gold_fpt_error_code),
      .fpt_ts(gold_fpt_ts),
      .fpt_fp(gold_fpt_fp),
      .fpt_pnr(gold_fpt_pnr),
      .fpt_tap_i(gold_fpt_tap_i),
      .fpt_tap_q(gold_fpt_tap_q),
      .fpt_amp(gold_fpt_amp),
      .fpt_drift(gold_fpt_drift),
      .run_sts_done(gold_run_sts_done),
      .fpt_sts_ts(gold_fpt_sts_ts),
      .fpt_sts_fp(gold_fpt_sts_fp),
      .fpt_sts_pnr(gold_fpt_sts_pnr),
      .fpt_sts_tap_i(gold_fpt_sts_tap_i),
      .fpt_sts_tap_q(gold_fpt_sts_tap_q),
      .fpt_sts_amp(gold_fpt_sts_amp),
      .run_sts_fine(gold_run_sts_fine),
      .run_path_done(gold_run_path_done),
      .run_path_mag(gold_run_path_mag),
      .run_path_ref(gold_run_path_ref)
  );

  trn_fpt_engine_mutant mutant (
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
      .eng_rd_req(mutant_eng_rd_req),
      .eng_rd_tap(mutant_eng_rd_tap),
      .eng_sts(mutant_eng_sts),
      .fpt_pre_valid(mutant_fpt_pre_valid),
      .fpt_error(mutant_fpt_error),
      .fpt_error_code(mutant_fpt_error_code),
      .fpt_ts(mutant_fpt_ts),
      .fpt_fp(mutant_fpt_fp),
      .fpt_pnr(mutant_fpt_pnr),
      .fpt_tap_i(mutant_fpt_tap_i),
      .fpt_tap_q(mutant_fpt_tap_q),
      .fpt_amp(mutant_fpt_amp),
      .fpt_drift(mutant_fpt_drift),
      .run_sts_done(mutant_run_sts_done),
      .fpt_sts_ts(mutant_fpt_sts_ts),
      .fpt_sts_fp(mutant_fpt_sts_fp),
      .fpt_sts_pnr(mutant_fpt_sts_pnr),
      .fpt_sts_tap_i(mutant_fpt_sts_tap_i),
      .fpt_sts_tap_q(mutant_fpt_sts_tap_q),
      .fpt_sts_amp(mutant_fpt_sts_amp),
      .run_sts_fine(mutant_run_sts_fine),
      .run_path_done(mutant_run_path_done),
      .run_path_mag(mutant_run_path_mag),
      .run_path_ref(mutant_run_path_ref)
  );

  `include "state_equal.svh"

  // Start both copies in one state, held in reset in the first cycle
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n && state_equal && (gold.slip_r == mutant.slip_r));

  // The slip register may differ only while the engine idles, waits for the CIR or
  // reads the path taps, because the timestamp states are entered only through a
  // load of it. The rest of the state is equal.

  always @(*) begin
    if (!init) begin
      assert (state_equal);
      assert ((gold.state_r == TRN_FPT_ST_IDLE) || (gold.state_r == TRN_FPT_ST_WAIT) || (gold.state_r == TRN_FPT_ST_PATH) ||
              (gold.state_r == TRN_FPT_ST_REF) || (gold.slip_r == mutant.slip_r));
      assert (gold_eng_rd_req == mutant_eng_rd_req);
      assert (gold_eng_rd_tap == mutant_eng_rd_tap);
      assert (gold_eng_sts == mutant_eng_sts);
      assert (gold_fpt_pre_valid == mutant_fpt_pre_valid);
      assert (gold_fpt_error == mutant_fpt_error);
      assert (gold_fpt_error_code == mutant_fpt_error_code);
      assert (gold_fpt_ts == mutant_fpt_ts);
      assert (gold_fpt_fp == mutant_fpt_fp);
      assert (gold_fpt_pnr == mutant_fpt_pnr);
      assert (gold_fpt_tap_i == mutant_fpt_tap_i);
      assert (gold_fpt_tap_q == mutant_fpt_tap_q);
      assert (gold_fpt_amp == mutant_fpt_amp);
      assert (gold_fpt_drift == mutant_fpt_drift);
      assert (gold_run_sts_done == mutant_run_sts_done);
      assert (gold_fpt_sts_ts == mutant_fpt_sts_ts);
      assert (gold_fpt_sts_fp == mutant_fpt_sts_fp);
      assert (gold_fpt_sts_pnr == mutant_fpt_sts_pnr);
      assert (gold_fpt_sts_tap_i == mutant_fpt_sts_tap_i);
      assert (gold_fpt_sts_tap_q == mutant_fpt_sts_tap_q);
      assert (gold_fpt_sts_amp == mutant_fpt_sts_amp);
      assert (gold_run_sts_fine == mutant_run_sts_fine);
      assert (gold_run_path_done == mutant_run_path_done);
      assert (gold_run_path_mag == mutant_run_path_mag);
      assert (gold_run_path_ref == mutant_run_path_ref);
    end
  end

endmodule

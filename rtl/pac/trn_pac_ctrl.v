// Accumulator control

module trn_pac_ctrl (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    seq_arm_index,
    seq_cir_hold,
    pass_len,
    start_len,
    plus_thr,
    false_thr,
    sfd16,
    in_index,
    in_time,
    in_i,
    in_q,
    in_mag,
    acq_coh_start,
    acq_coh_origin,
    acq_srch_restart,
    acq_srch_origin,
    acq_coh_strong,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    fe_drift_valid,
    fe_drift_frac,
    fe_drift_index,
    tag_scale,
    tag_fold_hit,
    tag_fold_busy,
    tag_before_end,
    tag_clear,
    tag_fold_run,
    tag_fold_limit,
    tag_fold_floor,
    tag_end_index,
    tag_scale_load,
    tag_scale_value,
    tag_level_valid,
    tag_level_ratio,
    met_dec_valid,
    met_dec_plus,
    met_res_valid,
    met_res_par,
    met_res_ratio,
    met_res_dec,
    met_trk_re,
    met_trk_im,
    met_pass_start,
    met_pass_par,
    met_peak,
    met_ref_count,
    rmw_active,
    rmw_ram_double,
    rmw_double_par,
    rmw_read_wait,
    rmw_par_busy,
    rmw_ram_single,
    rmw_srch_sat,
    rmw_pass_sat,
    rmw_peak_tap,
    rmw_peak_par,
    rmw_flush,
    rmw_keep,
    rmw_keep_par,
    rmw_scale_even,
    rmw_scale_odd,
    rmw_sat_clear,
    ld_s2,
    ly_s2,
    index_s2,
    sfd_declare,
    sfd_reject,
    sfd_expire,
    sfd_busy,
    sfd_clear,
    sfd_push,
    sfd_push_ratio,
    sfd_push_dec,
    sfd_push_erased,
    sfd_push_pass,
    sfd_push_slow,
    sfd_push_strong,
    port_double,
    port_single,
    read_set,
    port_set,
    dec_missing,
    pac_sfd,
    pac_sfd_index,
    pac_sfd_time,
    pac_done,
    pac_error,
    pac_error_code,
    pac_peak_tap,
    pac_symbols,
    pac_slip_pending,
    pac_saturated,
    pac_slips,
    pac_corrected,
    pac_reject,
    pac_freeze,
    pac_freeze_index,
    pac_drift_ref,
    pac_drift_sum,
    pac_trk_valid,
    pac_trk_re,
    pac_trk_im,
    pac_trk_index
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_INDEX_W-1:0] seq_arm_index;
  input wire seq_cir_hold;
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  input wire [TRN_PAC_LEN_W-1:0] start_len;
  input wire [7:0] plus_thr;
  input wire [7:0] false_thr;
  input wire sfd16;
  input wire [TRN_INDEX_W-1:0] in_index;
  input wire [TRN_TIME_W-1:0] in_time;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_i;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_q;
  input wire [TRN_MAG_W*TRN_LANES-1:0] in_mag;
  input wire acq_coh_start;
  input wire [TRN_INDEX_W-1:0] acq_coh_origin;
  input wire acq_srch_restart;
  input wire [TRN_INDEX_W-1:0] acq_srch_origin;
  input wire acq_coh_strong;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire fe_drift_valid;
  input wire [TRN_PAC_DRIFT_W-1:0] fe_drift_frac;
  input wire [TRN_INDEX_W-1:0] fe_drift_index;
  input wire [TRN_PAC_SCALE_W-1:0] tag_scale;
  input wire tag_fold_hit;
  input wire tag_fold_busy;
  input wire tag_before_end;
  output wire tag_clear;
  output wire tag_fold_run;
  output wire [TRN_INDEX_W-1:0] tag_fold_limit;
  output wire [TRN_INDEX_W-1:0] tag_fold_floor;
  output wire [TRN_INDEX_W-1:0] tag_end_index;
  output wire tag_scale_load;
  output wire [TRN_PAC_SCALE_W-1:0] tag_scale_value;
  output wire tag_level_valid;
  output wire [TRN_RATIO_W-1:0] tag_level_ratio;
  input wire met_dec_valid;
  input wire met_dec_plus;
  input wire met_res_valid;
  input wire met_res_par;
  input wire [TRN_PAC_R_W-1:0] met_res_ratio;
  input wire [1:0] met_res_dec;
  input wire [TRN_INDEX_W-1:0] met_trk_re;
  input wire [TRN_INDEX_W-1:0] met_trk_im;
  output wire met_pass_start;
  output wire met_pass_par;
  output wire [TRN_POS_W-1:0] met_peak;
  output wire [TRN_PAC_N_W-1:0] met_ref_count;
  input wire rmw_active;
  input wire rmw_ram_double;
  input wire [1:0] rmw_double_par;
  input wire [1:0] rmw_read_wait;
  input wire [1:0] rmw_par_busy;
  input wire rmw_ram_single;
  input wire rmw_srch_sat;
  input wire [1:0] rmw_pass_sat;
  input wire [TRN_POS_W-1:0] rmw_peak_tap;
  // Only the bound checker compares the peak parity
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rmw_peak_par;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rmw_flush;
  output wire rmw_keep;
  output wire rmw_keep_par;
  output wire [TRN_PAC_SCALE_W-1:0] rmw_scale_even;
  output wire [TRN_PAC_SCALE_W-1:0] rmw_scale_odd;
  output wire [1:0] rmw_sat_clear;
  output wire [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  output wire [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  output wire [TRN_INDEX_W-1:0] index_s2;
  input wire sfd_declare;
  input wire sfd_reject;
  input wire sfd_expire;
  input wire sfd_busy;
  output wire sfd_clear;
  output wire sfd_push;
  output wire [TRN_PAC_R_W-1:0] sfd_push_ratio;
  output wire [1:0] sfd_push_dec;
  output wire sfd_push_erased;
  output wire [TRN_PAC_PASS_W-1:0] sfd_push_pass;
  output wire sfd_push_slow;
  output wire sfd_push_strong;
  input wire port_double;
  input wire port_single;
  output wire read_set;
  output wire port_set;
  output wire dec_missing;
  output wire pac_sfd;
  output wire [TRN_INDEX_W-1:0] pac_sfd_index;
  output wire [TRN_TIME_W-1:0] pac_sfd_time;
  output wire pac_done;
  output wire pac_error;
  output wire [TRN_CODE_W-1:0] pac_error_code;
  output wire [TRN_POS_W-1:0] pac_peak_tap;
  output wire [TRN_PAC_N_W-1:0] pac_symbols;
  output wire [1:0] pac_slip_pending;
  output wire pac_saturated;
  output wire [TRN_PAC_SLIPS_W-1:0] pac_slips;
  output wire pac_corrected;
  output wire pac_reject;
  output wire pac_freeze;
  output wire [TRN_INDEX_W-1:0] pac_freeze_index;
  output wire [TRN_PAC_DRIFT_W-1:0] pac_drift_ref;
  output wire [TRN_PAC_DRIFT_SUM_W-1:0] pac_drift_sum;
  output wire pac_trk_valid;
  output wire [TRN_INDEX_W-1:0] pac_trk_re;
  output wire [TRN_INDEX_W-1:0] pac_trk_im;
  output wire [TRN_INDEX_W-1:0] pac_trk_index;

  wire attempt;
  wire [TRN_MODE_W-1:0] mode;
  wire stream_mode;
  wire [TRN_INDEX_W-1:0] v_diff;
  wire [TRN_INDEX_W-1:0] u_diff;
  wire boundary;
  wire test_end;
  wire has_ref;
  wire erased_now;
  wire commit;
  wire commit_taken;
  wire take_late;
  wire next_shift;
  wire [TRN_PAC_N_W-1:0] next_count;
  wire next_set;
  wire srch_first;
  wire srch_restart;
  wire coh_strong;
  wire cur_par;
  wire cur_read;
  wire cur_rset;
  wire cur_wset;
  wire cur_shift;
  wire cur_fwd;
  wire cur_level;
  wire cur_wait;
  wire cur_test_last;
  wire level_hit;
  wire band_full;
  wire pending_shift;
  wire sfd_shift;
  wire [TRN_PAC_PASS_W-1:0] pass_count;
  wire [TRN_PAC_N_W-1:0] ref_count;
  wire [TRN_INDEX_W-1:0] pass_start;
  wire [TRN_INDEX_W-1:0] pass_end;
  wire [TRN_TIME_W-1:0] pass_time;
  wire [TRN_PAC_DRIFT_W-1:0] pass_drift;
  wire sfd_found;
  wire step_test;
  wire ram_error;
  wire expire_now;
  wire false_now;
  wire undo_error;
  wire undo_stop;
  wire flush_hold;
  wire post_issue;
  wire [TRN_PAC_LEN_W-1:0] resc_tap;
  wire resc_par;
  wire post_scale_load;
  wire post_flush;
  wire post_finish;
  wire post_drain_done;
  wire post_sat;
  wire sat_hit;

  assign met_ref_count = ref_count;
  // Report the SFD pass shift until the test pass ends, because an early slip taken at its
  // start lies after the SFD pass and must not reach the STS window placement
  assign pac_slip_pending = (sfd_found && (mode == TRN_MODE_COHERENT)) ?
      {sfd_shift, sfd_shift} : {pending_shift, pending_shift};
  assign pac_corrected = rmw_ram_single | port_single;
  assign tag_clear = seq_start;
  assign sfd_clear = seq_start | ~attempt;
  assign rmw_flush = seq_start | seq_stop | flush_hold;
  assign tag_level_valid = level_hit;

  trn_pac_pass u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_start       (seq_start),
      .seq_stop        (seq_stop),
      .seq_arm_index   (seq_arm_index),
      .seq_cir_hold    (seq_cir_hold),
      .pass_len        (pass_len),
      .start_len       (start_len),
      .in_index        (in_index),
      .in_time         (in_time),
      .acq_coh_start   (acq_coh_start),
      .acq_coh_origin  (acq_coh_origin),
      .acq_srch_restart(acq_srch_restart),
      .acq_srch_origin (acq_srch_origin),
      .acq_coh_strong  (acq_coh_strong),
      .fe_slip_valid   (fe_slip_valid),
      .fe_slip_late    (fe_slip_late),
      .fe_slip_index   (fe_slip_index),
      .fe_drift_valid  (fe_drift_valid),
      .fe_drift_frac   (fe_drift_frac),
      .fe_drift_index  (fe_drift_index),
      .tag_scale       (tag_scale),
      .tag_fold_hit    (tag_fold_hit),
      .tag_before_end  (tag_before_end),
      .met_dec_valid   (met_dec_valid),
      .met_dec_plus    (met_dec_plus),
      .rmw_par_busy    (rmw_par_busy),
      .rmw_srch_sat    (rmw_srch_sat),
      .rmw_peak_tap    (rmw_peak_tap),
      .sfd_found       (sfd_found),
      .level_hit       (level_hit),
      .band_full       (band_full),
      .ram_error       (ram_error),
      .expire_now      (expire_now),
      .false_now       (false_now),
      .undo_error      (undo_error),
      .undo_stop       (undo_stop),
      .post_scale_load (post_scale_load),
      .post_finish     (post_finish),
      .post_drain_done (post_drain_done),
      .post_sat        (post_sat),
      .sat_hit         (sat_hit),
      .attempt         (attempt),
      .mode            (mode),
      .stream_mode     (stream_mode),
      .v_diff          (v_diff),
      .u_diff          (u_diff),
      .boundary        (boundary),
      .test_end        (test_end),
      .has_ref         (has_ref),
      .erased_now      (erased_now),
      .commit          (commit),
      .commit_taken    (commit_taken),
      .take_late       (take_late),
      .next_shift      (next_shift),
      .next_count      (next_count),
      .next_set        (next_set),
      .srch_first      (srch_first),
      .srch_restart    (srch_restart),
      .coh_strong      (coh_strong),
      .cur_par         (cur_par),
      .cur_read        (cur_read),
      .cur_rset        (cur_rset),
      .cur_wset        (cur_wset),
      .cur_shift       (cur_shift),
      .cur_fwd         (cur_fwd),
      .cur_level       (cur_level),
      .cur_wait        (cur_wait),
      .cur_test_last   (cur_test_last),
      .pending_shift   (pending_shift),
      .sfd_shift       (sfd_shift),
      .pass_count      (pass_count),
      .ref_count       (ref_count),
      .pass_start      (pass_start),
      .pass_end        (pass_end),
      .pass_time       (pass_time),
      .pass_drift      (pass_drift),
      .tag_fold_run    (tag_fold_run),
      .tag_fold_limit  (tag_fold_limit),
      .tag_fold_floor  (tag_fold_floor),
      .tag_end_index   (tag_end_index),
      .tag_scale_load  (tag_scale_load),
      .tag_scale_value (tag_scale_value),
      .met_pass_start  (met_pass_start),
      .met_pass_par    (met_pass_par),
      .met_peak        (met_peak),
      .rmw_keep        (rmw_keep),
      .rmw_keep_par    (rmw_keep_par),
      .rmw_scale_even  (rmw_scale_even),
      .rmw_scale_odd   (rmw_scale_odd),
      .read_set        (read_set),
      .port_set        (port_set),
      .pac_peak_tap    (pac_peak_tap),
      .pac_symbols     (pac_symbols),
      .pac_saturated   (pac_saturated),
      .pac_slips       (pac_slips),
      .pac_drift_sum   (pac_drift_sum)
  );

  trn_pac_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_len     (pass_len),
      .in_index     (in_index),
      .in_i         (in_i),
      .in_q         (in_q),
      .in_mag       (in_mag),
      .mode         (mode),
      .stream_mode  (stream_mode),
      .v_diff       (v_diff),
      .u_diff       (u_diff),
      .test_end     (test_end),
      .take_late    (take_late),
      .commit       (commit),
      .next_shift   (next_shift),
      .next_count   (next_count),
      .next_set     (next_set),
      .srch_first   (srch_first),
      .srch_restart (srch_restart),
      .read_set     (read_set),
      .pending_shift(pending_shift),
      .cur_par      (cur_par),
      .cur_read     (cur_read),
      .cur_rset     (cur_rset),
      .cur_wset     (cur_wset),
      .cur_shift    (cur_shift),
      .cur_fwd      (cur_fwd),
      .post_issue   (post_issue),
      .resc_tap     (resc_tap),
      .resc_par     (resc_par),
      .rmw_flush    (rmw_flush),
      .ld_s2        (ld_s2),
      .ly_s2        (ly_s2),
      .index_s2     (index_s2)
  );

  trn_pac_result u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_start       (seq_start),
      .seq_stop        (seq_stop),
      .plus_thr        (plus_thr),
      .false_thr       (false_thr),
      .sfd16           (sfd16),
      .attempt         (attempt),
      .mode            (mode),
      .boundary        (boundary),
      .has_ref         (has_ref),
      .ref_count       (ref_count),
      .coh_strong      (coh_strong),
      .erased_now      (erased_now),
      .commit          (commit),
      .cur_par         (cur_par),
      .cur_level       (cur_level),
      .cur_wait        (cur_wait),
      .cur_test_last   (cur_test_last),
      .pass_count      (pass_count),
      .pass_start      (pass_start),
      .pass_end        (pass_end),
      .pass_time       (pass_time),
      .pass_drift      (pass_drift),
      .post_flush      (post_flush),
      .met_dec_valid   (met_dec_valid),
      .met_res_valid   (met_res_valid),
      .met_res_par     (met_res_par),
      .met_res_ratio   (met_res_ratio),
      .met_res_dec     (met_res_dec),
      .met_trk_re      (met_trk_re),
      .met_trk_im      (met_trk_im),
      .rmw_ram_double  (rmw_ram_double),
      .rmw_double_par  (rmw_double_par),
      .rmw_read_wait   (rmw_read_wait),
      .sfd_declare     (sfd_declare),
      .sfd_reject      (sfd_reject),
      .sfd_expire      (sfd_expire),
      .sfd_busy        (sfd_busy),
      .port_double     (port_double),
      .sfd_found       (sfd_found),
      .level_hit       (level_hit),
      .level_ratio     (tag_level_ratio),
      .band_full       (band_full),
      .step_test       (step_test),
      .ram_error       (ram_error),
      .expire_now      (expire_now),
      .false_now       (false_now),
      .undo_error      (undo_error),
      .undo_stop       (undo_stop),
      .flush_hold      (flush_hold),
      .sfd_push        (sfd_push),
      .sfd_push_ratio  (sfd_push_ratio),
      .sfd_push_dec    (sfd_push_dec),
      .sfd_push_erased (sfd_push_erased),
      .sfd_push_pass   (sfd_push_pass),
      .sfd_push_slow   (sfd_push_slow),
      .sfd_push_strong (sfd_push_strong),
      .dec_missing     (dec_missing),
      .pac_sfd         (pac_sfd),
      .pac_sfd_index   (pac_sfd_index),
      .pac_sfd_time    (pac_sfd_time),
      .pac_error       (pac_error),
      .pac_error_code  (pac_error_code),
      .pac_reject      (pac_reject),
      .pac_freeze      (pac_freeze),
      .pac_freeze_index(pac_freeze_index),
      .pac_trk_valid   (pac_trk_valid),
      .pac_trk_re      (pac_trk_re),
      .pac_trk_im      (pac_trk_im),
      .pac_trk_index   (pac_trk_index),
      .pac_drift_ref   (pac_drift_ref)
  );

  trn_pac_post u_post (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_start      (seq_start),
      .seq_stop       (seq_stop),
      .pass_len       (pass_len),
      .mode           (mode),
      .boundary       (boundary),
      .test_end       (test_end),
      .cur_par        (cur_par),
      .pending_shift  (pending_shift),
      .commit_taken   (commit_taken),
      .step_test      (step_test),
      .ram_error      (ram_error),
      .expire_now     (expire_now),
      .false_now      (false_now),
      .undo_error     (undo_error),
      .undo_stop      (undo_stop),
      .tag_scale      (tag_scale),
      .tag_fold_busy  (tag_fold_busy),
      .tag_scale_load (tag_scale_load),
      .rmw_active     (rmw_active),
      .rmw_pass_sat   (rmw_pass_sat),
      .post_issue     (post_issue),
      .resc_tap       (resc_tap),
      .resc_par       (resc_par),
      .post_scale_load(post_scale_load),
      .post_flush     (post_flush),
      .post_finish    (post_finish),
      .post_drain_done(post_drain_done),
      .post_sat       (post_sat),
      .sat_hit        (sat_hit),
      .rmw_sat_clear  (rmw_sat_clear),
      .pac_done       (pac_done)
  );

endmodule

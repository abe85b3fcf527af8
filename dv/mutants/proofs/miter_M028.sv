// Accumulator control and SFD detector against the M028 mutant of the pass time

// depth: 1
// engine: smtbmc bitwuzla
// parent: trn_pac_ctrl g_ctrl.u_ctrl
// state except: u_pass.pass_time u_result.rec_time u_result.cand_time

// The control and the SFD detector as trn_pac joins them. Every other unit of the
// accumulator is left out, so its outputs are free inputs here.
module miter_M028_core #(
    parameter bit MUTANT = 1'b0
) (
    input wire clk,
    input wire rst_n,
    input wire seq_start,
    input wire seq_stop,
    input wire [31:0] seq_arm_index,
    input wire seq_cir_hold,
    input wire [6:0] cfg_frame_l,
    input wire cfg_frame_s16,
    input wire [7:0] plus_thr,
    input wire [7:0] false_thr,
    input wire sfd16,
    input wire [31:0] sfd_pattern,
    input wire [7:0] sfd_corr,
    input wire [3:0] sfd_mismatch_max,
    input wire [11:0] sfd_timeout,
    input wire [31:0] acq_mf_index,
    input wire [39:0] acq_mf_time,
    input wire [47:0] in_i,
    input wire [47:0] in_q,
    input wire [59:0] in_mag,
    input wire acq_coh_start,
    input wire [31:0] acq_coh_origin,
    input wire acq_srch_restart,
    input wire [31:0] acq_srch_origin,
    input wire acq_coh_strong,
    input wire fe_slip_valid,
    input wire fe_slip_late,
    input wire [31:0] fe_slip_index,
    input wire fe_drift_valid,
    input wire [15:0] fe_drift_frac,
    input wire [31:0] fe_drift_index,
    input wire [17:0] tag_scale,
    input wire tag_fold_hit,
    input wire tag_fold_busy,
    input wire tag_before_end,
    input wire met_dec_valid,
    input wire met_dec_plus,
    input wire met_res_valid,
    input wire met_res_par,
    input wire [9:0] met_res_ratio,
    input wire [1:0] met_res_dec,
    input wire [31:0] met_trk_re,
    input wire [31:0] met_trk_im,
    input wire rmw_active,
    input wire rmw_ram_double,
    input wire [1:0] rmw_double_par,
    input wire [1:0] rmw_read_wait,
    input wire [1:0] rmw_par_busy,
    input wire rmw_ram_single,
    input wire rmw_srch_sat,
    input wire [1:0] rmw_pass_sat,
    input wire [9:0] rmw_peak_tap,
    input wire rmw_peak_par,
    input wire port_double,
    input wire port_single
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  // Pass length and matched filter index, registered as in trn_pac
  wire [TRN_PAC_LEN_W-1:0] start_len;
  reg [TRN_PAC_LEN_W-1:0] pass_len;
  reg [TRN_INDEX_W-1:0] in_index;
  reg [TRN_TIME_W-1:0] in_time;

  assign start_len = cfg_frame_s16 ? {cfg_frame_l[5:0], 5'd0} : {1'b0, cfg_frame_l, 3'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_len <= 11'd1024;
    end else if (seq_start) begin
      pass_len <= start_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index <= {TRN_INDEX_W{1'b0}};
      in_time  <= {TRN_TIME_W{1'b0}};
    end else begin
      in_index <= acq_mf_index;
      in_time  <= acq_mf_time;
    end
  end

  // Control outputs
  wire tag_clear;
  wire tag_fold_run;
  wire [TRN_INDEX_W-1:0] tag_fold_limit;
  wire [TRN_INDEX_W-1:0] tag_fold_floor;
  wire [TRN_INDEX_W-1:0] tag_end_index;
  wire tag_scale_load;
  wire [TRN_PAC_SCALE_W-1:0] tag_scale_value;
  wire tag_level_valid;
  wire [TRN_RATIO_W-1:0] tag_level_ratio;
  wire met_pass_start;
  wire met_pass_par;
  wire [TRN_POS_W-1:0] met_peak;
  wire [TRN_PAC_N_W-1:0] met_ref_count;
  wire rmw_flush;
  wire rmw_keep;
  wire rmw_keep_par;
  wire [TRN_PAC_SCALE_W-1:0] rmw_scale_even;
  wire [TRN_PAC_SCALE_W-1:0] rmw_scale_odd;
  wire [1:0] rmw_sat_clear;
  wire [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  wire [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  wire [TRN_INDEX_W-1:0] index_s2;
  wire sfd_clear;
  wire sfd_push;
  wire [TRN_PAC_R_W-1:0] sfd_push_ratio;
  wire [1:0] sfd_push_dec;
  wire sfd_push_erased;
  wire [TRN_PAC_PASS_W-1:0] sfd_push_pass;
  wire sfd_push_slow;
  wire sfd_push_strong;
  wire read_set;
  wire port_set;
  wire dec_missing;
  wire pac_sfd;
  wire [TRN_INDEX_W-1:0] pac_sfd_index;
  wire [TRN_TIME_W-1:0] pac_sfd_time;
  wire pac_done;
  wire pac_error;
  wire [TRN_CODE_W-1:0] pac_error_code;
  wire [TRN_POS_W-1:0] pac_peak_tap;
  wire [TRN_PAC_N_W-1:0] pac_symbols;
  wire [1:0] pac_slip_pending;
  wire pac_saturated;
  wire [TRN_PAC_SLIPS_W-1:0] pac_slips;
  wire pac_corrected;
  wire pac_reject;
  wire pac_freeze;
  wire [TRN_INDEX_W-1:0] pac_freeze_index;
  wire [TRN_PAC_DRIFT_W-1:0] pac_drift_ref;
  wire [TRN_PAC_DRIFT_SUM_W-1:0] pac_drift_sum;
  wire pac_trk_valid;
  wire [TRN_INDEX_W-1:0] pac_trk_re;
  wire [TRN_INDEX_W-1:0] pac_trk_im;
  wire [TRN_INDEX_W-1:0] pac_trk_index;

  // SFD detector outputs
  wire sfd_declare;
  wire sfd_reject;
  wire sfd_expire;
  wire sfd_negative;
  wire sfd_slow;
  wire sfd_busy;

  generate
    if (MUTANT) begin : g_ctrl
      trn_pac_ctrl_mutant u_ctrl (.*);
    end else begin : g_ctrl
      trn_pac_ctrl u_ctrl (.*);
    end
  endgenerate

  trn_pac_sfd u_sfd (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (sfd_clear),
      .sfd16       (sfd16),
      .pattern     (sfd_pattern),
      .corr_thr    (sfd_corr),
      .mismatch_max(sfd_mismatch_max),
      .timeout     (sfd_timeout),
      .push        (sfd_push),
      .push_ratio  (sfd_push_ratio),
      .push_dec    (sfd_push_dec),
      .push_erased (sfd_push_erased),
      .push_pass   (sfd_push_pass),
      .push_slow   (sfd_push_slow),
      .push_strong (sfd_push_strong),
      .declare     (sfd_declare),
      .reject      (sfd_reject),
      .expire      (sfd_expire),
      .negative    (sfd_negative),
      .slow        (sfd_slow),
      .busy        (sfd_busy)
  );

endmodule

module miter_M028 (
    input wire clk,
    input wire rst_n,
    input wire seq_start,
    input wire seq_stop,
    input wire [31:0] seq_arm_index,
    input wire seq_cir_hold,
    input wire [6:0] cfg_frame_l,
    input wire cfg_frame_s16,
    input wire [7:0] plus_thr,
    input wire [7:0] false_thr,
    input wire sfd16,
    input wire [31:0] sfd_pattern,
    input wire [7:0] sfd_corr,
    input wire [3:0] sfd_mismatch_max,
    input wire [11:0] sfd_timeout,
    input wire [31:0] acq_mf_index,
    input wire [39:0] acq_mf_time,
    input wire [47:0] in_i,
    input wire [47:0] in_q,
    input wire [59:0] in_mag,
    input wire acq_coh_start,
    input wire [31:0] acq_coh_origin,
    input wire acq_srch_restart,
    input wire [31:0] acq_srch_origin,
    input wire acq_coh_strong,
    input wire fe_slip_valid,
    input wire fe_slip_late,
    input wire [31:0] fe_slip_index,
    input wire fe_drift_valid,
    input wire [15:0] fe_drift_frac,
    input wire [31:0] fe_drift_index,
    input wire [17:0] tag_scale,
    input wire tag_fold_hit,
    input wire tag_fold_busy,
    input wire tag_before_end,
    input wire met_dec_valid,
    input wire met_dec_plus,
    input wire met_res_valid,
    input wire met_res_par,
    input wire [9:0] met_res_ratio,
    input wire [1:0] met_res_dec,
    input wire [31:0] met_trk_re,
    input wire [31:0] met_trk_im,
    input wire rmw_active,
    input wire rmw_ram_double,
    input wire [1:0] rmw_double_par,
    input wire [1:0] rmw_read_wait,
    input wire [1:0] rmw_par_busy,
    input wire rmw_ram_single,
    input wire rmw_srch_sat,
    input wire [1:0] rmw_pass_sat,
    input wire [9:0] rmw_peak_tap,
    input wire rmw_peak_par,
    input wire port_double,
    input wire port_single
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  miter_M028_core #(.MUTANT(1'b0)) gold (.*);
  miter_M028_core #(.MUTANT(1'b1)) mutant (.*);

  `include "state_equal.svh"

  // Start from a reset
  reg init = 1'b1;
  reg running = 1'b0;
  always @(posedge clk) begin
    init <= 1'b0;
    running <= rst_n;
  end
  always @(*) if (init) assume (!rst_n);

  // Advance the matched filter index by 0 or 3 samples a cycle, as a_index_step in the
  // top-level port checker asserts from reset in every top-level run.
  // The index stands still while the filter fills after reset.
  wire [31:0] index_step = acq_mf_index - gold.in_index;
  always @(*) if (rst_n && running) assume (index_step == 32'd0 || index_step == 32'd3);

  // Name the state of the gold copy
  wire [1:0] mode = gold.g_ctrl.u_ctrl.u_pass.mode;
  wire pass_begun = gold.g_ctrl.u_ctrl.u_pass.pass_begun;
  wire [15:0] pass_count = gold.g_ctrl.u_ctrl.u_pass.pass_count;
  wire [31:0] pass_start = gold.g_ctrl.u_ctrl.u_pass.pass_start;
  wire [31:0] pass_end = gold.g_ctrl.u_ctrl.u_pass.pass_end;
  wire rec_valid = gold.g_ctrl.u_ctrl.u_result.rec_valid;
  wire [15:0] rec_pass = gold.g_ctrl.u_ctrl.u_result.rec_pass;
  wire [15:0] push_pass = gold.g_ctrl.u_ctrl.u_result.sfd_push_pass;
  wire push = gold.g_ctrl.u_ctrl.u_result.sfd_push;
  wire eval_s1 = gold.u_sfd.eval_s1;
  wire eval_s2 = gold.u_sfd.eval_s2;
  wire declare = gold.u_sfd.declare;
  wire [15:0] pass_s1 = gold.u_sfd.pass_s1;
  wire [15:0] pass_s2 = gold.u_sfd.pass_s2;
  wire sfd_busy = push || eval_s1 || eval_s2 || declare;

  // Distance of the index from the first tap of the pass, negative before first_begin
  wire [31:0] lead = gold.in_index - pass_start + 32'd2;
  wire signed [31:0] wrap = $signed(lead ^ 32'h8000_0000);

  // Time registers that may differ
  wire pass_time_differs = gold.g_ctrl.u_ctrl.u_pass.pass_time != mutant.g_ctrl.u_ctrl.u_pass.pass_time;
  wire rec_time_differs = gold.g_ctrl.u_ctrl.u_result.rec_time != mutant.g_ctrl.u_ctrl.u_result.rec_time;
  wire cand_time_differs = gold.g_ctrl.u_ctrl.u_result.cand_time != mutant.g_ctrl.u_ctrl.u_result.cand_time;

  always @(*) begin
    if (!init) begin
      // Every output of the control and of the SFD detector
      assert (gold.tag_clear == mutant.tag_clear);
      assert (gold.tag_fold_run == mutant.tag_fold_run);
      assert (gold.tag_fold_limit == mutant.tag_fold_limit);
      assert (gold.tag_fold_floor == mutant.tag_fold_floor);
      assert (gold.tag_end_index == mutant.tag_end_index);
      assert (gold.tag_scale_load == mutant.tag_scale_load);
      assert (gold.tag_scale_value == mutant.tag_scale_value);
      assert (gold.tag_level_valid == mutant.tag_level_valid);
      assert (gold.tag_level_ratio == mutant.tag_level_ratio);
      assert (gold.met_pass_start == mutant.met_pass_start);
      assert (gold.met_pass_par == mutant.met_pass_par);
      assert (gold.met_peak == mutant.met_peak);
      assert (gold.met_ref_count == mutant.met_ref_count);
      assert (gold.rmw_flush == mutant.rmw_flush);
      assert (gold.rmw_keep == mutant.rmw_keep);
      assert (gold.rmw_keep_par == mutant.rmw_keep_par);
      assert (gold.rmw_scale_even == mutant.rmw_scale_even);
      assert (gold.rmw_scale_odd == mutant.rmw_scale_odd);
      assert (gold.rmw_sat_clear == mutant.rmw_sat_clear);
      assert (gold.ld_s2 == mutant.ld_s2);
      assert (gold.ly_s2 == mutant.ly_s2);
      assert (gold.index_s2 == mutant.index_s2);
      assert (gold.sfd_clear == mutant.sfd_clear);
      assert (gold.sfd_push == mutant.sfd_push);
      assert (gold.sfd_push_ratio == mutant.sfd_push_ratio);
      assert (gold.sfd_push_dec == mutant.sfd_push_dec);
      assert (gold.sfd_push_erased == mutant.sfd_push_erased);
      assert (gold.sfd_push_pass == mutant.sfd_push_pass);
      assert (gold.sfd_push_slow == mutant.sfd_push_slow);
      assert (gold.sfd_push_strong == mutant.sfd_push_strong);
      assert (gold.read_set == mutant.read_set);
      assert (gold.port_set == mutant.port_set);
      assert (gold.dec_missing == mutant.dec_missing);
      assert (gold.pac_sfd == mutant.pac_sfd);
      assert (gold.pac_sfd_index == mutant.pac_sfd_index);
      assert (gold.pac_sfd_time == mutant.pac_sfd_time);
      assert (gold.pac_done == mutant.pac_done);
      assert (gold.pac_error == mutant.pac_error);
      assert (gold.pac_error_code == mutant.pac_error_code);
      assert (gold.pac_peak_tap == mutant.pac_peak_tap);
      assert (gold.pac_symbols == mutant.pac_symbols);
      assert (gold.pac_slip_pending == mutant.pac_slip_pending);
      assert (gold.pac_saturated == mutant.pac_saturated);
      assert (gold.pac_slips == mutant.pac_slips);
      assert (gold.pac_corrected == mutant.pac_corrected);
      assert (gold.pac_reject == mutant.pac_reject);
      assert (gold.pac_freeze == mutant.pac_freeze);
      assert (gold.pac_freeze_index == mutant.pac_freeze_index);
      assert (gold.pac_drift_ref == mutant.pac_drift_ref);
      assert (gold.pac_drift_sum == mutant.pac_drift_sum);
      assert (gold.pac_trk_valid == mutant.pac_trk_valid);
      assert (gold.pac_trk_re == mutant.pac_trk_re);
      assert (gold.pac_trk_im == mutant.pac_trk_im);
      assert (gold.pac_trk_index == mutant.pac_trk_index);
      assert (gold.sfd_declare == mutant.sfd_declare);
      assert (gold.sfd_reject == mutant.sfd_reject);
      assert (gold.sfd_expire == mutant.sfd_expire);
      assert (gold.sfd_negative == mutant.sfd_negative);
      assert (gold.sfd_slow == mutant.sfd_slow);
      assert (gold.sfd_busy == mutant.sfd_busy);

      // The rest of the state is equal, the three time registers only while they hold pass 0,
      // 1 or 2, which the SFD detector never declares
      assert (state_equal);
      if (pass_time_differs) assert (pass_count <= 16'd2);
      if (rec_time_differs) assert (rec_pass <= 16'd2);
      if (cand_time_differs) assert (push_pass <= 16'd2);

      // The pass length is a multiple of 8 and stays while the attempt runs
      if (!running) assert (mode == TRN_MODE_OFF);
      assert (gold.pass_len[2:0] == 3'd0);
      if (mode == TRN_MODE_COHERENT) assert (pass_end - pass_start == {21'd0, gold.pass_len});

      // first_begin comes before the third boundary of a coherent start, because the pass
      // length is 0 or at least 8 and the index moves by at most 3 a cycle. Only an origin
      // about 2^31 samples ahead of the index lets a boundary come first.
      if (mode == TRN_MODE_COHERENT && !pass_begun) begin
        assert (pass_count <= 16'd2);
        if (pass_count != 16'd0) assert (gold.pass_len != 11'd0);
        if (pass_count == 16'd1) assert (wrap <= 32'sd2);
        if (pass_count == 16'd2) assert (wrap < 32'sd0);
      end

      // Passes move through the SFD detector in order within an attempt
      if (mode == TRN_MODE_SEARCH) assert (!rec_valid && !sfd_busy);
      if (rec_valid) assert (pass_count >= rec_pass);
      if (sfd_busy) assert (pass_count >= push_pass);
      if (rec_valid && sfd_busy) assert (rec_pass >= push_pass);
      if (eval_s1) assert (pass_s1 <= push_pass);
      if (eval_s2) assert (pass_s2 <= push_pass);
      if (declare) assert (push_pass >= 16'd7);

      // SFD detector state
      assert (gold.u_sfd.hist_erased == mutant.u_sfd.hist_erased);
      for (int slot = 0; slot < TRN_SFD_MAX; slot++) begin
        assert (gold.u_sfd.hist_ratio[slot] == mutant.u_sfd.hist_ratio[slot]);
        assert (gold.u_sfd.hist_dec[slot] == mutant.u_sfd.hist_dec[slot]);
      end
      assert (gold.u_sfd.pass_s1 == mutant.u_sfd.pass_s1);
      assert (gold.u_sfd.eval_s1 == mutant.u_sfd.eval_s1);
      assert (gold.u_sfd.slow_s1 == mutant.u_sfd.slow_s1);
      assert (gold.u_sfd.strong_s1 == mutant.u_sfd.strong_s1);
      assert (gold.u_sfd.corr_s2 == mutant.u_sfd.corr_s2);
      assert (gold.u_sfd.mismatch_s2 == mutant.u_sfd.mismatch_s2);
      assert (gold.u_sfd.pass_s2 == mutant.u_sfd.pass_s2);
      assert (gold.u_sfd.eval_s2 == mutant.u_sfd.eval_s2);
      assert (gold.u_sfd.slow_s2 == mutant.u_sfd.slow_s2);
      assert (gold.u_sfd.negative_s2 == mutant.u_sfd.negative_s2);
      assert (gold.u_sfd.corr_need == mutant.u_sfd.corr_need);
      assert (gold.u_sfd.slot_plus == mutant.u_sfd.slot_plus);
      assert (gold.u_sfd.slot_minus == mutant.u_sfd.slot_minus);
      assert (gold.u_sfd.slot_zero == mutant.u_sfd.slot_zero);
      assert (gold.u_sfd.nonzero == mutant.u_sfd.nonzero);
      assert (gold.u_sfd.negative_slot == mutant.u_sfd.negative_slot);
      assert (gold.u_sfd.eval_s3 == mutant.u_sfd.eval_s3);
      assert (gold.pass_len == mutant.pass_len);
      assert (gold.in_index == mutant.in_index);
      assert (gold.in_time == mutant.in_time);
    end
  end

endmodule

// Accumulator held-set formal wrapper

module trn_pac_hold_formal (
    clk,
    rst_n,
    seq_start,
    seq_arm_index,
    seq_stop,
    seq_cir_hold,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_frame_sfd16,
    cfg_sfd_pattern,
    cfg_acq_leak_shift,
    cfg_sfd_timeout,
    cfg_sfd_mismatch_max,
    cfg_sfd_plus,
    cfg_sfd_corr,
    cfg_sfd_false,
    acq_mf_i,
    acq_mf_q,
    acq_mag,
    acq_mf_index,
    acq_mf_time,
    acq_coh_start,
    acq_coh_origin,
    acq_srch_restart,
    acq_srch_origin,
    acq_coh_strong,
    fe_tag_valid,
    fe_tag_index,
    fe_tag_ratio,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    fe_drift_valid,
    fe_drift_frac,
    fe_drift_index,
    fpt_rd_req,
    fpt_rd_tap,
    pld_rd_req,
    pld_rd_tap,
    seq_win_req,
    seq_win_tap
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_start;
  input logic [TRN_INDEX_W-1:0] seq_arm_index;
  input logic seq_stop;
  input logic seq_cir_hold;
  input logic [TRN_L_W-1:0] cfg_frame_l;
  input logic cfg_frame_s16;
  input logic cfg_frame_sfd16;
  input logic [2*TRN_SFD_MAX-1:0] cfg_sfd_pattern;
  input logic [2:0] cfg_acq_leak_shift;
  input logic [11:0] cfg_sfd_timeout;
  input logic [3:0] cfg_sfd_mismatch_max;
  input logic [7:0] cfg_sfd_plus;
  input logic [7:0] cfg_sfd_corr;
  input logic [7:0] cfg_sfd_false;
  input logic [TRN_MF_W*TRN_LANES-1:0] acq_mf_i;
  input logic [TRN_MF_W*TRN_LANES-1:0] acq_mf_q;
  input logic [TRN_MAG_W*TRN_LANES-1:0] acq_mag;
  input logic [TRN_INDEX_W-1:0] acq_mf_index;
  input logic [TRN_TIME_W-1:0] acq_mf_time;
  input logic acq_coh_start;
  input logic [TRN_INDEX_W-1:0] acq_coh_origin;
  input logic acq_srch_restart;
  input logic [TRN_INDEX_W-1:0] acq_srch_origin;
  input logic acq_coh_strong;
  input logic fe_tag_valid;
  input logic [TRN_INDEX_W-1:0] fe_tag_index;
  input logic [TRN_RATIO_W-1:0] fe_tag_ratio;
  input logic fe_slip_valid;
  input logic fe_slip_late;
  input logic [TRN_INDEX_W-1:0] fe_slip_index;
  input logic fe_drift_valid;
  input logic [TRN_PAC_DRIFT_W-1:0] fe_drift_frac;
  input logic [TRN_INDEX_W-1:0] fe_drift_index;
  input logic fpt_rd_req;
  input logic [TRN_POS_W-1:0] fpt_rd_tap;
  input logic pld_rd_req;
  input logic [TRN_POS_W-1:0] pld_rd_tap;
  input logic seq_win_req;
  input logic [TRN_POS_W-1:0] seq_win_tap;

  logic [TRN_LANES-1:0] pac_srch_valid;
  logic [TRN_ESUM_W*TRN_LANES-1:0] pac_srch_sum;
  logic [TRN_POS_W*TRN_LANES-1:0] pac_srch_pos;
  logic [TRN_INDEX_W-1:0] pac_srch_index;
  logic pac_sfd;
  logic [TRN_INDEX_W-1:0] pac_sfd_index;
  logic [TRN_TIME_W-1:0] pac_sfd_time;
  logic pac_done;
  logic pac_error;
  logic [TRN_CODE_W-1:0] pac_error_code;
  logic [TRN_POS_W-1:0] pac_peak_tap;
  logic [TRN_PAC_N_W-1:0] pac_symbols;
  logic [1:0] pac_slip_pending;
  logic pac_saturated;
  logic [TRN_PAC_SLIPS_W-1:0] pac_slips;
  logic pac_corrected;
  logic pac_reject;
  logic pac_freeze;
  logic [TRN_INDEX_W-1:0] pac_freeze_index;
  logic [TRN_PAC_DRIFT_W-1:0] pac_drift_ref;
  logic [TRN_PAC_DRIFT_SUM_W-1:0] pac_drift_sum;
  logic pac_trk_valid;
  logic [TRN_INDEX_W-1:0] pac_trk_re;
  logic [TRN_INDEX_W-1:0] pac_trk_im;
  logic [TRN_INDEX_W-1:0] pac_trk_index;
  logic pac_rd_valid;
  logic [TRN_CIR_DATA_W*TRN_FPT_TAPS-1:0] pac_rd_data;
  logic pac_rd_error;
  logic pac_pld_rd_valid;
  logic pac_win_valid;
  logic [TRN_CIR_DATA_W-1:0] pac_win_data;
  logic pac_win_error;

  trn_pac u_pac (
      .clk(clk),
      .rst_n(rst_n),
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

`ifdef TRN_COVER
  localparam int StopGap = 2;
`else
  localparam int StopGap = 18;
`endif
  localparam int W = TRN_PAC_LD_W;
  localparam logic [2:0] PostIdle = 3'd4;

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Drive attempts as the sequencer does
  logic attempt;
  logic done_seen;
  int unsigned stop_age;
  logic hold_q;
  logic [TRN_L_W-1:0] frame_l_q;
  logic frame_s16_q;
  logic [TRN_INDEX_W-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt <= 1'b0;
      done_seen <= 1'b0;
      stop_age <= StopGap;
      hold_q <= 1'b0;
    end else begin
      if (seq_start) begin
        attempt <= 1'b1;
      end else if (seq_stop) begin
        attempt <= 1'b0;
      end
      if (seq_start) begin
        done_seen <= 1'b0;
      end else if (pac_done) begin
        done_seen <= 1'b1;
      end
      if (seq_stop) begin
        stop_age <= 0;
      end else if (stop_age < StopGap) begin
        stop_age <= stop_age + 1;
      end
      hold_q <= seq_cir_hold;
    end
  end

  always_ff @(posedge clk) begin
    frame_l_q <= cfg_frame_l;
    frame_s16_q <= cfg_frame_s16;
    index_q <= acq_mf_index;
  end

  always_comb begin
    if (rst_n && !init_cycle) begin
      if (seq_start) assume (!attempt && !seq_stop && stop_age >= StopGap);
      if (seq_stop) assume (attempt);
      if (!seq_start) assume (cfg_frame_l == frame_l_q && cfg_frame_s16 == frame_s16_q);
      assume (acq_mf_index == index_q + 32'd3);
`ifdef TRN_COVER
      if (seq_cir_hold && !hold_q) assume (seq_stop);
`else
      if (seq_cir_hold && !hold_q) assume (seq_stop && done_seen);
`endif
    end
    assume (cfg_frame_l >= 7'd16);
    assume (!(cfg_frame_s16 && cfg_frame_l > 7'd32));
  end

  // Name the pass state
  logic read_set;
  logic [TRN_MODE_W-1:0] mode;
  logic [2:0] post;
  logic rec_valid;
  logic [2:0] issue_write;
  logic [2:0] issue_write_held;

  assign read_set = u_pac.read_set;
  assign mode = u_pac.u_ctrl.u_pass.mode;
  assign post = u_pac.u_ctrl.u_post.post;
  assign rec_valid = u_pac.u_ctrl.u_result.rec_valid;

  always_comb begin
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      issue_write[lane] = u_pac.u_ctrl.u_issue.ld_s1[W*lane+TRN_PAC_LD_V] &&
          u_pac.u_ctrl.u_issue.ld_s1[W*lane+TRN_PAC_LD_WR];
      issue_write_held[lane] = issue_write[lane] &&
          u_pac.u_ctrl.u_issue.ld_s1[W*lane+TRN_PAC_LD_WSET] == read_set;
    end
  end

  // While the CIR is held, the unit searches in the other set and keeps the committed one
  logic read_set_q;
  logic held_q;

  always_ff @(posedge clk) begin
    read_set_q <= read_set;
    held_q <= seq_cir_hold && rst_n;
  end

  always_comb begin
    if (rst_n && !init_cycle && seq_cir_hold) begin
      a_hold_issue : assert (issue_write_held == '0);
      a_hold_set : assert (!held_q || read_set == read_set_q);
      a_hold_search : assert (mode == TRN_MODE_OFF || mode == TRN_MODE_SEARCH);
      a_hold_quiet : assert (post == PostIdle && !rec_valid);
    end
  end

  // Hold the pass, result and finishing state in step, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_held_attempt : assert (attempt == u_pac.u_ctrl.u_pass.attempt);
      a_held_off : assert (attempt || mode == TRN_MODE_OFF);
      a_held_post_frozen :
      assert (post == PostIdle || mode == TRN_MODE_FROZEN || mode == TRN_MODE_OFF);
      a_held_post_record : assert (post == PostIdle || post == 3'd0 || !rec_valid);
      a_held_record_test :
      assert (!(rec_valid && u_pac.u_ctrl.u_result.rec_test) || mode == TRN_MODE_FROZEN ||
              (mode == TRN_MODE_COHERENT && !u_pac.u_ctrl.u_result.rec_last));
      a_held_record_off : assert (mode != TRN_MODE_OFF || !rec_valid);
      a_held_record_search : assert (mode != TRN_MODE_SEARCH || !rec_valid);
      a_held_post_running :
      assert (!(mode == TRN_MODE_SEARCH || mode == TRN_MODE_COHERENT) || post == PostIdle);
      a_held_done : assert (!(attempt && done_seen) || (mode == TRN_MODE_OFF && post == PostIdle));
    end
  end

  // Reach a search of a later attempt that issues lanes while the CIR is held
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_held_search :
      cover (seq_cir_hold && held_q && attempt && !seq_stop && mode == TRN_MODE_SEARCH &&
                             issue_write != '0);
      c_held_restart :
      cover (seq_cir_hold && held_q && attempt && mode == TRN_MODE_SEARCH &&
             u_pac.u_ctrl.u_pass.u_restart.srch_restart && u_pac.u_ctrl.u_pass.srch_step);
    end
  end

endmodule

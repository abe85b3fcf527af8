// Sequence unit

module trn_sts (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_s16,
    cfg_frame_sts_blocks,
    cfg_sts_key,
    cfg_sts_counter,
    cfg_sts_fresh,
    cfg_sts_trk_en,
    fe_i,
    fe_q,
    fe_index,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    fe_drift_valid,
    fe_drift_frac,
    fe_drift_index,
    pac_sfd,
    pac_sfd_index,
    pac_peak_tap,
    pac_slip_pending,
    fpt_sts_rd_req,
    fpt_sts_rd_row,
    seq_sts_win_req,
    seq_sts_win_tap,
    sts_trk_valid,
    sts_trk_re,
    sts_trk_im,
    sts_trk_index,
    sts_mid_valid,
    sts_mid_index,
    sts_key_used,
    sts_done,
    sts_saturated,
    sts_stale,
    sts_rd_valid,
    sts_rd_data,
    sts_win_valid,
    sts_win_data,
    sts_origin,
    sts_drift_ref,
    sts_drift_sum,
    sts_drift_count
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer SIGNS_W = TRN_LANES * TRN_STS_COLS;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire cfg_frame_s16;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_frame_sts_blocks;
  input wire [TRN_AES_W-1:0] cfg_sts_key;
  input wire [TRN_AES_W-1:0] cfg_sts_counter;
  input wire cfg_sts_fresh;
  input wire cfg_sts_trk_en;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire fe_drift_valid;
  input wire [TRN_STS_DRIFT_W-1:0] fe_drift_frac;
  input wire [TRN_INDEX_W-1:0] fe_drift_index;
  input wire pac_sfd;
  input wire [TRN_INDEX_W-1:0] pac_sfd_index;
  input wire [TRN_POS_W-1:0] pac_peak_tap;
  input wire [1:0] pac_slip_pending;
  input wire fpt_sts_rd_req;
  input wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  input wire seq_sts_win_req;
  input wire [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  output wire sts_trk_valid;
  output wire [TRN_STS_TRK_W-1:0] sts_trk_re;
  output wire [TRN_STS_TRK_W-1:0] sts_trk_im;
  output wire [TRN_INDEX_W-1:0] sts_trk_index;
  output wire sts_mid_valid;
  output wire [TRN_INDEX_W-1:0] sts_mid_index;
  output wire sts_key_used;
  output reg sts_done;
  output wire sts_saturated;
  output wire sts_stale;
  output wire sts_rd_valid;
  output wire [TRN_STS_ROW_W-1:0] sts_rd_data;
  output wire sts_win_valid;
  output wire [TRN_STS_TAP_W-1:0] sts_win_data;
  output wire [TRN_STS_ORIGIN_W-1:0] sts_origin;
  output wire [TRN_STS_DRIFT_W-1:0] sts_drift_ref;
  output wire [TRN_STS_DSUM_W-1:0] sts_drift_sum;
  output wire [TRN_STS_DCOUNT_W-1:0] sts_drift_count;

  wire [TRN_STS_STATE_W-1:0] ctl_state;
  wire ctl_clear;
  wire ctl_kill;
  wire ctl_busy;
  wire [TRN_STS_BLOCK_W-1:0] ctl_blocks;
  wire ctl_trk_en;
  wire pos_run;
  wire [TRN_LANES-1:0] pos_keep;
  wire [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  wire [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  wire [TRN_INDEX_W-1:0] pos_index;
  wire [TRN_STS_POS_W-1:0] pos_lane0;
  wire [TRN_STS_POS_W-1:0] pos_lane1;
  wire [TRN_STS_POS_W-1:0] pos_lane2;
  wire [TRN_STS_PULSE_W-1:0] pol_pulses;
  wire [TRN_STS_PULSE_W-1:0] pol_next;
  wire pol_ready;
  wire [TRN_STS_SHIFT_DEPTH-1:0] pol_valid;
  wire [TRN_STS_SHIFT_DEPTH-1:0] pol_sign;
  wire pol_shift;
  wire [TRN_LANES-1:0] sign_act;
  wire [TRN_LANES*TRN_STS_ROW_AW-1:0] sign_rows;
  wire [SIGNS_W-1:0] sign_valid;
  wire [SIGNS_W-1:0] sign_positive;
  wire [TRN_LANES*TRN_SMP_W-1:0] sign_i;
  wire [TRN_LANES*TRN_SMP_W-1:0] sign_q;
  wire [TRN_LANES-1:0] sign_centre;
  wire sign_block_end;
  wire [TRN_STS_BLOCK_W-1:0] sign_block_number;
  wire [TRN_INDEX_W-1:0] sign_block_index;
  wire sign_mid;
  wire [TRN_INDEX_W-1:0] sign_mid_index;
  wire sign_end;
  wire sign_zero;
  wire [TRN_INDEX_W-1:0] sign_zero_base;
  wire [TRN_INDEX_W-1:0] ctl_sfd_index;
  wire [TRN_STS_POS_W-1:0] ctl_reference;
  wire unused_ready;

  assign ctl_busy = (ctl_state == TRN_STS_LOAD) || (ctl_state == TRN_STS_ARM) ||
      (ctl_state == TRN_STS_RUN);
  assign pol_pulses = {ctl_blocks, {TRN_STS_BIT_W{1'b0}}};

  // Buffer readiness is checked by the bound checker only
  assign unused_ready = pol_ready;

  // Attempt control and positions
  trn_sts_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_sts_fresh(cfg_sts_fresh),
      .cfg_sts_trk_en(cfg_sts_trk_en),
      .pac_sfd(pac_sfd),
      .pac_sfd_index(pac_sfd_index),
      .pac_peak_tap(pac_peak_tap),
      .pac_slip_pending(pac_slip_pending),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .win_end(sign_end),
      .ctl_state(ctl_state),
      .ctl_clear(ctl_clear),
      .ctl_kill(ctl_kill),
      .ctl_blocks(ctl_blocks),
      .ctl_trk_en(ctl_trk_en),
      .pos_run(pos_run),
      .pos_keep(pos_keep),
      .pos_i(pos_i),
      .pos_q(pos_q),
      .pos_index(pos_index),
      .pos_lane0(pos_lane0),
      .pos_lane1(pos_lane1),
      .pos_lane2(pos_lane2),
      .sts_key_used(sts_key_used),
      .sts_stale(sts_stale),
      .ctl_sfd_index(ctl_sfd_index),
      .ctl_reference(ctl_reference)
  );

  // Polarities
  trn_sts_pol u_pol (
      .clk(clk),
      .rst_n(rst_n),
      .pol_start(seq_start),
      .pol_stop(seq_stop),
      .pol_clear(ctl_clear),
      .pol_shift(pol_shift),
      .cfg_key(cfg_sts_key),
      .cfg_counter(cfg_sts_counter),
      .cfg_blocks(ctl_blocks),
      .pol_pulses(pol_pulses),
      .pol_next(pol_next),
      .pol_ready(pol_ready),
      .pol_valid(pol_valid),
      .pol_sign(pol_sign)
  );

  // Rows, signs and marks
  trn_sts_sign u_sign (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_clear(ctl_clear),
      .ctl_kill(ctl_kill),
      .ctl_blocks(ctl_blocks),
      .pos_run(pos_run),
      .pos_keep(pos_keep),
      .pos_i(pos_i),
      .pos_q(pos_q),
      .pos_index(pos_index),
      .pos_lane0(pos_lane0),
      .pos_lane1(pos_lane1),
      .pos_lane2(pos_lane2),
      .pol_next(pol_next),
      .pol_valid(pol_valid),
      .pol_sign(pol_sign),
      .pol_shift(pol_shift),
      .sign_act(sign_act),
      .sign_rows(sign_rows),
      .sign_valid(sign_valid),
      .sign_positive(sign_positive),
      .sign_i(sign_i),
      .sign_q(sign_q),
      .sign_centre(sign_centre),
      .sign_block_end(sign_block_end),
      .sign_block_number(sign_block_number),
      .sign_block_index(sign_block_index),
      .sign_mid(sign_mid),
      .sign_mid_index(sign_mid_index),
      .sign_end(sign_end),
      .sign_zero(sign_zero),
      .sign_zero_base(sign_zero_base)
  );

  // Window taps and read ports
  trn_sts_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_clear(ctl_clear),
      .ctl_kill(ctl_kill),
      .ctl_busy(ctl_busy),
      .sign_act(sign_act),
      .sign_rows(sign_rows),
      .sign_valid(sign_valid),
      .sign_positive(sign_positive),
      .sign_i(sign_i),
      .sign_q(sign_q),
      .fpt_sts_rd_req(fpt_sts_rd_req),
      .fpt_sts_rd_row(fpt_sts_rd_row),
      .seq_sts_win_req(seq_sts_win_req),
      .seq_sts_win_tap(seq_sts_win_tap),
      .sts_rd_valid(sts_rd_valid),
      .sts_rd_data(sts_rd_data),
      .sts_win_valid(sts_win_valid),
      .sts_win_data(sts_win_data),
      .sts_saturated(sts_saturated)
  );

  // Tracking error and middle pulse
  trn_sts_trk u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_clear(ctl_clear),
      .ctl_kill(ctl_kill),
      .ctl_trk_en(ctl_trk_en),
      .ctl_blocks(ctl_blocks),
      .sign_act(sign_act),
      .sign_centre(sign_centre),
      .sign_valid(sign_valid),
      .sign_positive(sign_positive),
      .sign_i(sign_i),
      .sign_q(sign_q),
      .sign_block_end(sign_block_end),
      .sign_block_number(sign_block_number),
      .sign_block_index(sign_block_index),
      .sign_mid(sign_mid),
      .sign_mid_index(sign_mid_index),
      .sign_zero(sign_zero),
      .sign_zero_base(sign_zero_base),
      .ctl_sfd_index(ctl_sfd_index),
      .sts_trk_valid(sts_trk_valid),
      .sts_trk_re(sts_trk_re),
      .sts_trk_im(sts_trk_im),
      .sts_trk_index(sts_trk_index),
      .sts_mid_valid(sts_mid_valid),
      .sts_mid_index(sts_mid_index),
      .sts_origin(sts_origin)
  );

  // Drift fractions on the pulse paths
  trn_sts_drift u_drift (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_state(ctl_state),
      .ctl_clear(ctl_clear),
      .ctl_kill(ctl_kill),
      .ctl_blocks(ctl_blocks),
      .ctl_reference(ctl_reference),
      .fe_drift_valid(fe_drift_valid),
      .fe_drift_frac(fe_drift_frac),
      .fe_drift_index(fe_drift_index),
      .sts_drift_ref(sts_drift_ref),
      .sts_drift_sum(sts_drift_sum),
      .sts_drift_count(sts_drift_count)
  );

  // Raise done once the last sample is in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_done <= 1'b0;
    end else begin
      sts_done <= sign_end && !ctl_kill && (ctl_state == TRN_STS_RUN);
    end
  end

endmodule

// Preamble accumulator and SFD detector

module trn_pac (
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
    seq_win_tap,
    pac_srch_valid,
    pac_srch_sum,
    pac_srch_pos,
    pac_srch_index,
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
    pac_trk_index,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error,
    pac_pld_rd_valid,
    pac_win_valid,
    pac_win_data,
    pac_win_error
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire [TRN_INDEX_W-1:0] seq_arm_index;
  input wire seq_stop;
  input wire seq_cir_hold;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  input wire cfg_frame_sfd16;
  input wire [2*TRN_SFD_MAX-1:0] cfg_sfd_pattern;
  input wire [2:0] cfg_acq_leak_shift;
  input wire [11:0] cfg_sfd_timeout;
  input wire [3:0] cfg_sfd_mismatch_max;
  input wire [7:0] cfg_sfd_plus;
  input wire [7:0] cfg_sfd_corr;
  input wire [7:0] cfg_sfd_false;
  input wire [TRN_MF_W*TRN_LANES-1:0] acq_mf_i;
  input wire [TRN_MF_W*TRN_LANES-1:0] acq_mf_q;
  input wire [TRN_MAG_W*TRN_LANES-1:0] acq_mag;
  input wire [TRN_INDEX_W-1:0] acq_mf_index;
  input wire [TRN_TIME_W-1:0] acq_mf_time;
  input wire acq_coh_start;
  input wire [TRN_INDEX_W-1:0] acq_coh_origin;
  input wire acq_srch_restart;
  input wire [TRN_INDEX_W-1:0] acq_srch_origin;
  input wire acq_coh_strong;
  input wire fe_tag_valid;
  input wire [TRN_INDEX_W-1:0] fe_tag_index;
  input wire [TRN_RATIO_W-1:0] fe_tag_ratio;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire fe_drift_valid;
  input wire [TRN_PAC_DRIFT_W-1:0] fe_drift_frac;
  input wire [TRN_INDEX_W-1:0] fe_drift_index;
  input wire fpt_rd_req;
  input wire [TRN_POS_W-1:0] fpt_rd_tap;
  input wire pld_rd_req;
  input wire [TRN_POS_W-1:0] pld_rd_tap;
  input wire seq_win_req;
  input wire [TRN_POS_W-1:0] seq_win_tap;
  output wire [TRN_LANES-1:0] pac_srch_valid;
  output wire [TRN_ESUM_W*TRN_LANES-1:0] pac_srch_sum;
  output wire [TRN_POS_W*TRN_LANES-1:0] pac_srch_pos;
  output wire [TRN_INDEX_W-1:0] pac_srch_index;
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
  output wire pac_rd_valid;
  output wire [TRN_CIR_DATA_W*TRN_FPT_TAPS-1:0] pac_rd_data;
  output wire pac_rd_error;
  output wire pac_pld_rd_valid;
  output wire pac_win_valid;
  output wire [TRN_CIR_DATA_W-1:0] pac_win_data;
  output wire pac_win_error;

  // Configuration of the attempt
  reg [TRN_PAC_LEN_W-1:0] pass_len;
  reg [2:0] leak_shift;
  reg sfd16;
  reg [2*TRN_SFD_MAX-1:0] sfd_pattern;
  reg [11:0] sfd_timeout;
  reg [3:0] sfd_mismatch_max;
  reg [7:0] sfd_plus;
  reg [7:0] sfd_corr;
  reg [7:0] sfd_false;

  // Matched filter outputs, stage 1
  reg [TRN_MF_W*TRN_LANES-1:0] in_i;
  reg [TRN_MF_W*TRN_LANES-1:0] in_q;
  reg [TRN_MAG_W*TRN_LANES-1:0] in_mag;
  reg [TRN_INDEX_W-1:0] in_index;
  reg [TRN_TIME_W-1:0] in_time;

  // Tag queue
  wire tag_clear;
  wire tag_fold_run;
  wire [TRN_INDEX_W-1:0] tag_fold_limit;
  wire [TRN_INDEX_W-1:0] tag_fold_floor;
  wire [TRN_INDEX_W-1:0] tag_end_index;
  wire tag_scale_load;
  wire [TRN_PAC_SCALE_W-1:0] tag_scale_value;
  wire tag_level_valid;
  wire [TRN_RATIO_W-1:0] tag_level_ratio;
  wire [TRN_PAC_SCALE_W-1:0] tag_scale;
  wire tag_fold_hit;
  wire tag_fold_busy;
  wire tag_before_end;

  // Metric
  wire met_pass_start;
  wire met_pass_par;
  wire [TRN_POS_W-1:0] met_peak;
  wire [TRN_PAC_N_W-1:0] met_ref_count;
  wire met_dec_valid;
  wire met_dec_plus;
  wire met_res_valid;
  wire met_res_par;
  wire [TRN_PAC_R_W-1:0] met_res_ratio;
  wire [1:0] met_res_dec;
  wire [TRN_INDEX_W-1:0] met_trk_re;
  wire [TRN_INDEX_W-1:0] met_trk_im;

  // Pipeline
  wire rmw_flush;
  wire rmw_keep;
  wire rmw_keep_par;
  wire [TRN_PAC_SCALE_W-1:0] rmw_scale_even;
  wire [TRN_PAC_SCALE_W-1:0] rmw_scale_odd;
  wire [1:0] rmw_sat_clear;
  wire [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  wire [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  wire [TRN_INDEX_W-1:0] index_s2;
  wire rmw_active;
  wire rmw_ram_double;
  wire [1:0] rmw_double_par;
  wire [1:0] rmw_read_wait;
  wire [1:0] rmw_par_busy;
  wire rmw_ram_single;
  wire rmw_srch_sat;
  wire [1:0] rmw_pass_sat;
  wire [TRN_POS_W-1:0] rmw_peak_tap;
  wire rmw_peak_par;
  wire [TRN_LANES-1:0] cap_valid;
  wire [TRN_POS_W*TRN_LANES-1:0] cap_tap;
  wire [TRN_LANES-1:0] cap_par;
  wire [TRN_CIR_DATA_W*TRN_LANES-1:0] cap_cs;
  wire [2*TRN_MF_W*TRN_LANES-1:0] cap_y;

  // RAM
  wire [TRN_LANES-1:0] lane_rd;
  wire [3*TRN_LANES-1:0] lane_rd_bank;
  wire [TRN_BANK_AW*TRN_LANES-1:0] lane_rd_addr;
  wire [TRN_LANES-1:0] lane_wr;
  wire [3*TRN_LANES-1:0] lane_wr_bank;
  wire [TRN_BANK_AW*TRN_LANES-1:0] lane_wr_addr;
  wire [TRN_RAM_W*TRN_LANES-1:0] lane_wr_data;
  wire [TRN_BANKS-1:0] port_rd;
  wire [TRN_BANK_AW-1:0] port_addr;
  wire [TRN_BANKS-1:0] bank_busy;
  wire [TRN_CIR_DATA_W*TRN_BANKS-1:0] bank_data;
  wire [TRN_BANKS-1:0] bank_single;
  wire [TRN_BANKS-1:0] bank_double;
  wire port_single;
  wire port_set;
  wire [TRN_BANKS-1:0] bank_valid;

  // Only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire dec_missing;
  wire read_set;
  wire sfd_negative;
  wire sfd_slow;
  /* verilator lint_on UNUSEDSIGNAL */

  // SFD detector
  wire sfd_clear;
  wire sfd_push;
  wire [TRN_PAC_R_W-1:0] sfd_push_ratio;
  wire [1:0] sfd_push_dec;
  wire sfd_push_erased;
  wire [TRN_PAC_PASS_W-1:0] sfd_push_pass;
  wire sfd_push_slow;
  wire sfd_push_strong;
  wire sfd_declare;
  wire sfd_reject;
  wire sfd_expire;
  wire sfd_busy;

  // Pass length of a starting attempt
  wire [TRN_PAC_LEN_W-1:0] start_len;
  assign start_len = cfg_frame_s16 ? {cfg_frame_l[5:0], 5'd0} : {1'b0, cfg_frame_l, 3'd0};

  // Latch the configuration at the start of an attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_len <= 11'd1024;
      leak_shift <= 3'd1;
      sfd16 <= 1'b0;
      sfd_pattern <= {(2 * TRN_SFD_MAX) {1'b0}};
      sfd_timeout <= 12'd0;
      sfd_mismatch_max <= 4'd0;
      sfd_plus <= 8'd0;
      sfd_corr <= 8'd0;
      sfd_false <= 8'd0;
    end else if (seq_start) begin
      pass_len <= start_len;
      leak_shift <= (cfg_acq_leak_shift == 3'd0) ? 3'd1 : cfg_acq_leak_shift;
      sfd16 <= cfg_frame_sfd16;
      sfd_pattern <= cfg_sfd_pattern;
      sfd_timeout <= cfg_sfd_timeout;
      sfd_mismatch_max <= cfg_sfd_mismatch_max;
      sfd_plus <= cfg_sfd_plus;
      sfd_corr <= cfg_sfd_corr;
      sfd_false <= cfg_sfd_false;
    end
  end

  // Register the matched filter outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index <= {TRN_INDEX_W{1'b0}};
      in_time  <= {TRN_TIME_W{1'b0}};
    end else begin
      in_index <= acq_mf_index;
      in_time  <= acq_mf_time;
    end
  end

  always @(posedge clk) begin
    in_i   <= acq_mf_i;
    in_q   <= acq_mf_q;
    in_mag <= acq_mag;
  end

  trn_pac_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_start       (seq_start),
      .seq_stop        (seq_stop),
      .seq_arm_index   (seq_arm_index),
      .seq_cir_hold    (seq_cir_hold),
      .pass_len        (pass_len),
      .start_len       (start_len),
      .plus_thr        (sfd_plus),
      .false_thr       (sfd_false),
      .sfd16           (sfd16),
      .in_index        (in_index),
      .in_time         (in_time),
      .in_i            (in_i),
      .in_q            (in_q),
      .in_mag          (in_mag),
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
      .tag_fold_busy   (tag_fold_busy),
      .tag_before_end  (tag_before_end),
      .tag_clear       (tag_clear),
      .tag_fold_run    (tag_fold_run),
      .tag_fold_limit  (tag_fold_limit),
      .tag_fold_floor  (tag_fold_floor),
      .tag_end_index   (tag_end_index),
      .tag_scale_load  (tag_scale_load),
      .tag_scale_value (tag_scale_value),
      .tag_level_valid (tag_level_valid),
      .tag_level_ratio (tag_level_ratio),
      .met_dec_valid   (met_dec_valid),
      .met_dec_plus    (met_dec_plus),
      .met_res_valid   (met_res_valid),
      .met_res_par     (met_res_par),
      .met_res_ratio   (met_res_ratio),
      .met_res_dec     (met_res_dec),
      .met_trk_re      (met_trk_re),
      .met_trk_im      (met_trk_im),
      .met_pass_start  (met_pass_start),
      .met_pass_par    (met_pass_par),
      .met_peak        (met_peak),
      .met_ref_count   (met_ref_count),
      .rmw_active      (rmw_active),
      .rmw_ram_double  (rmw_ram_double),
      .rmw_double_par  (rmw_double_par),
      .rmw_read_wait   (rmw_read_wait),
      .rmw_par_busy    (rmw_par_busy),
      .rmw_ram_single  (rmw_ram_single),
      .rmw_srch_sat    (rmw_srch_sat),
      .rmw_pass_sat    (rmw_pass_sat),
      .rmw_peak_tap    (rmw_peak_tap),
      .rmw_peak_par    (rmw_peak_par),
      .rmw_flush       (rmw_flush),
      .rmw_keep        (rmw_keep),
      .rmw_keep_par    (rmw_keep_par),
      .rmw_scale_even  (rmw_scale_even),
      .rmw_scale_odd   (rmw_scale_odd),
      .rmw_sat_clear   (rmw_sat_clear),
      .ld_s2           (ld_s2),
      .ly_s2           (ly_s2),
      .index_s2        (index_s2),
      .sfd_declare     (sfd_declare),
      .sfd_reject      (sfd_reject),
      .sfd_expire      (sfd_expire),
      .sfd_busy        (sfd_busy),
      .sfd_clear       (sfd_clear),
      .sfd_push        (sfd_push),
      .sfd_push_ratio  (sfd_push_ratio),
      .sfd_push_dec    (sfd_push_dec),
      .sfd_push_erased (sfd_push_erased),
      .sfd_push_pass   (sfd_push_pass),
      .sfd_push_slow   (sfd_push_slow),
      .sfd_push_strong (sfd_push_strong),
      .port_double     (pac_rd_error),
      .port_single     (port_single),
      .read_set        (read_set),
      .port_set        (port_set),
      .dec_missing     (dec_missing),
      .pac_sfd         (pac_sfd),
      .pac_sfd_index   (pac_sfd_index),
      .pac_sfd_time    (pac_sfd_time),
      .pac_done        (pac_done),
      .pac_error       (pac_error),
      .pac_error_code  (pac_error_code),
      .pac_peak_tap    (pac_peak_tap),
      .pac_symbols     (pac_symbols),
      .pac_slip_pending(pac_slip_pending),
      .pac_saturated   (pac_saturated),
      .pac_slips       (pac_slips),
      .pac_corrected   (pac_corrected),
      .pac_reject      (pac_reject),
      .pac_freeze      (pac_freeze),
      .pac_freeze_index(pac_freeze_index),
      .pac_drift_ref   (pac_drift_ref),
      .pac_drift_sum   (pac_drift_sum),
      .pac_trk_valid   (pac_trk_valid),
      .pac_trk_re      (pac_trk_re),
      .pac_trk_im      (pac_trk_im),
      .pac_trk_index   (pac_trk_index)
  );

  trn_pac_tagq u_tagq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (tag_clear),
      .push           (fe_tag_valid),
      .push_index     (fe_tag_index),
      .push_ratio     (fe_tag_ratio),
      .fold_run       (tag_fold_run),
      .fold_limit     (tag_fold_limit),
      .fold_floor     (tag_fold_floor),
      .end_index      (tag_end_index),
      .scale_load     (tag_scale_load),
      .scale_value    (tag_scale_value),
      .level_valid    (tag_level_valid),
      .level_ratio    (tag_level_ratio),
      .scale          (tag_scale),
      .fold_hit       (tag_fold_hit),
      .fold_busy      (tag_fold_busy),
      .head_before_end(tag_before_end)
  );

  trn_pac_rmw u_rmw (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (rmw_flush),
      .keep          (rmw_keep),
      .keep_par      (rmw_keep_par),
      .pass_len      (pass_len),
      .leak_shift    (leak_shift),
      .scale_even    (rmw_scale_even),
      .scale_odd     (rmw_scale_odd),
      .sat_clear     (rmw_sat_clear),
      .ld_s2         (ld_s2),
      .ly_s2         (ly_s2),
      .bank_data     (bank_data),
      .bank_single   (bank_single),
      .bank_double   (bank_double),
      .lane_rd       (lane_rd),
      .lane_rd_bank  (lane_rd_bank),
      .lane_rd_addr  (lane_rd_addr),
      .lane_wr       (lane_wr),
      .lane_wr_bank  (lane_wr_bank),
      .lane_wr_addr  (lane_wr_addr),
      .lane_wr_data  (lane_wr_data),
      .active        (rmw_active),
      .ram_double    (rmw_ram_double),
      .double_par    (rmw_double_par),
      .read_wait     (rmw_read_wait),
      .par_busy      (rmw_par_busy),
      .ram_single    (rmw_ram_single),
      .srch_sat      (rmw_srch_sat),
      .pass_sat      (rmw_pass_sat),
      .cap_valid     (cap_valid),
      .cap_tap       (cap_tap),
      .cap_par       (cap_par),
      .cap_cs        (cap_cs),
      .cap_y         (cap_y),
      .peak_tap      (rmw_peak_tap),
      .peak_par      (rmw_peak_par),
      .pac_srch_valid(pac_srch_valid),
      .pac_srch_sum  (pac_srch_sum),
      .pac_srch_pos  (pac_srch_pos),
      .pac_srch_index(pac_srch_index),
      .srch_index_s2 (index_s2)
  );

  trn_pac_ram u_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_rd     (lane_rd),
      .lane_rd_bank(lane_rd_bank),
      .lane_rd_addr(lane_rd_addr),
      .lane_wr     (lane_wr),
      .lane_wr_bank(lane_wr_bank),
      .lane_wr_addr(lane_wr_addr),
      .lane_wr_data(lane_wr_data),
      .port_rd     (port_rd),
      .port_addr   (port_addr),
      .bank_busy   (bank_busy),
      .bank_data   (bank_data),
      .bank_single (bank_single),
      .bank_double (bank_double),
      .bank_valid  (bank_valid)
  );

  trn_pac_metric u_metric (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (rmw_flush),
      .pass_start(met_pass_start),
      .pass_par  (met_pass_par),
      .peak_tap  (met_peak),
      .ref_count (met_ref_count),
      .plus_thr  (sfd_plus),
      .cap_valid (cap_valid),
      .cap_tap   (cap_tap),
      .cap_par   (cap_par),
      .cap_cs    (cap_cs),
      .cap_y     (cap_y),
      .dec_valid (met_dec_valid),
      .dec_plus  (met_dec_plus),
      .res_valid (met_res_valid),
      .res_par   (met_res_par),
      .res_ratio (met_res_ratio),
      .res_dec   (met_res_dec),
      .trk_re    (met_trk_re),
      .trk_im    (met_trk_im)
  );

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

  trn_pac_ports u_ports (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_set        (port_set),
      .bank_busy       (bank_busy),
      .bank_data       (bank_data),
      .bank_single     (bank_single),
      .bank_double     (bank_double),
      .bank_valid      (bank_valid),
      .fpt_rd_req      (fpt_rd_req),
      .fpt_rd_tap      (fpt_rd_tap),
      .pld_rd_req      (pld_rd_req),
      .pld_rd_tap      (pld_rd_tap),
      .seq_win_req     (seq_win_req),
      .seq_win_tap     (seq_win_tap),
      .port_rd         (port_rd),
      .port_addr       (port_addr),
      .pac_rd_valid    (pac_rd_valid),
      .pac_rd_data     (pac_rd_data),
      .pac_rd_error    (pac_rd_error),
      .pac_pld_rd_valid(pac_pld_rd_valid),
      .pac_win_valid   (pac_win_valid),
      .pac_win_data    (pac_win_data),
      .pac_win_error   (pac_win_error),
      .port_single     (port_single)
  );

endmodule

// Acquisition unit

module trn_acq (
    clk,
    rst_n,
    seq_start,
    seq_arm_index,
    seq_stop,
    cfg_code,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_nco_freq,
    cfg_acq_mag_shift,
    cfg_acq_leak_shift,
    cfg_acq_confirm,
    cfg_acq_cfo_symbols,
    cfg_acq_thr,
    cfg_recip_p,
    fe_i,
    fe_q,
    fe_index,
    fe_time,
    fe_sync,
    fe_tag_valid,
    fe_tag_index,
    fe_tag_ratio,
    pac_srch_valid,
    pac_srch_sum,
    pac_srch_pos,
    pac_srch_index,
    acq_mf_i,
    acq_mf_q,
    acq_mag,
    acq_mf_index,
    acq_mf_time,
    acq_mf_sync,
    acq_detect,
    acq_peak_index,
    acq_cfo_done,
    acq_cfo_freq,
    acq_nco_load,
    acq_nco_freq,
    acq_nco_index,
    acq_coh_start,
    acq_coh_origin,
    acq_coh_strong,
    acq_srch_restart,
    acq_srch_origin,
    acq_testing
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_acq_defs.vh"

  localparam integer LANE_BITS = TRN_LANES * TRN_SMP_W;
  localparam integer QUARTER_BITS = ACQ_QUARTERS * TRN_QSUM_W;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire [TRN_INDEX_W-1:0] seq_arm_index;
  input wire seq_stop;
  input wire [2*TRN_L_MAX-1:0] cfg_code;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  input wire [TRN_FREQ_W-1:0] cfg_nco_freq;
  input wire [TRN_ACQ_MAG_SHIFT_W-1:0] cfg_acq_mag_shift;
  input wire [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  input wire [TRN_ACQ_CONFIRM_W-1:0] cfg_acq_confirm;
  input wire [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  input wire [11:0] cfg_acq_thr;
  input wire [17:0] cfg_recip_p;
  input wire [LANE_BITS-1:0] fe_i;
  input wire [LANE_BITS-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire [TRN_TIME_W-1:0] fe_time;
  input wire fe_sync;
  input wire fe_tag_valid;
  input wire [TRN_INDEX_W-1:0] fe_tag_index;
  input wire [TRN_RATIO_W-1:0] fe_tag_ratio;
  input wire [TRN_LANES-1:0] pac_srch_valid;
  input wire [TRN_LANES*TRN_ESUM_W-1:0] pac_srch_sum;
  input wire [TRN_LANES*TRN_POS_W-1:0] pac_srch_pos;
  input wire [TRN_INDEX_W-1:0] pac_srch_index;
  output wire [TRN_LANES*TRN_MF_W-1:0] acq_mf_i;
  output wire [TRN_LANES*TRN_MF_W-1:0] acq_mf_q;
  output wire [TRN_LANES*TRN_MAG_W-1:0] acq_mag;
  output wire [TRN_INDEX_W-1:0] acq_mf_index;
  output wire [TRN_TIME_W-1:0] acq_mf_time;
  output wire acq_mf_sync;
  output wire acq_detect;
  output wire [TRN_INDEX_W-1:0] acq_peak_index;
  output wire acq_cfo_done;
  output wire [TRN_FREQ_W-1:0] acq_cfo_freq;
  output wire acq_nco_load;
  output wire [TRN_FREQ_W-1:0] acq_nco_freq;
  output wire [TRN_INDEX_W-1:0] acq_nco_index;
  output wire acq_coh_start;
  output wire [TRN_INDEX_W-1:0] acq_coh_origin;
  output wire acq_coh_strong;
  output wire acq_srch_restart;
  output wire [TRN_INDEX_W-1:0] acq_srch_origin;
  output reg acq_testing;

  reg [ACQ_STATE_W-1:0] acq_state;
  reg setup_go;
  reg [TRN_INDEX_W-1:0] arm_index;
  reg [TRN_INDEX_W-1:0] open_index;
  wire attempt_clear;
  wire active;
  wire search;
  wire carrier;
  wire detect_enable;
  wire open_valid;

  // Setup outputs
  wire s16;
  wire [ACQ_P_W-1:0] period;
  wire [ACQ_P_W-1:0] period_ports;
  wire [ACQ_Q0_TAPS-1:0] coef_en_q0;
  wire [ACQ_Q0_TAPS-1:0] coef_neg_q0;
  wire [ACQ_Q1_TAPS-1:0] coef_en_q1;
  wire [ACQ_Q1_TAPS-1:0] coef_neg_q1;
  wire [ACQ_Q2_TAPS-1:0] coef_en_q2;
  wire [ACQ_Q2_TAPS-1:0] coef_neg_q2;
  wire [ACQ_Q3_TAPS-1:0] coef_en_q3;
  wire [ACQ_Q3_TAPS-1:0] coef_neg_q3;
  wire [QUARTER_BITS-1:0] offsets;
  wire setup_ready;

  // Filter taps for the carrier estimate
  wire [TRN_LANES*QUARTER_BITS-1:0] quarters_i_s2;
  wire [TRN_LANES*QUARTER_BITS-1:0] quarters_q_s2;
  wire [TRN_INDEX_W-1:0] index_s2;
  wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_i_s4;
  wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_q_s4;

  // Detector and threshold
  wire pass_end;
  wire [ACQ_PSUM_W-1:0] pass_sum;
  wire [ACQ_PASS_W-1:0] pass_number;
  wire [ACQ_THRV_W-1:0] thr_value;
  wire [ACQ_PASS_W-1:0] thr_pass;
  wire thr_valid;
  wire [ACQ_MEAN_W-1:0] floor_value;
  wire [ACQ_PASS_W-1:0] floor_pass;
  wire floor_valid;
  wire floor_done;
  wire tag_enable;
  wire attempt_s16;
  wire [ACQ_P_W-1:0] attempt_period;
  wire [ACQ_P_W-1:0] restart_span;
  wire candidate;
  wire [TRN_INDEX_W-1:0] candidate_index;
  wire candidate_strong;
  wire test_fail;
  // Only the bound checker reads these flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRN_POS_W-1:0] candidate_pos;
  wire strong_wait;
  wire request;
  wire request_far;
  wire stream_gap;
  wire thr_late;
  wire floor_late;
  wire capture_missed;
  /* verilator lint_on UNUSEDSIGNAL */

  assign attempt_clear = seq_start | seq_stop;
  assign active = (acq_state != ACQ_ST_IDLE);
  assign search = (acq_state == ACQ_ST_SEARCH);
  assign carrier = (acq_state == ACQ_ST_CARRIER);
  assign detect_enable = search || carrier;
  assign tag_enable = (acq_state == ACQ_ST_SETUP) || search || carrier;
  assign open_valid = (acq_state == ACQ_ST_SEARCH) || (acq_state == ACQ_ST_CARRIER) ||
      (acq_state == ACQ_ST_DONE);

  // Step through the attempt, testing in CARRIER until a detection or a failure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_state   <= ACQ_ST_IDLE;
      acq_testing <= 1'b0;
      setup_go    <= 1'b0;
      arm_index   <= {TRN_INDEX_W{1'b0}};
      open_index  <= {TRN_INDEX_W{1'b0}};
    end else begin
      setup_go   <= seq_start;
      open_index <= arm_index + {{(TRN_INDEX_W - ACQ_P_W) {1'b0}}, attempt_period};
      if (seq_start) begin
        acq_state   <= ACQ_ST_SETUP;
        acq_testing <= 1'b0;
        arm_index   <= seq_arm_index;
      end else if (seq_stop) begin
        acq_state   <= ACQ_ST_IDLE;
        acq_testing <= 1'b0;
      end else begin
        case (acq_state)
          ACQ_ST_SETUP: begin
            if (setup_ready && !setup_go) begin
              acq_state <= ACQ_ST_SEARCH;
            end
          end
          ACQ_ST_SEARCH: begin
            if (candidate) begin
              acq_state   <= ACQ_ST_CARRIER;
              acq_testing <= 1'b1;
            end
          end
          ACQ_ST_CARRIER: begin
            if (acq_detect) begin
              acq_state   <= ACQ_ST_DONE;
              acq_testing <= 1'b0;
            end else if (test_fail && !candidate) begin
              acq_state   <= ACQ_ST_SEARCH;
              acq_testing <= 1'b0;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Take L and S from the configuration ports while setup registers them. A tag in the cycle
  // after seq_start must already see the new symbol length, or its restart index is wrong.
  assign attempt_s16 = setup_go ? cfg_frame_s16 : s16;
  assign attempt_period = setup_go ? period_ports : period;

  // Distance from a gain tag to the first magnitude whose inputs all follow it
  assign restart_span = attempt_period - (attempt_s16 ? 11'd32 : 11'd8) +
      ACQ_RESTART_EXTRA[ACQ_P_W-1:0];

  // Coefficients for the attempt
  trn_acq_setup setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (setup_go),
      .cfg_code     (cfg_code),
      .cfg_frame_l  (cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .s16          (s16),
      .period       (period),
      .period_ports (period_ports),
      .coef_en_q0   (coef_en_q0),
      .coef_neg_q0  (coef_neg_q0),
      .coef_en_q1   (coef_en_q1),
      .coef_neg_q1  (coef_neg_q1),
      .coef_en_q2   (coef_en_q2),
      .coef_neg_q2  (coef_neg_q2),
      .coef_en_q3   (coef_en_q3),
      .coef_neg_q3  (coef_neg_q3),
      .offsets      (offsets),
      .ready        (setup_ready)
  );

  // Matched filter
  trn_acq_mf mf (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .open_clear   (attempt_clear),
      .open_valid   (open_valid),
      .open_index   (open_index),
      .s16          (s16),
      .mag_shift    (cfg_acq_mag_shift),
      .coef_en_q0   (coef_en_q0),
      .coef_neg_q0  (coef_neg_q0),
      .coef_en_q1   (coef_en_q1),
      .coef_neg_q1  (coef_neg_q1),
      .coef_en_q2   (coef_en_q2),
      .coef_neg_q2  (coef_neg_q2),
      .coef_en_q3   (coef_en_q3),
      .coef_neg_q3  (coef_neg_q3),
      .offsets      (offsets),
      .fe_i         (fe_i),
      .fe_q         (fe_q),
      .fe_index     (fe_index),
      .fe_time      (fe_time),
      .fe_sync      (fe_sync),
      .quarters_i_s2(quarters_i_s2),
      .quarters_q_s2(quarters_q_s2),
      .index_s2     (index_s2),
      .pulse_i_s4   (pulse_i_s4),
      .pulse_q_s4   (pulse_q_s4),
      .acq_mf_i     (acq_mf_i),
      .acq_mf_q     (acq_mf_q),
      .acq_mag      (acq_mag),
      .acq_mf_index (acq_mf_index),
      .acq_mf_time  (acq_mf_time),
      .acq_mf_sync  (acq_mf_sync)
  );

  // Detection on the returned sums
  trn_acq_detect detector (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (attempt_clear),
      .enable          (detect_enable),
      .period          (period),
      .open_index      (open_index),
      .restart_span    (restart_span),
      .confirm         (cfg_acq_confirm),
      .tag_enable      (tag_enable),
      .testing         (acq_testing),
      .block           (acq_detect),
      .fe_tag_valid    (fe_tag_valid),
      .fe_tag_index    (fe_tag_index),
      .fe_tag_ratio    (fe_tag_ratio),
      .pac_srch_valid  (pac_srch_valid),
      .pac_srch_sum    (pac_srch_sum),
      .pac_srch_pos    (pac_srch_pos),
      .pac_srch_index  (pac_srch_index),
      .floor_value     (floor_value),
      .floor_pass      (floor_pass),
      .floor_valid     (floor_valid),
      .floor_done      (floor_done),
      .thr_value       (thr_value),
      .thr_pass        (thr_pass),
      .thr_valid       (thr_valid),
      .pass_end        (pass_end),
      .pass_sum        (pass_sum),
      .pass_number     (pass_number),
      .candidate       (candidate),
      .candidate_index (candidate_index),
      .candidate_pos   (candidate_pos),
      .candidate_strong(candidate_strong),
      .strong_wait     (strong_wait),
      .request         (request),
      .request_far     (request_far),
      .search_restart  (acq_srch_restart),
      .search_origin   (acq_srch_origin),
      .stream_gap      (stream_gap),
      .thr_late        (thr_late),
      .floor_late      (floor_late)
  );

  trn_acq_thresh thresh (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (attempt_clear),
      .start             (pass_end),
      .pass_sum          (pass_sum),
      .pass_number       (pass_number),
      .cfg_acq_thr       (cfg_acq_thr),
      .cfg_acq_leak_shift(cfg_acq_leak_shift),
      .cfg_recip_p       (cfg_recip_p),
      .floor_value       (floor_value),
      .floor_pass        (floor_pass),
      .floor_valid       (floor_valid),
      .floor_done        (floor_done),
      .thr_value         (thr_value),
      .thr_pass          (thr_pass),
      .thr_valid         (thr_valid)
  );

  // Carrier estimate, NCO load and coherent start
  trn_acq_cfo cfo (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (attempt_clear),
      .start              (candidate),
      .peak_index         (candidate_index),
      .candidate_strong   (candidate_strong),
      .period             (period),
      .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
      .cfg_recip_p        (cfg_recip_p),
      .cfg_nco_freq       (cfg_nco_freq),
      .quarters_i_s2      (quarters_i_s2),
      .quarters_q_s2      (quarters_q_s2),
      .index_s2           (index_s2),
      .pulse_i_s4         (pulse_i_s4),
      .pulse_q_s4         (pulse_q_s4),
      .acq_detect         (acq_detect),
      .acq_peak_index     (acq_peak_index),
      .acq_cfo_done       (acq_cfo_done),
      .acq_cfo_freq       (acq_cfo_freq),
      .acq_nco_load       (acq_nco_load),
      .acq_nco_freq       (acq_nco_freq),
      .acq_nco_index      (acq_nco_index),
      .acq_coh_start      (acq_coh_start),
      .acq_coh_origin     (acq_coh_origin),
      .acq_coh_strong     (acq_coh_strong),
      .test_fail          (test_fail),
      .capture_missed     (capture_missed)
  );

endmodule

// Front end

module trn_fe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [17:0] adc_i,
    input  wire [17:0] adc_q,
    input  wire [39:0] tb_time,
    input  wire        tb_sync,
    output wire [ 4:0] rf_gain,
    input  wire        seq_start,
    input  wire [31:0] seq_arm_index,
    input  wire        seq_stop,
    input  wire        cfg_fe_dc_en,
    input  wire [ 3:0] cfg_fe_dc_shift,
    input  wire [ 7:0] cfg_fe_dgain,
    input  wire [ 6:0] cfg_frame_l,
    input  wire        cfg_frame_s16,
    input  wire        cfg_agc_en,
    input  wire [ 3:0] cfg_agc_win_log2,
    input  wire [ 1:0] cfg_agc_step,
    input  wire [ 4:0] cfg_agc_init_gain,
    input  wire [ 7:0] cfg_agc_target_lo,
    input  wire [ 7:0] cfg_agc_target_hi,
    input  wire [11:0] cfg_agc_sat_max,
    input  wire [15:0] cfg_agc_holdoff,
    input  wire [ 7:0] cfg_agc_settle,
    input  wire [23:0] cfg_nco_freq,
    input  wire        cfg_trk_en,
    input  wire [ 3:0] cfg_trk_kp_shift,
    input  wire [ 4:0] cfg_trk_ki_shift,
    input  wire [ 3:0] cfg_trk_kp_start,
    input  wire [ 4:0] cfg_trk_ki_start,
    input  wire [ 3:0] cfg_trk_events,
    input  wire [15:0] cfg_trk_limit,
    input  wire        cfg_trk_drift_en,
    input  wire [15:0] cfg_drift_ratio,
    input  wire        acq_nco_load,
    input  wire [23:0] acq_nco_freq,
    input  wire [31:0] acq_nco_index,
    input  wire        pac_trk_valid,
    input  wire [31:0] pac_trk_re,
    input  wire [31:0] pac_trk_im,
    input  wire [31:0] pac_trk_index,
    input  wire        sts_trk_valid,
    input  wire [31:0] sts_trk_re,
    input  wire [31:0] sts_trk_im,
    input  wire [31:0] sts_trk_index,
    input  wire        pld_trk_valid,
    input  wire [31:0] pld_trk_re,
    input  wire [31:0] pld_trk_im,
    input  wire [31:0] pld_trk_index,
    input  wire        acq_coh_start,
    input  wire [31:0] acq_coh_origin,
    input  wire        sts_mid_valid,
    input  wire [31:0] sts_mid_index,
    input  wire        pac_freeze,
    input  wire [31:0] pac_freeze_index,
    output wire [23:0] fe_i,
    output wire [23:0] fe_q,
    output wire [31:0] fe_index,
    output wire [39:0] fe_time,
    output wire        fe_sync,
    output wire [31:0] fe_pin_index,
    output wire        fe_tag_valid,
    output wire [31:0] fe_tag_index,
    output wire [15:0] fe_tag_ratio,
    output wire        fe_slip_valid,
    output wire        fe_slip_late,
    output wire [31:0] fe_slip_index,
    output wire        fe_drift_valid,
    output wire [15:0] fe_drift_frac,
    output wire [31:0] fe_drift_index,
    output wire        fe_mid_valid,
    output wire [15:0] fe_mid_phase,
    output wire [23:0] fe_freq,
    output wire        fe_gain_step,
    output wire        fe_sat_window
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer LAT = TRN_FE_LAT;

  // Track the attempt
  reg active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else if (seq_start) active <= 1'b1;
    else if (seq_stop) active <= 1'b0;
  end

  // Find the smallest power of two that holds a symbol
  function automatic [3:0] period_bits;
    input [6:0] length;
    input s16;
    reg [3:0] length_bits;
    begin
      if (length > 7'd64) length_bits = 4'd7;
      else if (length > 7'd32) length_bits = 4'd6;
      else if (length > 7'd16) length_bits = 4'd5;
      else if (length > 7'd8) length_bits = 4'd4;
      else if (length > 7'd4) length_bits = 4'd3;
      else if (length > 7'd2) length_bits = 4'd2;
      else if (length > 7'd1) length_bits = 4'd1;
      else length_bits = 4'd0;
      period_bits = length_bits + (s16 ? 4'd5 : 4'd3);
    end
  endfunction

  reg [ 3:0] period_log2;
  reg [11:0] period;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_log2 <= 4'd0;
      period      <= 12'd0;
    end else begin
      period_log2 <= period_bits(cfg_frame_l, cfg_frame_s16);
      period      <= cfg_frame_s16 ? {cfg_frame_l, 5'd0} : {2'b00, cfg_frame_l, 3'd0};
    end
  end

  // Count samples at the pins
  reg [31:0] pin_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pin_index <= 32'd0;
    else pin_index <= pin_index + 32'd3;
  end
  assign fe_pin_index = pin_index;

  // Find the first sample of the attempt at the pins
  reg [31:0] arm_index;
  reg arm_wait;
  wire [31:0] arm_offset = arm_index - pin_index;
  wire [2:0] arm_hit = {
    arm_wait && (arm_offset == 32'd2),
    arm_wait && (arm_offset == 32'd1),
    arm_wait && (arm_offset == 32'd0)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_index <= 32'd0;
      arm_wait  <= 1'b0;
    end else begin
      if (seq_start) arm_index <= seq_arm_index;
      if (seq_start) arm_wait <= 1'b1;
      else if (arm_hit != 3'd0 || seq_stop) arm_wait <= 1'b0;
    end
  end

  // Register the pins, s1
  reg [17:0] adc_i_s1;
  reg [17:0] adc_q_s1;
  reg [ 2:0] arm_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_i_s1 <= 18'd0;
      adc_q_s1 <= 18'd0;
      arm_s1   <= 3'd0;
    end else begin
      adc_i_s1 <= adc_i;
      adc_q_s1 <= adc_q;
      arm_s1   <= arm_hit;
    end
  end

  // Carry index and time base, s1 to s12
  reg [31:0] index_pipe[1:LAT];
  reg [39:0] time_pipe [1:LAT];
  reg        sync_pipe [1:LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_pipe[1] <= 32'd0;
      time_pipe[1]  <= 40'd0;
      sync_pipe[1]  <= 1'b0;
    end else begin
      index_pipe[1] <= pin_index;
      time_pipe[1]  <= tb_time;
      sync_pipe[1]  <= tb_sync;
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= LAT; stage = stage + 1) begin : g_stage
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          index_pipe[stage] <= 32'd0;
          time_pipe[stage]  <= 40'd0;
          sync_pipe[stage]  <= 1'b0;
        end else begin
          index_pipe[stage] <= index_pipe[stage-1];
          time_pipe[stage]  <= time_pipe[stage-1];
          sync_pipe[stage]  <= sync_pipe[stage-1];
        end
      end
    end
  endgenerate

  // Remove DC, s2 to s3
  wire [32:0] d_i_s3;
  wire [32:0] d_q_s3;

  trn_fe_dc_rail u_dc_i (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_s1    (adc_i_s1),
      .arm_s1  (arm_s1),
      .dc_en   (cfg_fe_dc_en),
      .dc_shift(cfg_fe_dc_shift),
      .d_s3    (d_i_s3)
  );

  trn_fe_dc_rail u_dc_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_s1    (adc_q_s1),
      .arm_s1  (arm_s1),
      .dc_en   (cfg_fe_dc_en),
      .dc_shift(cfg_fe_dc_shift),
      .d_s3    (d_q_s3)
  );

  // Apply the digital gain, s4
  wire [23:0] g_i_s4;
  wire [23:0] g_q_s4;
  wire [ 2:0] clip_i_s4;
  wire [ 2:0] clip_q_s4;

  trn_fe_gain u_gain_i (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_s3   (d_i_s3),
      .dgain  (cfg_fe_dgain),
      .g_s4   (g_i_s4),
      .clip_s4(clip_i_s4)
  );

  trn_fe_gain u_gain_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_s3   (d_q_s3),
      .dgain  (cfg_fe_dgain),
      .g_s4   (g_q_s4),
      .clip_s4(clip_q_s4)
  );

  // Step the RF gain
  trn_fe_agc u_agc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (seq_start),
      .stop        (seq_stop),
      .start_index (seq_arm_index),
      .pin_index   (pin_index),
      .adc_i_s1    (adc_i_s1),
      .adc_q_s1    (adc_q_s1),
      .index_s3    (index_pipe[3]),
      .clip_s4     (clip_i_s4 | clip_q_s4),
      .agc_en      (cfg_agc_en),
      .win_log2    (cfg_agc_win_log2),
      .period_log2 (period_log2),
      .step        (cfg_agc_step),
      .init_gain   (cfg_agc_init_gain),
      .target_lo   (cfg_agc_target_lo),
      .target_hi   (cfg_agc_target_hi),
      .sat_max     (cfg_agc_sat_max),
      .holdoff     (cfg_agc_holdoff),
      .settle      (cfg_agc_settle),
      .freeze      (pac_freeze),
      .freeze_index(pac_freeze_index),
      .rf_gain     (rf_gain),
      .tag_valid   (fe_tag_valid),
      .tag_index   (fe_tag_index),
      .tag_ratio   (fe_tag_ratio),
      .gain_step   (fe_gain_step),
      .sat_window  (fe_sat_window)
  );

  // Convert tracking errors
  wire        upd_valid;
  wire [31:0] upd_index;
  wire [23:0] upd_phase;
  wire [23:0] upd_freq;

  trn_fe_trk u_trk (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (seq_start),
      .stop         (seq_stop),
      .active       (active),
      .trk_en       (cfg_trk_en),
      .kp_shift     (cfg_trk_kp_shift),
      .ki_shift     (cfg_trk_ki_shift),
      .kp_start     (cfg_trk_kp_start),
      .ki_start     (cfg_trk_ki_start),
      .gear_events  (cfg_trk_events),
      .freq_limit   (cfg_trk_limit),
      .nco_load     (acq_nco_load && active),
      .pac_trk_valid(pac_trk_valid),
      .pac_trk_re   (pac_trk_re),
      .pac_trk_im   (pac_trk_im),
      .pac_trk_index(pac_trk_index),
      .sts_trk_valid(sts_trk_valid),
      .sts_trk_re   (sts_trk_re),
      .sts_trk_im   (sts_trk_im),
      .sts_trk_index(sts_trk_index),
      .pld_trk_valid(pld_trk_valid),
      .pld_trk_re   (pld_trk_re),
      .pld_trk_im   (pld_trk_im),
      .pld_trk_index(pld_trk_index),
      .upd_valid    (upd_valid),
      .upd_index    (upd_index),
      .upd_phase    (upd_phase),
      .upd_freq     (upd_freq)
  );

  // Phase every sample, s4
  wire [47:0] angle_s4;
  wire [71:0] freq_s4;
  wire [ 2:0] load_s4;

  trn_fe_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (seq_start),
      .stop       (seq_stop),
      .active     (active),
      .start_index(seq_arm_index),
      .start_freq (cfg_nco_freq),
      .load_valid (acq_nco_load),
      .load_freq  (acq_nco_freq),
      .load_index (acq_nco_index),
      .upd_valid  (upd_valid),
      .upd_index  (upd_index),
      .upd_phase  (upd_phase),
      .upd_freq   (upd_freq),
      .index_s3   (index_pipe[3]),
      .angle_s4   (angle_s4),
      .freq_s4    (freq_s4),
      .load_s4    (load_s4),
      .freq_target(fe_freq)
  );

  // Capture the phase at the middle STS pulse, s4 to s12
  wire       slip_valid_s8;
  wire       slip_late_s8;
  wire [1:0] slip_lane_s8;

  trn_fe_mid u_mid (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (seq_start),
      .stop         (seq_stop),
      .active       (active),
      .mid_valid    (sts_mid_valid),
      .mid_index    (sts_mid_index),
      .angle_s4     (angle_s4),
      .index_s8     (index_pipe[8]),
      .slip_valid_s8(slip_valid_s8),
      .slip_late_s8 (slip_late_s8),
      .slip_lane_s8 (slip_lane_s8),
      .mid_valid_s12(fe_mid_valid),
      .mid_phase_s12(fe_mid_phase)
  );

  // Accumulate drift, slips in s12
  trn_fe_drift u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (seq_start),
      .stop          (seq_stop),
      .active        (active),
      .drift_en      (cfg_trk_drift_en),
      .ratio         (cfg_drift_ratio),
      .freq_s4       (freq_s4),
      .load_s4       (load_s4),
      .index_s7      (index_pipe[7]),
      .coh_start     (acq_coh_start),
      .coh_origin    (acq_coh_origin),
      .period        (period),
      .slip_valid_s8 (slip_valid_s8),
      .slip_late_s8  (slip_late_s8),
      .slip_lane_s8  (slip_lane_s8),
      .slip_valid_s12(fe_slip_valid),
      .slip_late_s12 (fe_slip_late),
      .slip_index_s12(fe_slip_index),
      .frac_valid_s12(fe_drift_valid),
      .frac_s12      (fe_drift_frac),
      .frac_index_s12(fe_drift_index)
  );

  // Derotate, s5 to s12
  genvar lane;
  generate
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin : g_lane
      trn_fe_cordic u_cordic (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_i_s4  (g_i_s4[lane*TRN_SMP_W+:TRN_SMP_W]),
          .in_q_s4  (g_q_s4[lane*TRN_SMP_W+:TRN_SMP_W]),
          .angle_s4 (angle_s4[lane*TRN_ANGLE_W+:TRN_ANGLE_W]),
          .out_i_s12(fe_i[lane*TRN_SMP_W+:TRN_SMP_W]),
          .out_q_s12(fe_q[lane*TRN_SMP_W+:TRN_SMP_W])
      );
    end
  endgenerate

  assign fe_index = index_pipe[LAT];
  assign fe_time  = time_pipe[LAT];
  assign fe_sync  = sync_pipe[LAT];

endmodule

// Front-end checker

module trn_fe_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic [31:0] seq_arm_index,
    input logic seq_stop,
    input logic active,
    input logic [39:0] tb_time,
    input logic [4:0] cfg_agc_init_gain,
    input logic [7:0] cfg_agc_settle,
    input logic [6:0] cfg_frame_l,
    input logic cfg_frame_s16,
    input logic [3:0] agc_win_bits,
    input logic nco_push,
    input logic fe_drift_valid,
    input logic [31:0] fe_drift_index,
    input logic fe_mid_valid,
    input logic sts_mid_valid,
    input logic [31:0] sts_mid_index,
    input logic signed [16:0] trk_corr,
    input logic [15:0] trk_limit,
    input logic [3:0] nco_push_at,
    input logic [4:0] rf_gain,
    input logic acq_nco_load,
    input logic [31:0] acq_nco_index,
    input logic pac_trk_valid,
    input logic [31:0] pac_trk_index,
    input logic sts_trk_valid,
    input logic pld_trk_valid,
    input logic pac_freeze,
    input logic [31:0] pac_freeze_index,
    input logic [23:0] fe_i,
    input logic [23:0] fe_q,
    input logic [31:0] fe_index,
    input logic [39:0] fe_time,
    input logic [31:0] fe_pin_index,
    input logic fe_tag_valid,
    input logic [31:0] fe_tag_index,
    input logic [15:0] fe_tag_ratio,
    input logic fe_slip_valid,
    input logic [31:0] fe_slip_index,
    input logic fe_gain_step,
    input logic fe_sat_window
);

  localparam int Latency = 12;
  localparam int EventLead = 3 * 64;
  localparam int StartLead = 3 * 2;
  localparam int FreezeLead = 3 * 8;
  localparam int TrackSpacing = 20;
  localparam int SlipSpacing = 5;
  localparam int MidLead = 2048;
  localparam int MidBaseAge = 3 * 12 + 2;

  logic [3:0] filled;
  logic [4:0] since_track;

  // Count the pipeline fill and the cycles since a tracking event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
      since_track <= 5'd31;
    end else begin
      if (filled != 4'd15) begin
        filled <= filled + 4'd1;
      end
      if (active && (pac_trk_valid || sts_trk_valid || pld_trk_valid) && since_track >= TrackSpacing) begin
        since_track <= '0;
      end else if (since_track != 5'd31) begin
        since_track <= since_track + 5'd1;
      end
    end
  end

  wire full = (filled > Latency);

  // Check the sample counter and stream alignment
  assert property (@(posedge clk) disable iff (!rst_n) filled != 4'd0 |-> fe_pin_index == $past(
      fe_pin_index
  ) + 32'd3);

  assert property (@(posedge clk) disable iff (!rst_n)
      full |-> fe_index == fe_pin_index - 32'd3 * Latency);

  assert property (@(posedge clk) disable iff (!rst_n) full |-> fe_time == $past(tb_time, Latency));

  // Check that -128 never appears
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_i[7:0] != 8'h80 && fe_i[15:8] != 8'h80 && fe_i[23:16] != 8'h80);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_q[7:0] != 8'h80 && fe_q[15:8] != 8'h80 && fe_q[23:16] != 8'h80);

  // Allow gain changes only by a step or at attempt boundaries
  assert property (@(posedge clk) disable iff (!rst_n) filled != 4'd0 && rf_gain != $past(
      rf_gain
  ) |-> fe_tag_valid || $past(
      seq_start
  ) || $past(
      seq_stop
  ));

  assert property (@(posedge clk) disable iff (!rst_n) seq_start |=> rf_gain == $past(
      cfg_agc_init_gain
  ));

  // Check the gain-step tag
  assert property (@(posedge clk) disable iff (!rst_n) fe_tag_valid |-> fe_gain_step);

  assert property (@(posedge clk) disable iff (!rst_n) fe_gain_step |-> fe_tag_valid);

  assert property (@(posedge clk) disable iff (!rst_n) fe_tag_valid |=> !fe_tag_valid);

  assert property (@(posedge clk) disable iff (!rst_n) fe_tag_valid |-> active);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_tag_valid |-> fe_tag_index == fe_pin_index + 32'd3 * cfg_agc_settle);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_tag_valid |-> fe_tag_ratio != 16'd0 && fe_tag_ratio != 16'd16384);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_tag_valid |-> (fe_tag_ratio > 16'd16384) == (rf_gain > $past(
      rf_gain
  )));

  // Keep every AGC window at least one symbol long
  wire [11:0] period = cfg_frame_s16 ? {cfg_frame_l, 5'd0} : {2'b00, cfg_frame_l, 3'd0};

  assert property (@(posedge clk) disable iff (!rst_n)
      active && period != 12'd0 |-> (32'd1 << agc_win_bits) >= {20'd0, period});

  // Never drop a tracking update for a full queue
  assert property (@(posedge clk) disable iff (!rst_n) nco_push |-> nco_push_at != 4'd0);

  // Keep the loop's frequency correction inside TRK_LIMIT
  // In the seq_start cycle the correction still belongs to the ended attempt while the shadow copy
  // already holds the new limit, so that cycle is checked against the limit of the cycle before.
  assert property (@(posedge clk) disable iff (!rst_n)
      $signed(trk_corr) <= $signed({1'b0, seq_start ? $past(trk_limit) : trk_limit}) &&
      $signed(trk_corr) >= -$signed({1'b0, seq_start ? $past(trk_limit) : trk_limit}));

  // Send each drift fraction beside its pass start, one pass apart
  logic [31:0] last_drift_index;
  logic drift_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_seen <= 1'b0;
      last_drift_index <= '0;
    end else if (seq_start) begin
      drift_seen <= 1'b0;
    end else if (fe_drift_valid) begin
      drift_seen <= 1'b1;
      last_drift_index <= fe_drift_index;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fe_drift_valid |-> active);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_drift_valid |-> fe_drift_index - fe_index < 32'd3)
  else $error("drift fraction for sample %0d beside samples %0d to %0d", fe_drift_index, fe_index,
              fe_index + 32'd2);

  assert property (@(posedge clk) disable iff (!rst_n) fe_drift_valid && drift_seen |-> (fe_drift_index -
      last_drift_index == {20'd0, period}) || (fe_drift_index - last_drift_index == {20'd0, period} + 32'd1));

  assert property (@(posedge clk) disable iff (!rst_n) fe_mid_valid |-> active);

  // Take a middle-pulse request while its base is still in the slip history
  assert property (@(posedge clk) disable iff (!rst_n) active && sts_mid_valid |->
      $signed(fe_index - sts_mid_index + MidLead) >= -2 &&
      $signed(fe_index - sts_mid_index + MidLead) <= MidBaseAge)
  else $error("middle-pulse request %0d beside samples %0d to %0d", sts_mid_index, fe_index,
              fe_index + 32'd2);

  cover property (@(posedge clk) disable iff (!rst_n)
      fe_drift_valid && drift_seen && fe_drift_index - last_drift_index == {20'd0, period} + 32'd1);

  // Check the drift slips
  assert property (@(posedge clk) disable iff (!rst_n) fe_slip_valid |-> active);

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_slip_valid |-> fe_slip_index - fe_index < 32'd3);

  assert property (@(posedge clk) disable iff (!rst_n) fe_slip_valid && $past(
      fe_slip_valid
  ) |-> fe_slip_index - $past(
      fe_slip_index
  ) >= SlipSpacing);

  // Require events ahead of the pins
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> $signed(
      seq_arm_index - fe_pin_index
  ) >= StartLead);

  assert property (@(posedge clk) disable iff (!rst_n) active && acq_nco_load |-> $signed(
      acq_nco_index - fe_pin_index
  ) >= EventLead);

  assert property (@(posedge clk) disable iff (!rst_n) active && pac_trk_valid |-> $signed(
      pac_trk_index - fe_pin_index
  ) >= EventLead);

  assert property (@(posedge clk) disable iff (!rst_n) active && pac_freeze |-> $signed(
      pac_freeze_index - fe_pin_index
  ) >= FreezeLead);

  // Space tracking events by the conversion time
  assert property (@(posedge clk) disable iff (!rst_n)
      active && (pac_trk_valid || sts_trk_valid || pld_trk_valid) |-> since_track >= TrackSpacing);

  cover property (@(posedge clk) disable iff (!rst_n) fe_tag_valid && fe_tag_ratio > 16'd16384);
  cover property (@(posedge clk) disable iff (!rst_n) fe_tag_valid && fe_tag_ratio < 16'd16384);
  cover property (@(posedge clk) disable iff (!rst_n) fe_slip_valid);
  cover property (@(posedge clk) disable iff (!rst_n) fe_sat_window);
  cover property (@(posedge clk) disable iff (!rst_n) active && pac_freeze);
  cover property (@(posedge clk) disable iff (!rst_n) active && pac_trk_valid && sts_trk_valid);
  cover property (@(posedge clk) disable iff (!rst_n) seq_stop && seq_start);

endmodule

bind trn_fe trn_fe_checker u_fe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_arm_index(seq_arm_index),
    .seq_stop(seq_stop),
    .active(active),
    .tb_time(tb_time),
    .cfg_agc_init_gain(cfg_agc_init_gain),
    .cfg_agc_settle(cfg_agc_settle),
    .cfg_frame_l(cfg_frame_l),
    .cfg_frame_s16(cfg_frame_s16),
    .agc_win_bits(u_agc.win_bits),
    .nco_push(u_nco.trk_push),
    .fe_drift_valid(fe_drift_valid),
    .fe_drift_index(fe_drift_index),
    .fe_mid_valid(fe_mid_valid),
    .sts_mid_valid(sts_mid_valid),
    .sts_mid_index(sts_mid_index),
    .trk_corr(u_trk.corr),
    .trk_limit(cfg_trk_limit),
    .nco_push_at(u_nco.push_at),
    .rf_gain(rf_gain),
    .acq_nco_load(acq_nco_load),
    .acq_nco_index(acq_nco_index),
    .pac_trk_valid(pac_trk_valid),
    .pac_trk_index(pac_trk_index),
    .sts_trk_valid(sts_trk_valid),
    .pld_trk_valid(pld_trk_valid),
    .pac_freeze(pac_freeze),
    .pac_freeze_index(pac_freeze_index),
    .fe_i(fe_i),
    .fe_q(fe_q),
    .fe_index(fe_index),
    .fe_time(fe_time),
    .fe_pin_index(fe_pin_index),
    .fe_tag_valid(fe_tag_valid),
    .fe_tag_index(fe_tag_index),
    .fe_tag_ratio(fe_tag_ratio),
    .fe_slip_valid(fe_slip_valid),
    .fe_slip_index(fe_slip_index),
    .fe_gain_step(fe_gain_step),
    .fe_sat_window(fe_sat_window)
);

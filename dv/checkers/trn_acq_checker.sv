// Acquisition unit checker

module trn_acq_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic [31:0] fe_index,
    input logic [2:0] pac_srch_valid,
    input logic [29:0] pac_srch_pos,
    input logic [47:0] acq_mf_i,
    input logic [47:0] acq_mf_q,
    input logic [59:0] acq_mag,
    input logic [31:0] acq_mf_index,
    input logic acq_detect,
    input logic acq_cfo_done,
    input logic [23:0] acq_cfo_freq,
    input logic acq_nco_load,
    input logic [23:0] acq_nco_freq,
    input logic [31:0] acq_nco_index,
    input logic acq_coh_start,
    input logic [31:0] acq_coh_origin,
    input logic [2:0] acq_state,
    input logic [10:0] period,
    input logic stream_gap,
    input logic thr_late,
    input logic floor_late,
    input logic step_restart,
    input logic capture_missed
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StSearch = 3'd2;
  localparam logic [2:0] StCarrier = 3'd3;
  localparam int FrontEndLatency = 12;
  localparam int NcoLeadCycles = 64;
  localparam int StartLeadCycles = 32;
  localparam int FilterLatency = 6;
  localparam int FilterBound = 16256;

  logic detected;
  logic loaded;
  logic idle_before;
  logic [5:0] filled;

  // Track the events of the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected <= 1'b0;
      loaded   <= 1'b0;
    end else if (seq_start) begin
      detected <= 1'b0;
      loaded   <= 1'b0;
    end else begin
      if (acq_detect) begin
        detected <= 1'b1;
      end
      if (acq_nco_load) begin
        loaded <= 1'b1;
      end
    end
  end

  // Count the cycles since reset until the index pipeline has filled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 6'd0;
      idle_before <= 1'b1;
    end else begin
      if (filled != 6'd63) begin
        filled <= filled + 6'd1;
      end
      idle_before <= (acq_state == StIdle);
    end
  end

  // Check one filter output against the largest possible value
  function automatic logic within_bound(input logic [15:0] value);
    within_bound = ($signed(value) <= FilterBound) && ($signed(value) >= -FilterBound);
  endfunction

  a_detect_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |=> !acq_detect);
  a_detect_once :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> !detected);
  a_detect_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> acq_state == StSearch);
  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |=> !acq_nco_load);
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> !loaded && detected);
  a_load_in_carrier :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> acq_state == StCarrier);
  a_events_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_nco_load |-> acq_cfo_done && acq_coh_start && acq_cfo_freq == acq_nco_freq);
  a_done_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) acq_cfo_done |-> acq_nco_load);
  a_start_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) acq_coh_start |-> acq_nco_load);
  a_quiet_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> !acq_detect && !acq_nco_load);

  // Front end needs the load 64 cycles before its sample is on the pins
  a_nco_lead :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> $signed(
      acq_nco_index - fe_index
  ) >= 3 * (NcoLeadCycles + FrontEndLatency));

  // Accumulator needs the start 32 cycles before the origin leaves the filter
  a_origin_lead :
  assert property (@(posedge clk) disable iff (!rst_n) acq_coh_start |-> $signed(
      acq_coh_origin - acq_mf_index
  ) >= 3 * StartLeadCycles);

  a_index_follows :
  assert property (@(posedge clk) disable iff (!rst_n) filled == 6'd63 |-> acq_mf_index == $past(
      fe_index, FilterLatency
  ));

  a_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_state == StIdle && idle_before |-> acq_mf_i == 48'd0 && acq_mf_q == 48'd0 && acq_mag == 60'd0);

  a_zero_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_start || seq_stop |=> acq_mf_i == 48'd0 && acq_mf_q == 48'd0 && acq_mag == 60'd0);

  a_filter_bound :
  assert property (@(posedge clk) disable iff (!rst_n) within_bound(
      acq_mf_i[15:0]
  ) && within_bound(
      acq_mf_i[31:16]
  ) && within_bound(
      acq_mf_i[47:32]
  ) && within_bound(
      acq_mf_q[15:0]
  ) && within_bound(
      acq_mf_q[31:16]
  ) && within_bound(
      acq_mf_q[47:32]
  ));

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_state == StSearch && pac_srch_valid[0] |-> {1'b0, pac_srch_pos[9:0]} < period);

  a_no_stream_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_gap);
  a_threshold_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !thr_late);
  a_floor_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !floor_late);
  a_capture_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !capture_missed);

  c_detect :
  cover property (@(posedge clk) disable iff (!rst_n) acq_detect);
  c_load :
  cover property (@(posedge clk) disable iff (!rst_n) acq_nco_load);
  c_step_restart :
  cover property (@(posedge clk) disable iff (!rst_n) step_restart);
  c_stop_in_carrier :
  cover property (@(posedge clk) disable iff (!rst_n) seq_stop && acq_state == StCarrier);

endmodule

bind trn_acq trn_acq_checker u_acq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .fe_index(fe_index),
    .pac_srch_valid(pac_srch_valid),
    .pac_srch_pos(pac_srch_pos),
    .acq_mf_i(acq_mf_i),
    .acq_mf_q(acq_mf_q),
    .acq_mag(acq_mag),
    .acq_mf_index(acq_mf_index),
    .acq_detect(acq_detect),
    .acq_cfo_done(acq_cfo_done),
    .acq_cfo_freq(acq_cfo_freq),
    .acq_nco_load(acq_nco_load),
    .acq_nco_freq(acq_nco_freq),
    .acq_nco_index(acq_nco_index),
    .acq_coh_start(acq_coh_start),
    .acq_coh_origin(acq_coh_origin),
    .acq_state(acq_state),
    .period(period),
    .stream_gap(stream_gap),
    .thr_late(thr_late),
    .floor_late(floor_late),
    .step_restart(detector.restart_s0),
    .capture_missed(capture_missed)
);

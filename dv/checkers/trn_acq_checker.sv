// Acquisition unit checker

module trn_acq_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic [31:0] seq_arm_index,
    input logic seq_stop,
    input logic [3:0] cfg_acq_cfo_symbols,
    input logic [31:0] fe_index,
    input logic [2:0] pac_srch_valid,
    input logic [29:0] pac_srch_pos,
    input logic [31:0] pac_srch_index,
    input logic [47:0] acq_mf_i,
    input logic [47:0] acq_mf_q,
    input logic [59:0] acq_mag,
    input logic [31:0] acq_mf_index,
    input logic acq_detect,
    input logic [31:0] acq_peak_index,
    input logic acq_cfo_done,
    input logic [23:0] acq_cfo_freq,
    input logic acq_nco_load,
    input logic [23:0] acq_nco_freq,
    input logic [31:0] acq_nco_index,
    input logic acq_coh_start,
    input logic [31:0] acq_coh_origin,
    input logic acq_coh_strong,
    input logic acq_srch_restart,
    input logic [31:0] acq_srch_origin,
    input logic acq_testing,
    input logic [2:0] acq_state,
    input logic [10:0] period,
    input logic stream_gap,
    input logic thr_late,
    input logic floor_late,
    input logic step_restart,
    input logic capture_missed,
    input logic candidate,
    input logic [31:0] candidate_index,
    input logic [9:0] candidate_pos,
    input logic request,
    input logic candidate_strong,
    input logic strong_wait,
    input logic [27:0] pass_max,
    input logic [31:0] floor_value,
    input logic floor_done,
    input logic test_fail,
    input logic capture_take,
    input logic [53:0] capture_i,
    input logic [53:0] capture_q,
    input logic [1:0] capture_lane,
    input logic [63:0] quarter_i,
    input logic [63:0] quarter_q,
    input logic quarter_cordic_start,
    input logic products_done,
    input logic test_decide,
    input logic [36:0] test_energy
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StSearch = 3'd2;
  localparam logic [2:0] StCarrier = 3'd3;
  localparam logic [2:0] StDone = 3'd4;
  localparam int FrontEndLatency = 12;
  localparam int NcoLeadCycles = 64;
  localparam int StartLeadCycles = 32;
  localparam int RestartLeadCycles = 32;
  localparam int RestartLatency = 5;
  localparam int FilterLatency = 6;
  localparam int FilterBound = 16256;
  localparam int NcoLead = 768;
  localparam int PeakLag = 4;
  localparam int Span = 16;
  localparam int StrongFactor = 4;
  localparam int PreRatio = 274;
  localparam longint EnergyFloor = 1024;
  localparam int CordicWidth = 36;
  localparam int CordicSteps = 15;

  // Output t[N+1] in lane 2 of acq_mf_i to acq_detect, one cycle less in lanes 0 and 1 for N >= 2
  localparam int QuarterDetectLatency = 33;
  localparam int OneLagDetectLatency = 44;
  localparam int TwoLagDetectLatency = 65;
  localparam int ThreeLagDetectLatency = 69;
  localparam int FourLagDetectLatency = 90;

  typedef logic signed [CordicWidth-1:0] cordic_t;

  logic detected;
  logic loaded;
  logic restarted;
  logic idle_before;
  logic [5:0] filled;
  logic [31:0] arm_index;
  logic [31:0] last_candidate;
  logic [31:0] last_origin;
  logic [9:0] test_position;
  logic [3:0] restarts;
  logic [3:0] symbols;
  logic [4:0] taken;
  logic signed [15:0] taken_i[16];
  logic signed [15:0] taken_q[16];
  logic signed [15:0] taken_quarter_i[16][4];
  logic signed [15:0] taken_quarter_q[16][4];
  logic [63:0] model_energy;
  logic model_pass;
  logic last_seen;
  logic [1:0] last_lane;
  logic [15:0] since_last;
  logic [31:0] open_index;
  logic [31:0] last_output;
  logic [31:0] last_distance;
  logic [31:0] end_element;
  logic [31:0] restart_reach;
  logic pass_returned;
  logic [2:0] returned_lane;
  int detect_latency;
  logic searching;
  logic request_far;
  logic attempt_open;
  logic [2:0] attempt_age;

  assign symbols = (cfg_acq_cfo_symbols == 4'd0) ? 4'd1 : cfg_acq_cfo_symbols;
  assign open_index = arm_index + 32'(period);
  assign last_output = last_candidate + 32'(symbols + 1) * 32'(period);
  assign last_distance = last_output - acq_mf_index;
  assign restart_reach = (period >= 11'd256) ? 32'(period) : 32'(2 * period);
  assign searching = acq_state == StSearch || acq_state == StCarrier;
  assign request_far = far_from(candidate_pos, test_position);

  // Largest lag index in use, for lags 1, 2, 4 and 8
  function automatic int last_lag(input logic [3:0] count);
    if (count >= 4'd9) last_lag = 3;
    else if (count >= 4'd5) last_lag = 2;
    else if (count >= 4'd3) last_lag = 1;
    else last_lag = 0;
  endfunction

  // Cycles from t[N+1] on acq_mf_i to acq_detect
  function automatic int expected_latency(input logic [3:0] count, input logic [1:0] lane);
    int cycles;
    if (count == 4'd1) return QuarterDetectLatency;
    if (count >= 4'd9) cycles = FourLagDetectLatency;
    else if (count >= 4'd5) cycles = ThreeLagDetectLatency;
    else if (count >= 4'd3) cycles = TwoLagDetectLatency;
    else cycles = OneLagDetectLatency;
    return (lane == 2'd2) ? cycles : cycles - 1;
  endfunction

  // Circular distance of two positions above the span both ways
  function automatic logic far_from(input logic [9:0] position, input logic [9:0] other);
    int step;
    step = (int'(position) - int'(other) + int'(period)) % int'(period);
    far_from = step > Span && step < int'(period) - Span;
  endfunction

  // Magnitude of the CORDIC after its last iteration
  function automatic cordic_t cordic_magnitude(input cordic_t x_in, input cordic_t y_in);
    cordic_t x;
    cordic_t y;
    cordic_t x_next;
    cordic_t y_next;
    x = x_in;
    y = y_in;
    if (x_in < 0) begin
      x = -x_in;
      y = -y_in;
    end
    for (int step = 0; step < CordicSteps; step++) begin
      if (y >= 0) begin
        x_next = x + (y >>> step);
        y_next = y - (x >>> step);
      end else begin
        x_next = x - (y >>> step);
        y_next = y + (x >>> step);
      end
      x = x_next;
      y = y_next;
    end
    cordic_magnitude = x;
  endfunction

  // Track the events of the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected <= 1'b0;
      loaded <= 1'b0;
      restarted <= 1'b0;
      restarts <= 4'd0;
      arm_index <= 32'd0;
      last_candidate <= 32'd0;
      last_origin <= 32'd0;
      test_position <= 10'd0;
    end else if (seq_start) begin
      detected <= 1'b0;
      loaded <= 1'b0;
      restarted <= 1'b0;
      restarts <= 4'd0;
      arm_index <= seq_arm_index;
    end else begin
      if (acq_detect) begin
        detected <= 1'b1;
      end
      if (acq_nco_load) begin
        loaded <= 1'b1;
      end
      if (candidate) begin
        last_candidate <= candidate_index;
        test_position  <= candidate_pos;
      end
      if (acq_srch_restart) begin
        restarted   <= 1'b1;
        last_origin <= acq_srch_origin;
        if (restarts != 4'hF) begin
          restarts <= restarts + 4'd1;
        end
      end
    end
  end

  // Count the first cycles of the attempt, closed by seq_stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_open <= 1'b0;
      attempt_age  <= 3'd0;
    end else if (seq_start) begin
      attempt_open <= 1'b1;
      attempt_age  <= 3'd1;
    end else begin
      if (seq_stop) begin
        attempt_open <= 1'b0;
      end
      if (attempt_age != 3'd7) begin
        attempt_age <= attempt_age + 3'd1;
      end
    end
  end

  // Find the returned element that ends a pass
  always_comb begin
    returned_lane = 3'd4;
    for (int lane = 2; lane >= 0; lane--) begin
      if (pac_srch_valid[lane] && {1'b0, pac_srch_pos[10*lane+:10]} == period - 11'd1) begin
        returned_lane = 3'(lane);
      end
    end
  end
  assign pass_returned = searching && !seq_start && !seq_stop && returned_lane != 3'd4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_element <= 32'd0;
    end else if (pass_returned) begin
      end_element <= pac_srch_index + 32'(returned_lane);
    end
  end

  // Keep the pulse-filtered outputs and the quarter sums of the candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 5'd0;
    end else if (candidate) begin
      taken <= 5'd0;
    end else if (capture_take && taken < 5'd16) begin
      taken_i[taken[3:0]] <= 16'(capture_i[18*capture_lane+2+:16]);
      taken_q[taken[3:0]] <= 16'(capture_q[18*capture_lane+2+:16]);
      for (int m = 0; m < 4; m++) begin
        taken_quarter_i[taken[3:0]][m] <= quarter_i[16*m+:16];
        taken_quarter_q[taken[3:0]][m] <= quarter_q[16*m+:16];
      end
      taken <= taken + 5'd1;
    end
  end

  // Work out the preamble test from the captured outputs and quarter sums
  always_ff @(posedge clk) begin
    if (test_decide) begin
      longint energy;
      longint magnitudes;
      longint z_re;
      longint z_im;
      int lag;
      energy = 0;
      magnitudes = 0;
      if (symbols >= 4'd2) begin
        for (int index = 0; index <= last_lag(symbols); index++) begin
          lag  = 1 << index;
          z_re = 0;
          z_im = 0;
          for (int newer = lag; newer < int'(symbols); newer++) begin
            energy += longint'(taken_i[newer]) * longint'(taken_i[newer]);
            energy += longint'(taken_q[newer]) * longint'(taken_q[newer]);
            energy += longint'(taken_i[newer-lag]) * longint'(taken_i[newer-lag]);
            energy += longint'(taken_q[newer-lag]) * longint'(taken_q[newer-lag]);
            z_re += longint'(taken_i[newer]) * longint'(taken_i[newer-lag]) +
                longint'(taken_q[newer]) * longint'(taken_q[newer-lag]);
            z_im += longint'(taken_q[newer]) * longint'(taken_i[newer-lag]) -
                longint'(taken_i[newer]) * longint'(taken_q[newer-lag]);
          end
          magnitudes += longint'(cordic_magnitude(cordic_t'(z_re), cordic_t'(z_im)));
        end
      end
      if (symbols <= 4'd4) begin
        z_re = 0;
        z_im = 0;
        for (int capture = 0; capture < int'(symbols); capture++) begin
          for (int m = 0; m < 3; m++) begin
            energy += longint'(taken_quarter_i[capture][m+1]) * longint'(taken_quarter_i[capture][m+1]);
            energy += longint'(taken_quarter_q[capture][m+1]) * longint'(taken_quarter_q[capture][m+1]);
            energy += longint'(taken_quarter_i[capture][m]) * longint'(taken_quarter_i[capture][m]);
            energy += longint'(taken_quarter_q[capture][m]) * longint'(taken_quarter_q[capture][m]);
            z_re += longint'(taken_quarter_i[capture][m+1]) * longint'(taken_quarter_i[capture][m]) +
                longint'(taken_quarter_q[capture][m+1]) * longint'(taken_quarter_q[capture][m]);
            z_im += longint'(taken_quarter_q[capture][m+1]) * longint'(taken_quarter_i[capture][m]) -
                longint'(taken_quarter_i[capture][m+1]) * longint'(taken_quarter_q[capture][m]);
          end
        end
        magnitudes += longint'(cordic_magnitude(cordic_t'(z_re), cordic_t'(z_im)));
      end
      model_energy <= 64'(energy);
      model_pass <= !candidate_strong ||
          (energy >= EnergyFloor && magnitudes * 512 >= energy * PreRatio);
    end
  end

  // Count the cycles from the last carrier output on acq_mf_i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen  <= 1'b0;
      last_lane  <= 2'd0;
      since_last <= 16'd0;
    end else if (seq_start || candidate) begin
      last_seen  <= 1'b0;
      since_last <= 16'd0;
    end else if (acq_state == StCarrier || acq_state == StDone) begin
      if (!last_seen && last_distance < 32'd3) begin
        last_seen  <= 1'b1;
        last_lane  <= last_distance[1:0];
        since_last <= 16'd1;
      end else if (last_seen && since_last != 16'hFFFF) begin
        since_last <= since_last + 16'd1;
      end
    end
  end
  assign detect_latency = expected_latency(symbols, last_lane);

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

  // Candidates, replacement and the crossings left alone
  a_candidate_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) candidate |-> searching);
  a_candidate_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && acq_state == StSearch && !seq_start && !seq_stop |-> candidate);
  a_candidate_replaces_far :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && acq_testing && request_far && !acq_detect && !seq_start && !seq_stop |-> candidate);
  a_candidate_near_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && acq_testing && !request_far |-> !candidate);
  a_candidate_after_detect :
  assert property (@(posedge clk) disable iff (!rst_n) candidate |-> !acq_detect && !detected);

  // Candidate under test
  a_testing_state :
  assert property (@(posedge clk) disable iff (!rst_n) acq_testing == (acq_state == StCarrier));
  a_testing_after_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) candidate |=> acq_testing);
  a_testing_from_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(acq_testing) |-> $past(candidate));
  a_testing_at_detect :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> acq_testing);
  a_testing_at_fail :
  assert property (@(posedge clk) disable iff (!rst_n) test_fail |-> acq_testing);
  a_testing_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      acq_testing
  ) |-> $past(
      acq_detect
  ) || $past(
      test_fail
  ) || $past(
      seq_start
  ) || $past(
      seq_stop
  ));
  a_fail_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_fail |-> last_seen && 32'(since_last) == detect_latency + 1);

  // Strong candidates
  a_strong_ready :
  assert property (@(posedge clk) disable iff (!rst_n) test_decide |-> !strong_wait);
  a_strong_value :
  assert property (@(posedge clk) disable iff (!rst_n) strong_wait && floor_done && !candidate &&
      !seq_start && !seq_stop |=> candidate_strong == (36'(pass_max) >= 36'(floor_value) * StrongFactor));
  a_coh_strong :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_coh_start |-> acq_coh_strong == candidate_strong);
  a_coh_strong_held :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(acq_coh_strong) |-> acq_coh_start);

  // Detection and the events after it
  a_detect_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |=> !acq_detect);
  a_detect_once :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> !detected);
  a_detect_in_carrier :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> acq_state == StCarrier);
  a_detect_passes_test :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> model_pass);
  a_fail_fails_test :
  assert property (@(posedge clk) disable iff (!rst_n) test_fail |-> !model_pass && candidate_strong);
  a_detect_peak :
  assert property (@(posedge clk) disable iff (!rst_n) acq_detect |-> acq_peak_index == last_candidate);
  a_peak_held :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(acq_peak_index) |-> acq_detect);
  a_detect_then_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_detect && !seq_start && !seq_stop |=> acq_nco_load);
  a_load_after_detect :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> $past(acq_detect));
  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |=> !acq_nco_load);
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> !loaded && detected);
  a_load_in_done :
  assert property (@(posedge clk) disable iff (!rst_n) acq_nco_load |-> acq_state == StDone);
  a_events_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_nco_load |-> acq_cfo_done && acq_coh_start && acq_cfo_freq == acq_nco_freq);
  a_done_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) acq_cfo_done |-> acq_nco_load);
  a_start_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) acq_coh_start |-> acq_nco_load);
  a_quiet_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) seq_stop && !seq_start |=> !acq_detect &&
      !acq_nco_load && !acq_srch_restart && !acq_testing && !test_fail);

  // Preamble test against the sums of the captured outputs
  a_test_energy :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_detect || test_fail |-> 64'(test_energy) == model_energy);
  a_test_captures :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_detect || test_fail |-> taken == 5'(symbols));
  a_quarter_products_in :
  assert property (@(posedge clk) disable iff (!rst_n) quarter_cordic_start |-> $past(
      products_done
  ));

  // Search restart at every candidate
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_srch_restart |=> !acq_srch_restart);
  a_restart_at_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) acq_srch_restart == $past(candidate));
  a_restart_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) acq_srch_restart |-> $past(
      pass_returned, 5
  ));
  a_restart_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_srch_restart |-> !acq_nco_load && !acq_detect);
  a_restart_origin_held :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      acq_srch_origin
  ) |-> acq_srch_restart);
  a_restart_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_srch_restart |-> acq_srch_origin == end_element + 32'd1 + restart_reach);
  a_restart_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) acq_srch_restart |-> int'($signed(
      acq_srch_origin - open_index
  )) % int'(period) == 0);
  a_restart_lead :
  assert property (@(posedge clk) disable iff (!rst_n) acq_srch_restart |-> $signed(
      acq_srch_origin - acq_mf_index
  ) >= 3 * RestartLeadCycles);

  // No restart from acq_detect until the next seq_start
  a_restart_after_detect :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_srch_restart |-> !acq_detect && !detected);

  // A restart needs a pass end returned after seq_start, and none comes while idle
  a_restart_in_attempt :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_srch_restart |-> attempt_open && attempt_age > 3'(RestartLatency));

  // The first decision after a restart is at the end of its second pass
  a_candidate_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) candidate && restarted |-> $signed(
      candidate_index + PeakLag - last_origin - 32'(period)
  ) >= 0);

  // Latency from the last carrier output on acq_mf_i to the events
  a_detect_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_detect |-> last_seen && 32'(since_last) == detect_latency);
  a_event_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_nco_load |-> last_seen && 32'(since_last) == detect_latency + 1);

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
  assert property (@(posedge clk) disable iff (!rst_n) searching && pac_srch_valid[0] |->
      {1'b0, pac_srch_pos[9:0]} < period);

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
  c_search_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart);
  c_second_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && restarts != 4'd0);
  c_replace :
  cover property (@(posedge clk) disable iff (!rst_n) candidate && acq_testing);
  c_near_left_alone :
  cover property (@(posedge clk) disable iff (!rst_n) request && acq_testing && !request_far);
  c_weak_detect :
  cover property (@(posedge clk) disable iff (!rst_n) acq_detect && !candidate_strong);
  c_quarter_fail :
  cover property (@(posedge clk) disable iff (!rst_n) test_fail && symbols == 4'd1);
  c_detect_after_fail :
  cover property (@(posedge clk) disable iff (!rst_n) acq_detect && restarts >= 4'd2);
  c_far_at_detect :
  cover property (@(posedge clk) disable iff (!rst_n)
      request && acq_testing && request_far && acq_detect);
  c_replace_at_decide :
  cover property (@(posedge clk) disable iff (!rst_n) candidate && acq_testing && test_decide);
  c_clear_drops_request :
  cover property (@(posedge clk) disable iff (!rst_n) request && (seq_start || seq_stop));

endmodule

bind trn_acq trn_acq_checker u_acq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_arm_index(seq_arm_index),
    .seq_stop(seq_stop),
    .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
    .fe_index(fe_index),
    .pac_srch_valid(pac_srch_valid),
    .pac_srch_pos(pac_srch_pos),
    .pac_srch_index(pac_srch_index),
    .acq_mf_i(acq_mf_i),
    .acq_mf_q(acq_mf_q),
    .acq_mag(acq_mag),
    .acq_mf_index(acq_mf_index),
    .acq_detect(acq_detect),
    .acq_peak_index(acq_peak_index),
    .acq_cfo_done(acq_cfo_done),
    .acq_cfo_freq(acq_cfo_freq),
    .acq_nco_load(acq_nco_load),
    .acq_nco_freq(acq_nco_freq),
    .acq_nco_index(acq_nco_index),
    .acq_coh_start(acq_coh_start),
    .acq_coh_origin(acq_coh_origin),
    .acq_coh_strong(acq_coh_strong),
    .acq_srch_restart(acq_srch_restart),
    .acq_srch_origin(acq_srch_origin),
    .acq_testing(acq_testing),
    .acq_state(acq_state),
    .period(period),
    .stream_gap(stream_gap),
    .thr_late(thr_late),
    .floor_late(floor_late),
    .step_restart(detector.restart_s0),
    .capture_missed(capture_missed),
    .candidate(candidate),
    .candidate_index(candidate_index),
    .candidate_pos(candidate_pos),
    .request(request),
    .candidate_strong(candidate_strong),
    .strong_wait(strong_wait),
    .pass_max(detector.end_max),
    .floor_value(floor_value),
    .floor_done(floor_done),
    .test_fail(test_fail),
    .capture_take(cfo.y_take),
    .capture_i(cfo.pulse_i_s4),
    .capture_q(cfo.pulse_q_s4),
    .capture_lane(cfo.pulse_lane),
    .quarter_i(cfo.capture_i),
    .quarter_q(cfo.capture_q),
    .quarter_cordic_start(cfo.cordic_start && cfo.phase == 3'd2),
    .products_done(cfo.products_done),
    .test_decide(cfo.decide),
    .test_energy(cfo.test_energy)
);

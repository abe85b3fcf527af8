// Matched filter unit testbench

module tb_acq_mf;

  timeunit 1ns; timeprecision 1ps;

  `include "trn_defs.vh"

  localparam int HistoryDepth = 65536;
  localparam int HistoryCycles = 64;
  localparam int Latency = 6;
  localparam longint CycleLimit = 1500000;
  localparam int MagMax = (1 << TRN_MAG_W) - 1;
  localparam int SumMax = (1 << TRN_ESUM_W) - 1;

  // Output t[N+1] in lane 2 of acq_mf_i to acq_detect for N = 1, 2, 3 and 4, 5 to 8 and 9 to 15,
  // one cycle less in lanes 0 and 1 from N = 2 on
  localparam int QuarterLatency = 33;
  localparam int OneLagLatency = 44;
  localparam int TwoLagLatency = 65;
  localparam int ThreeLagLatency = 69;
  localparam int FourLagLatency = 90;
  localparam int CarrierLatency = FourLagLatency + 1;

  // Returned element that ends the candidate pass to the candidate and to acq_srch_restart
  localparam int CandidateLatency = 4;
  localparam int RestartLatency = 5;

  // Preamble test ratio, energy floor, strong factor and candidate span of the specification
  localparam int PreRatio = 274;
  localparam longint PreEnergyFloor = 1024;
  localparam int StrongFactor = 4;
  localparam int Span = 16;

  // Cycles from acq_srch_restart to its origin on acq_mf_i that the accumulator needs
  localparam int RestartLead = 32;

  // Stimulus kinds
  typedef enum int {
    StimRandom,
    StimExtreme,
    StimPreamble,
    StimImpulse,
    StimSparse,
    StimZero,
    StimFrame
  } stim_e;

  // Signal segments of a frame stimulus
  typedef enum int {
    SegPeriodic,
    SegPreamble,
    SegSts,
    SegDesign
  } segment_e;

  // Source of the returned search sums
  typedef enum int {
    SumsSynthetic,
    SumsAccumulated
  } sums_e;

  // Detector model states, no candidate, a candidate under test and a detection
  typedef enum int {
    DetSearch,
    DetCandidate,
    DetDone
  } detector_e;

  // Designed carrier captures of the exact preamble tests
  typedef enum int {
    DesignNone,
    DesignPulses,
    DesignSwing
  } design_e;

  logic clk;
  logic rst_n;

  logic seq_start;
  logic [31:0] seq_arm_index;
  logic seq_stop;
  logic [253:0] cfg_code;
  logic [6:0] cfg_frame_l;
  logic cfg_frame_s16;
  logic [23:0] cfg_nco_freq;
  logic [3:0] cfg_acq_mag_shift;
  logic [2:0] cfg_acq_leak_shift;
  logic [2:0] cfg_acq_confirm;
  logic [3:0] cfg_acq_cfo_symbols;
  logic [11:0] cfg_acq_thr;
  logic [17:0] cfg_recip_p;
  logic [23:0] fe_i;
  logic [23:0] fe_q;
  logic [31:0] fe_index;
  logic [39:0] fe_time;
  logic fe_sync;
  logic fe_tag_valid;
  logic [31:0] fe_tag_index;
  logic [15:0] fe_tag_ratio;
  logic [2:0] pac_srch_valid;
  logic [83:0] pac_srch_sum;
  logic [29:0] pac_srch_pos;
  logic [31:0] pac_srch_index;

  logic [47:0] acq_mf_i;
  logic [47:0] acq_mf_q;
  logic [59:0] acq_mag;
  logic [31:0] acq_mf_index;
  logic [39:0] acq_mf_time;
  logic acq_mf_sync;
  logic acq_detect;
  logic [31:0] acq_peak_index;
  logic acq_cfo_done;
  logic [23:0] acq_cfo_freq;
  logic acq_nco_load;
  logic [23:0] acq_nco_freq;
  logic [31:0] acq_nco_index;
  logic acq_coh_start;
  logic [31:0] acq_coh_origin;
  logic acq_coh_strong;
  logic acq_srch_restart;
  logic [31:0] acq_srch_origin;
  logic acq_testing;

  trn_acq dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_start          (seq_start),
      .seq_arm_index      (seq_arm_index),
      .seq_stop           (seq_stop),
      .cfg_code           (cfg_code),
      .cfg_frame_l        (cfg_frame_l),
      .cfg_frame_s16      (cfg_frame_s16),
      .cfg_nco_freq       (cfg_nco_freq),
      .cfg_acq_mag_shift  (cfg_acq_mag_shift),
      .cfg_acq_leak_shift (cfg_acq_leak_shift),
      .cfg_acq_confirm    (cfg_acq_confirm),
      .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
      .cfg_acq_thr        (cfg_acq_thr),
      .cfg_recip_p        (cfg_recip_p),
      .fe_i               (fe_i),
      .fe_q               (fe_q),
      .fe_index           (fe_index),
      .fe_time            (fe_time),
      .fe_sync            (fe_sync),
      .fe_tag_valid       (fe_tag_valid),
      .fe_tag_index       (fe_tag_index),
      .fe_tag_ratio       (fe_tag_ratio),
      .pac_srch_valid     (pac_srch_valid),
      .pac_srch_sum       (pac_srch_sum),
      .pac_srch_pos       (pac_srch_pos),
      .pac_srch_index     (pac_srch_index),
      .acq_mf_i           (acq_mf_i),
      .acq_mf_q           (acq_mf_q),
      .acq_mag            (acq_mag),
      .acq_mf_index       (acq_mf_index),
      .acq_mf_time        (acq_mf_time),
      .acq_mf_sync        (acq_mf_sync),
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
      .acq_srch_restart   (acq_srch_restart),
      .acq_srch_origin    (acq_srch_origin),
      .acq_testing        (acq_testing)
  );

  // Sample history by index
  int hist_i[HistoryDepth];
  int hist_q[HistoryDepth];

  // Input history by cycle, for the index and time checks
  logic [31:0] index_at[HistoryCycles];
  logic [39:0] time_at[HistoryCycles];
  logic sync_at[HistoryCycles];

  // Expected magnitudes by index, for the returned sums
  int mag_at[HistoryDepth];

  // Attempt seen by the checker
  bit attempt_on;
  logic [31:0] open_index;
  int code_chip[TRN_L_MAX];
  int code_length;
  int spread;
  int mag_shift;

  // Previous attempt, to explain outputs at the attempt edges
  bit previous_on;
  logic [31:0] previous_open;
  int previous_chip[TRN_L_MAX];
  int previous_length;
  int previous_spread;
  int previous_shift;
  int previous_matches;

  // Detection test settings
  bit trace_on;
  bit detect_on;
  bit detect_next;
  int detect_p;
  int detect_leak;
  int detect_k;
  int detect_confirm;
  int detect_symbols;
  int detect_symbols_field;
  int detect_thr;
  int detect_recip;
  int detect_nco;
  int detect_peak_pass;
  int detect_position;
  int detect_step;
  int detect_tie;
  int detect_jump;
  int detect_cluster;
  int detect_cluster_level;
  int detect_wobble[64];
  int detect_tag_pass[2];
  int detect_tag_up[2];
  int detect_tag_sent;
  int angle_step[15];

  // Up step placed against the origin of the first restart
  bit near_tag_on;
  int near_tag_delta;
  bit near_tag_armed;
  bit tag_at_start;
  logic [31:0] near_tag_index;

  // Search sums returned by the bench
  sums_e sums_mode;
  int sum_lag;
  bit search_on;
  bit sums_hold;
  logic [31:0] search_end;
  logic [31:0] search_origin;
  bit origin_pending;
  logic [31:0] origin_next;
  int search_sum[TRN_P_MAX];

  // Frame stimulus
  int segment_count;
  segment_e segment_kind[4];
  logic [31:0] segment_begin[4];
  int segment_length[4];
  int segment_amplitude[4];
  real segment_frequency[4];
  int noise_level;
  int pattern_i[TRN_P_MAX];
  int pattern_q[TRN_P_MAX];
  // Designed quarter sums by symbol parity at the newest taps of quarters 3 and 2, and the
  // symbol swing of a periodic pattern, from the first candidate on
  design_e design_kind;
  bit anchor_on;
  logic [31:0] anchor_peak;
  int design_taps;
  int design_q3_i[2];
  int design_q3_q[2];
  int design_q2_i[2];
  int design_q2_q[2];
  real design_swing;

  // Threshold table, read from the specification
  int thr_table[8][64];

  // Detector model
  longint detector_sum;
  longint detector_floor;
  longint detector_floor_before;
  longint detector_max;
  logic [31:0] detector_best_index;
  int detector_best_position;
  int detector_previous_position;
  int detector_pass;
  int detector_count;
  detector_e detector_state;
  bit search_hold;
  logic [31:0] hold_origin;
  bit step_pending;
  logic [31:0] step_first;
  logic [31:0] step_restart;
  logic [31:0] expect_peak;
  logic [31:0] carrier_last;
  logic [31:0] expect_restart;
  bit restart_expected;
  longint restart_cycle;
  bit request_valid;
  longint request_cycle;
  logic [31:0] request_peak;
  int request_position;
  logic [31:0] request_origin;
  bit request_strong;
  int candidate_position;
  bit candidate_strong;
  longint candidate_cycle;
  logic [23:0] expect_frequency;
  logic [31:0] expect_nco_index;
  logic [31:0] expect_origin;
  bit outcome_ready;
  bit outcome_pass;
  longint outcome_due;
  longint outcome_start;
  int model_candidates;
  int model_failures;
  int model_replacements;
  int model_near;
  int model_weak;
  int model_retakes;
  int model_near_limit;
  longint model_first_energy;
  bit model_late_seen;
  longint model_late_gap;
  bit model_late_far;

  // Far crossing placed against the acq_detect cycle, and the lead of an attempt end on a
  // confirmed crossing
  bit late_on;
  int late_pass;
  int late_level;
  int clear_lead;

  // Events seen at the ports
  int testing_errors;
  int detect_events;
  longint detect_cycle;
  int carrier_events;
  int restart_events;
  logic [31:0] restart_value;
  logic [31:0] peak_value;

  // Attempt being set up by the driver
  int next_chip[TRN_L_MAX];
  int next_length;
  int next_spread;
  int next_shift;
  logic [253:0] next_code;

  longint cycle;
  longint reset_cycle;
  longint start_cycle;
  longint stop_cycle;
  int seed;
  string spec_path;
  stim_e stim;
  int impulse_lane;
  int impulse_gap;
  int sparse_percent;
  logic [31:0] preamble_phase;

  // Results per test
  string test_name;
  int test_errors;
  int test_checks;
  int total_failed;
  int edge_errors;
  int edge_checks;
  int value_outputs;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL unit_mf_watchdog cycle limit %0d reached in %s", CycleLimit, test_name);
      $finish;
    end
  end

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Record one check, the cycle after seq_start or seq_stop in its own test
  function automatic void check(bit ok, string what);
    if (cycle == start_cycle + 1 || cycle == stop_cycle + 1) begin
      edge_checks++;
      if (!ok) begin
        edge_errors++;
        if (edge_errors <= 12) $display("mf:   mismatch at cycle %0d: %s", cycle, what);
      end
    end else begin
      test_checks++;
      if (!ok) begin
        test_errors++;
        if (test_errors <= 12)
          $display("mf:   mismatch in %s at cycle %0d: %s", test_name, cycle, what);
      end
    end
  endfunction

  task automatic test_begin(string name);
    test_name = name;
    test_errors = 0;
    test_checks = 0;
    value_outputs = 0;
    $display("mf: test %s at cycle %0d, index %h", name, cycle, fe_index);
  endtask

  task automatic test_end();
    if (test_errors == 0 && test_checks > 0) begin
      $display("PASS %s (%0d checks, %0d filter outputs)", test_name, test_checks, value_outputs);
    end else begin
      $display("FAIL %s (%0d of %0d checks failed)", test_name, test_errors, test_checks);
      total_failed++;
    end
  endtask

  // Draw one ternary code and encode it
  task automatic draw_code(int length, int kind);
    for (int word = 0; word < 8; word++) next_code[32*word+:30] = 30'($urandom());
    next_code[253:240] = 14'($urandom());
    for (int j = 0; j < length; j++) begin
      case (kind)
        1: next_chip[j] = 1;
        2: next_chip[j] = -1;
        3: next_chip[j] = (j % 2 == 0) ? 1 : -1;
        default: next_chip[j] = rand_range(-1, 1);
      endcase
      case (next_chip[j])
        1: next_code[2*j+:2] = TRN_TERN_PLUS;
        -1: next_code[2*j+:2] = TRN_TERN_MINUS;
        default: next_code[2*j+:2] = $urandom_range(1) ? 2'b10 : TRN_TERN_ZERO;
      endcase
    end
    for (int j = length; j < TRN_L_MAX; j++) next_chip[j] = 0;
  endtask

  // Choose the configuration of the next attempt
  task automatic set_config(int length, bit s16, int shift, int code_kind);
    next_length = length;
    next_spread = s16 ? 16 : 4;
    next_shift  = shift;
    draw_code(length, code_kind);
  endtask

  // Drive the chosen configuration, read by the unit from the cycle after seq_start
  task automatic apply_config();
    cfg_code <= next_code;
    cfg_frame_l <= 7'(next_length);
    cfg_frame_s16 <= (next_spread == 16);
    cfg_acq_mag_shift <= 4'(next_shift);
    if (detect_next) begin
      cfg_nco_freq <= 24'(detect_nco);
      cfg_acq_leak_shift <= 3'(detect_leak);
      cfg_acq_confirm <= 3'(detect_confirm);
      cfg_acq_cfo_symbols <= 4'(detect_symbols_field);
      cfg_acq_thr <= 12'(detect_thr);
      cfg_recip_p <= 18'(detect_recip);
    end else begin
      cfg_nco_freq <= 24'($urandom());
      cfg_acq_leak_shift <= 3'($urandom());
      cfg_acq_confirm <= 3'($urandom());
      cfg_acq_cfo_symbols <= 4'($urandom());
      cfg_acq_thr <= 12'($urandom());
      cfg_recip_p <= 18'($urandom());
    end
  endtask

  // Pick one derotated sample
  function automatic int draw_sample(logic [31:0] index, bit quadrature);
    int value;
    int offset;
    case (stim)
      StimRandom: value = rand_range(-128, 127);
      StimExtreme: begin
        case ($urandom_range(
            3
        ))
          0: value = -128;
          1: value = -127;
          2: value = 127;
          default: value = quadrature ? -127 : 127;
        endcase
      end
      StimPreamble: begin
        // Send the code itself, one chip every S samples of two
        offset = int'((index - preamble_phase) % 32'(2 * spread * code_length));
        if (offset % (2 * spread) == 0) begin
          value = 127 * code_chip[offset/(2*spread)];
          if (quadrature) value = -value;
        end else begin
          value = 0;
        end
      end
      StimImpulse: begin
        if (index % 3 == 32'(impulse_lane) && (index / 3) % 32'(impulse_gap) == 0) begin
          value = quadrature ? -127 : 127;
        end else begin
          value = 0;
        end
      end
      StimSparse: value = (rand_range(0, 99) < sparse_percent) ? rand_range(-128, 127) : 0;
      default: value = 0;
    endcase
    return value;
  endfunction

  // Split a quarter sum over the taps that carry it
  function automatic int design_share(int value, int tap);
    return (value * (tap + 1)) / design_taps - (value * tap) / design_taps;
  endfunction

  // Place the designed quarter sums of captures 2 to 16 at the newest taps of quarters 3 and 2
  task automatic design_sample(logic [31:0] index, output int value_i, output int value_q);
    int period;
    int from_anchor;
    int symbol;
    int before_tap;
    int tap;
    int second;
    int parity;
    value_i = 0;
    value_q = 0;
    period = 2 * spread * code_length;
    second = code_length / 4;
    from_anchor = int'($signed(index - anchor_peak));
    if (from_anchor <= period) return;
    symbol = (from_anchor + period - 1) / period;
    before_tap = symbol * period - from_anchor;
    if (symbol > 16 || before_tap % (2 * spread) != 0) return;
    tap = before_tap / (2 * spread);
    parity = symbol % 2;
    if (tap < design_taps) begin
      value_i = code_chip[code_length-1-tap] * design_share(design_q3_i[parity], tap);
      value_q = code_chip[code_length-1-tap] * design_share(design_q3_q[parity], tap);
    end else if (tap >= second && tap < second + design_taps) begin
      value_i = code_chip[code_length-1-tap] * design_share(design_q2_i[parity], tap - second);
      value_q = code_chip[code_length-1-tap] * design_share(design_q2_q[parity], tap - second);
    end
  endtask

  // Draw one sample of the frame stimulus, signal segments over noise
  task automatic frame_sample(logic [31:0] index, output int value_i, output int value_q);
    real signal_i;
    real signal_q;
    real swing;
    real phase;
    int  offset;
    int  period;
    int  real_part;
    int  imag_part;
    int  from_anchor;
    int  symbol;
    signal_i = 0.0;
    signal_q = 0.0;
    period   = 2 * spread * code_length;
    for (int segment = 0; segment < segment_count; segment++) begin
      offset = int'($signed(index - segment_begin[segment]));
      if (offset < 0 || offset >= segment_length[segment]) continue;
      real_part = 0;
      imag_part = 0;
      case (segment_kind[segment])
        SegPeriodic: begin
          real_part = pattern_i[offset%period];
          imag_part = pattern_q[offset%period];

          // Scale the symbols of even carrier captures by 1 + r and the odd ones by 1 - r, each
          // symbol ending between the pulse filter of its capture and the filter span of the next
          if (design_kind == DesignSwing && anchor_on) begin
            from_anchor = int'($signed(index - anchor_peak)) - 3 - (2 * spread - 3) / 2;
            symbol = (from_anchor >= 0) ? from_anchor / period + 1 : 0;
            swing = (symbol % 2 == 0) ? 1.0 + design_swing : 1.0 - design_swing;
            real_part = $rtoi($floor(real'(real_part) * swing + 0.5));
            imag_part = $rtoi($floor(real'(imag_part) * swing + 0.5));
          end
        end
        SegPreamble: begin
          if (offset % (2 * spread) == 0)
            real_part = segment_amplitude[segment] * code_chip[(offset%period)/(2*spread)];
        end
        SegDesign: begin
          if (anchor_on) design_sample(index, real_part, imag_part);
        end
        default: begin
          if (offset % 16 == 0)
            real_part = $urandom_range(
                1
            ) ? segment_amplitude[segment] : -segment_amplitude[segment];
        end
      endcase
      phase = 6.283185307179586 * segment_frequency[segment] * real'(offset);
      signal_i += real'(real_part) * $cos(phase) - real'(imag_part) * $sin(phase);
      signal_q += real'(real_part) * $sin(phase) + real'(imag_part) * $cos(phase);
    end
    value_i = $rtoi(signal_i + ((signal_i >= 0.0) ? 0.5 : -0.5));
    value_q = $rtoi(signal_q + ((signal_q >= 0.0) ? 0.5 : -0.5));
    value_i += rand_range(-noise_level, noise_level) + rand_range(-noise_level, noise_level);
    value_q += rand_range(-noise_level, noise_level) + rand_range(-noise_level, noise_level);
    value_i = (value_i > 127) ? 127 : (value_i < -128) ? -128 : value_i;
    value_q = (value_q > 127) ? 127 : (value_q < -128) ? -128 : value_q;
  endtask

  // Compute the ternary filter output of one index
  task automatic filter_output(logic [31:0] index, output int y_i, output int y_q);
    logic [31:0] sample;
    y_i = 0;
    y_q = 0;
    for (int j = 0; j < code_length; j++) begin
      sample = index - 32'(2 * spread * (code_length - 1 - j));
      y_i += code_chip[j] * hist_i[sample[15:0]];
      y_q += code_chip[j] * hist_q[sample[15:0]];
    end
  endtask

  // Output as it leaves the unit, zero before the attempt opens
  task automatic port_output(logic [31:0] index, output int u_i, output int u_q);
    if (attempt_on && $signed(index - open_index) >= 0) begin
      filter_output(index, u_i, u_q);
    end else begin
      u_i = 0;
      u_q = 0;
    end
  endtask

  // Compute the filter output and the pulse-filtered magnitude of one index
  task automatic expected_output(logic [31:0] index, output int y_i, output int y_q,
                                 output int magnitude);
    int u_i;
    int u_q;
    longint z_i;
    longint z_q;
    longint power;
    filter_output(index, y_i, y_q);
    z_i = 0;
    z_q = 0;
    for (int tap = 0; tap < 3; tap++) begin
      port_output(index - 32'(5 - tap), u_i, u_q);
      z_i += (tap == 1) ? 2 * u_i : u_i;
      z_q += (tap == 1) ? 2 * u_q : u_q;
    end
    power = z_i * z_i + z_q * z_q;
    power = power >>> mag_shift;
    magnitude = (power > longint'(MagMax)) ? MagMax : int'(power);
  endtask

  // Follow the detector over one returned element
  function automatic void detector_element(logic [31:0] index, int sum, int position);
    longint clip;
    longint threshold;
    longint gain;
    longint floor_now;
    bit crossing;
    int delta;
    bit quiet;
    bit restart;
    int reach;
    threshold = 0;
    if (detector_state == DetDone) return;
    if (sum > detector_max) begin
      detector_max = sum;
      detector_best_index = index;
      detector_best_position = position;
    end
    clip = (detector_pass >= 3) ? 16 * detector_floor_before : longint'(1) << 40;
    detector_sum += (sum > clip) ? clip : sum;
    if (position != detect_p - 1) return;

    // Decide the pass that ends here, none in a pass reached by an up step or before the restart
    crossing = 1'b0;
    quiet = step_pending && $signed(index - step_first) >= 0 &&
        $signed(index - 32'(detect_p - 1) - step_restart) < 0;
    restart = step_pending && $signed(index + 32'd1 - step_restart) >= 0;
    if (!search_hold && detector_pass >= 2 && !quiet) begin
      gain = longint'(detect_thr) * thr_table[detect_leak][(detector_pass>63)?63 : detector_pass];
      threshold = (detector_floor * gain) >>> 18;
      crossing = detector_max > threshold;
    end
    delta = (detector_best_position - detector_previous_position + detect_p) % detect_p;
    if (crossing && detector_count != 0 && (delta <= 1 || delta == detect_p - 1)) begin
      detector_count++;
    end else if (crossing) begin
      detector_count = 1;
    end else begin
      detector_count = 0;
    end
    if (crossing) detector_previous_position = detector_best_position;
    floor_now = (detector_sum * detect_recip) >>> 24;
    if (floor_now < 64) floor_now = 64;
    if (trace_on || crossing || (quiet && !search_hold)) begin
      $display("mf:   model: pass %0d floor %0d threshold %0d max %0d at %0d, count %0d%s",
               detector_pass, floor_now, threshold, detector_max, detector_best_position,
               detector_count, quiet ? ", quiet" : "");
    end

    // Place an up step against the restart origin that the next pass end would give
    if (near_tag_on && crossing && detector_count == detect_confirm &&
        detector_state == DetSearch) begin
      reach = (detect_p >= 256) ? detect_p : 2 * detect_p;
      near_tag_on = 1'b0;
      near_tag_armed = 1'b1;
      near_tag_index = index + 32'(detect_p + 1 + reach + near_tag_delta) -
          32'(2 * spread * (code_length - 1) + 5);
      $display("mf:   model: up step armed at %h for the restart origin %h", near_tag_index,
               index + 32'(detect_p + 1 + reach));
    end

    // Ask for a candidate at the centre of the pulse filter, decided with the test state of its cycle
    if (crossing && detector_count >= detect_confirm + 1) begin
      reach = (detect_p >= 256) ? detect_p : 2 * detect_p;
      request_valid = 1'b1;
      request_cycle = cycle + CandidateLatency;
      request_peak = detector_best_index - 32'd4;
      request_position = detector_best_position;
      request_origin = index + 32'd1 + 32'(reach);
      request_strong = detector_max >= StrongFactor * floor_now;
    end

    // Keep the floors of this pass and the one before
    detector_floor_before = detector_floor;
    detector_floor = floor_now;
    detector_sum = 0;
    detector_max = -1;
    detector_pass++;
    if (restart) begin
      step_pending  = 1'b0;
      detector_pass = 1;
      $display("mf:   model: restart after the gain step, next pass is pass 1");
    end

    // Search again from the restart origin with a fresh pass count
    if (search_hold && $signed(index + 32'd1 - hold_origin) >= 0) begin
      search_hold = 1'b0;
      detector_pass = 1;
      detector_count = 0;
      $display("mf:   model: search restarts at %h, next pass is pass 1", index + 32'd1);
    end
  endfunction

  // Circular distance of two positions above the span both ways
  function automatic bit far_apart(int position, int other);
    int delta;
    delta = (position - other + detect_p) % detect_p;
    return delta > Span && delta < detect_p - Span;
  endfunction

  // Last cycle under test of the candidate, once its outcome is known
  function automatic longint last_test_cycle();
    return outcome_pass ? outcome_due - 1 : outcome_due;
  endfunction

  // Take or leave the candidate asked for in this cycle
  function automatic void resolve_request();
    bit under;
    bit passed;
    int count_before;
    if (!request_valid || cycle != request_cycle) return;
    request_valid = 1'b0;

    // Note the cycle of the request against acq_detect of a candidate that passes
    if (detector_state == DetCandidate && outcome_ready && outcome_pass && !model_late_seen) begin
      model_late_seen = 1'b1;
      model_late_gap  = cycle - (outcome_due - 1);
      model_late_far  = far_apart(request_position, candidate_position);
    end
    passed = detector_state == DetDone ||
        (outcome_ready && outcome_pass && cycle >= outcome_due - 1);
    under = detector_state == DetCandidate && (!outcome_ready || cycle <= last_test_cycle());
    if (passed) begin
      $display("mf:   model: crossing at %0d confirmed %0d cycles after acq_detect, no candidate",
               request_position, cycle - (outcome_due - 1));
      return;
    end
    if (under && !far_apart(request_position, candidate_position)) begin
      model_near++;
      $display("mf:   model: crossing at %0d near the candidate at %0d left alone, count %0d",
               request_position, candidate_position, detector_count);
      return;
    end
    if (under) model_replacements++;

    // Count a candidate taken with the confirmations kept through the test before it
    count_before = detector_count;
    if (!under && detector_count > detect_confirm + 1) model_retakes++;
    model_candidates++;
    detector_state = DetCandidate;
    candidate_cycle = cycle;
    candidate_position = request_position;
    candidate_strong = request_strong;
    if (!request_strong) model_weak++;
    expect_peak = request_peak;
    carrier_last = expect_peak + 32'((detect_symbols + 1) * detect_p);
    outcome_ready = 1'b0;
    search_hold = 1'b1;
    hold_origin = request_origin;
    detector_count = 0;
    restart_expected = 1'b1;
    restart_cycle = cycle + 1;
    expect_restart = request_origin;
    $display(
        "mf:   model: candidate %0d %0s, %0s, count %0d, peak index %h (position %0d), restart origin %h",
        model_candidates, under ? "replaces the one under test" : "found",
        request_strong ? "strong" : "weak", count_before, expect_peak, request_position,
        expect_restart);
    if (design_kind != DesignNone && !anchor_on) begin
      anchor_on   = 1'b1;
      anchor_peak = expect_peak;
    end
  endfunction

  // Vectoring CORDIC in units of 2^-16 turn, with x after the last iteration
  function automatic int vector_angle(longint x_in, longint y_in, output longint x_out);
    longint x;
    longint y;
    longint z;
    longint x_next;
    if (x_in < 0) begin
      x = -x_in;
      y = -y_in;
      z = -32768;
    end else begin
      x = x_in;
      y = y_in;
      z = 0;
    end
    for (int i = 0; i < 15; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + angle_step[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - angle_step[i];
      end
      x = x_next;
    end
    x_out = x;
    return int'($signed(16'(z)));
  endfunction

  // Quarter sums of one filter output
  task automatic quarter_sums(logic [31:0] index, output longint quarter_i[4],
                              output longint quarter_q[4]);
    logic [31:0] sample;
    int quarter;
    for (int m = 0; m < 4; m++) begin
      quarter_i[m] = 0;
      quarter_q[m] = 0;
    end
    for (int j = 0; j < code_length; j++) begin
      quarter = 0;
      for (int m = 1; m < 4; m++) if (j >= (m * code_length + 3) / 4) quarter++;
      sample = index - 32'(2 * spread * (code_length - 1 - j));
      quarter_i[quarter] += code_chip[j] * hist_i[sample[15:0]];
      quarter_q[quarter] += code_chip[j] * hist_q[sample[15:0]];
    end
  endtask

  // Frequency from the pulse-filtered symbol products at lags 1, 2, 4 and 8, each unwrapped by
  // the lag before, and the two sides of the preamble test
  task automatic lag_frequency(output longint frequency, output longint magnitude_sum,
                               output longint energy_sum);
    longint out_i[16];
    longint out_q[16];
    longint quarter_i[4];
    longint quarter_q[4];
    longint z_re;
    longint z_im;
    longint energy;
    longint x_last;
    longint unwrapped;
    longint error;
    int angle;
    int lag_shift;
    for (int i = 2; i <= detect_symbols + 1; i++) begin
      out_i[i] = 0;
      out_q[i] = 0;
      for (int k = -1; k <= 1; k++) begin
        quarter_sums(expect_peak + 32'(i * detect_p + k), quarter_i, quarter_q);
        out_i[i] += (k == 0 ? 2 : 1) * (quarter_i[0] + quarter_i[1] + quarter_i[2] + quarter_i[3]);
        out_q[i] += (k == 0 ? 2 : 1) * (quarter_q[0] + quarter_q[1] + quarter_q[2] + quarter_q[3]);
      end
      out_i[i] = out_i[i] >>> 2;
      out_q[i] = out_q[i] >>> 2;
    end
    unwrapped = 0;
    lag_shift = 0;
    magnitude_sum = 0;
    energy_sum = 0;
    for (int lag = 1; lag <= 8 && lag <= detect_symbols - 1; lag = lag * 2) begin
      z_re   = 0;
      z_im   = 0;
      energy = 0;
      for (int i = 2 + lag; i <= detect_symbols + 1; i++) begin
        z_re += out_i[i] * out_i[i-lag] + out_q[i] * out_q[i-lag];
        z_im += out_q[i] * out_i[i-lag] - out_i[i] * out_q[i-lag];
        energy += out_i[i] * out_i[i] + out_q[i] * out_q[i];
        energy += out_i[i-lag] * out_i[i-lag] + out_q[i-lag] * out_q[i-lag];
      end
      angle = vector_angle(z_re, z_im, x_last);
      magnitude_sum += x_last;
      energy_sum += energy;
      if (lag == 1) begin
        unwrapped = angle;
      end else begin
        error = 2 * unwrapped - angle;
        unwrapped = angle + ((error + 32768) >>> 16) * 65536;
        lag_shift++;
      end
    end
    frequency = (unwrapped * detect_recip) >>> (16 + lag_shift);
  endtask

  // Carrier word, NCO load index, coherent origin and preamble test of the candidate
  task automatic expected_carrier();
    longint quarter_i[4];
    longint quarter_q[4];
    longint zq_re;
    longint zq_im;
    longint quarter_x;
    longint quarter_energy;
    longint frequency;
    longint magnitude_sum;
    longint energy_sum;
    int quarter_angle;
    logic [31:0] start;

    // Sum the quarter products and their energy over the captures, used up to N = 4
    zq_re = 0;
    zq_im = 0;
    quarter_energy = 0;
    for (int i = 2; i <= detect_symbols + 1 && detect_symbols <= 4; i++) begin
      quarter_sums(expect_peak + 32'(i * detect_p), quarter_i, quarter_q);
      for (int m = 0; m < 3; m++) begin
        zq_re += quarter_i[m+1] * quarter_i[m] + quarter_q[m+1] * quarter_q[m];
        zq_im += quarter_q[m+1] * quarter_i[m] - quarter_i[m+1] * quarter_q[m];
        quarter_energy += quarter_i[m+1] * quarter_i[m+1] + quarter_q[m+1] * quarter_q[m+1] +
            quarter_i[m] * quarter_i[m] + quarter_q[m] * quarter_q[m];
      end
    end
    quarter_angle = vector_angle(zq_re, zq_im, quarter_x);

    // Take the quarter estimate for one symbol, the lag products for more
    if (detect_symbols == 1) begin
      frequency = (4 * longint'(quarter_angle) * detect_recip) >>> 16;
      magnitude_sum = quarter_x;
      energy_sum = quarter_energy;
    end else begin
      lag_frequency(frequency, magnitude_sum, energy_sum);
      if (detect_symbols <= 4) begin
        magnitude_sum += quarter_x;
        energy_sum += quarter_energy;
      end
    end

    // Test a strong candidate, pass a weak one as it is
    outcome_pass = !candidate_strong || (energy_sum >= PreEnergyFloor &&
        512 * magnitude_sum >= longint'(TRN_ACQ_PRE_RATIO) * energy_sum);
    if (model_candidates == 1) model_first_energy = energy_sum;

    // Count the tests above the floor decided within 1% of the limit
    if (candidate_strong && energy_sum >= PreEnergyFloor &&
        100 * 512 * magnitude_sum >= 99 * longint'(TRN_ACQ_PRE_RATIO) * energy_sum &&
        100 * 512 * magnitude_sum <= 101 * longint'(TRN_ACQ_PRE_RATIO) * energy_sum) begin
      model_near_limit++;
    end
    expect_frequency = 24'(longint'(detect_nco) + frequency);
    expect_nco_index = carrier_last + 32'(TRN_NCO_LEAD);
    start = expect_peak - 32'(detect_p / 4);
    expect_origin = start;
    while ($signed(
        expect_origin - (expect_nco_index + 32'(detect_p))
    ) < 0) begin
      expect_origin = expect_origin + 32'(detect_p);
    end
    $display(
        "mf:   model: carrier frequency %h, origin %h, preamble test %0d / %0d (ratio %.3f, energy %0d) %0s",
        expect_frequency, expect_origin, 512 * magnitude_sum,
        longint'(TRN_ACQ_PRE_RATIO) * energy_sum,
        (energy_sum == 0) ? 0.0 : 2.0 * real'(magnitude_sum) / 1.64676 / real'(energy_sum),
        energy_sum,
        !candidate_strong ? "passes untested" : outcome_pass ? "passes" : (energy_sum < PreEnergyFloor) ? "fails below the energy floor" : "fails");
  endtask

  // Cycles from output t[N+1] in a lane of acq_mf_i to acq_detect
  function automatic int event_latency(int lane);
    int cycles;
    if (detect_symbols == 1) return QuarterLatency;
    cycles = (detect_symbols >= 9) ? FourLagLatency : (detect_symbols >= 5) ? ThreeLagLatency :
        (detect_symbols >= 3) ? TwoLagLatency : OneLagLatency;
    return cycles - ((lane == 2) ? 0 : 1);
  endfunction

  // Check detection, carrier, restart and test events against the model
  task automatic check_detection();
    bit carrier_event;
    bit testing;

    // End the test of a candidate after its last cycle under test
    if (detector_state == DetCandidate && outcome_ready && cycle > last_test_cycle()) begin
      if (outcome_pass) begin
        detector_state = DetDone;
        check(detect_events == 1, "acq_detect missing");
      end else begin
        detector_state = DetSearch;
        model_failures++;
      end
    end

    // Check the level of acq_testing, high through the cycle of a replacement, then take or leave
    // the candidate of this cycle
    testing = detector_state == DetCandidate && cycle > candidate_cycle &&
        (!outcome_ready || cycle <= last_test_cycle());
    resolve_request();
    if (acq_testing != testing) begin
      testing_errors++;
      if (testing_errors <= 4) begin
        check(1'b0, $sformatf("acq_testing %0d, expected %0d", acq_testing, testing));
      end
    end else begin
      check(1'b1, "acq_testing");
    end

    // Form the outcome of the candidate once t[N+1] is on acq_mf_i
    if (detector_state == DetCandidate && !outcome_ready && $signed(
            acq_mf_index - carrier_last
        ) <= 0 && $signed(
            acq_mf_index + 32'(2) - carrier_last
        ) >= 0) begin
      expected_carrier();
      outcome_ready = 1'b1;
      outcome_start = cycle;
      outcome_due   = cycle + 1 + event_latency(int'(carrier_last - acq_mf_index));
    end

    // Check a restart and act on it as the accumulator does
    if (acq_srch_restart) begin
      restart_events++;
      check(restart_expected && cycle == restart_cycle && acq_srch_origin == expect_restart,
            $sformatf(
            "acq_srch_restart origin %h, expected %0s %h in this cycle",
            acq_srch_origin,
            (restart_expected && cycle == restart_cycle) ? "" : "none",
            expect_restart
            ));
      $display("mf:   acq_srch_restart to %h, %0d cycles ahead of its origin", acq_srch_origin,
               $signed(acq_srch_origin - acq_mf_index) / 3);
      check(!acq_detect && !acq_cfo_done && !acq_nco_load && !acq_coh_start,
            "acq_srch_restart with a detection or carrier event");
      check($signed(acq_srch_origin - acq_mf_index) >= 3 * RestartLead, $sformatf(
            "acq_srch_restart %0d samples before its origin, expected at least %0d",
            $signed(
                acq_srch_origin - acq_mf_index
            ),
            3 * RestartLead
            ));
      restart_expected = 1'b0;
      origin_pending = 1'b1;
      origin_next = acq_srch_origin;
      restart_value = acq_srch_origin;
    end else if (restart_events > 0) begin
      check(acq_srch_origin == restart_value, "acq_srch_origin changed between restarts");
    end
    if (restart_expected && cycle > restart_cycle) begin
      check(1'b0, "acq_srch_restart missing");
      restart_expected = 1'b0;
    end

    // Check the detection one cycle ahead of the carrier events
    if (acq_detect) begin
      detect_events++;
      check(outcome_ready && outcome_pass && detect_events == 1 && acq_peak_index == expect_peak,
            $sformatf(
            "acq_detect peak %h, expected %0s %h",
            acq_peak_index,
            (outcome_ready && outcome_pass) ? "" : "none",
            expect_peak
            ));
      $display("mf:   acq_detect at %h, %0d cycles after t[N+1]", acq_peak_index,
               cycle - outcome_start);
      check(!outcome_ready || cycle + 1 == outcome_due, $sformatf(
            "acq_detect %0d cycles after t[N+1], expected %0d",
            cycle - outcome_start,
            outcome_due - 1 - outcome_start
            ));
      detect_cycle = cycle;
      peak_value   = acq_peak_index;
    end else if (detect_events > 0) begin
      check(acq_peak_index == peak_value, "acq_peak_index changed after acq_detect");
    end
    carrier_event = acq_cfo_done || acq_nco_load || acq_coh_start;
    if (detect_events == 1 && cycle == detect_cycle + 1) begin
      check(carrier_event, "no carrier events in the cycle after acq_detect");
    end
    if (carrier_event) begin
      carrier_events++;
      check(
          detect_events == 1 && cycle == detect_cycle + 1 && carrier_events == 1 &&
              acq_cfo_done && acq_nco_load && acq_coh_start,
          "carrier events apart, repeated or not one cycle after acq_detect");
      check(
          acq_cfo_freq == expect_frequency && acq_nco_freq == expect_frequency &&
            acq_nco_index == expect_nco_index && acq_coh_origin == expect_origin &&
            acq_coh_strong == candidate_strong,
          $sformatf(
          "carrier freq %h/%h index %h origin %h strong %0d, expected %h index %h origin %h strong %0d",
          acq_cfo_freq,
          acq_nco_freq,
          acq_nco_index,
          acq_coh_origin,
          acq_coh_strong,
          expect_frequency,
          expect_nco_index,
          expect_origin,
          candidate_strong
          ));
      check(!outcome_ready || cycle == outcome_due, $sformatf(
            "carrier events %0d cycles after t[N+1], expected %0d",
            cycle - outcome_start,
            outcome_due - outcome_start
            ));
    end
    if (acq_coh_start && search_on) begin
      search_on  = 1'b0;
      search_end = acq_mf_index + 32'(TRN_LANES);
    end
  endtask

  // Keep the attempt that ends
  function automatic void save_previous();
    previous_on = attempt_on;
    previous_open = open_index;
    previous_length = code_length;
    previous_spread = spread;
    previous_shift = mag_shift;
    for (int j = 0; j < TRN_L_MAX; j++) previous_chip[j] = code_chip[j];
  endfunction

  // Compute an output as the previous attempt would have given it
  task automatic previous_output(logic [31:0] index, output int y_i, output int y_q,
                                 output int magnitude);
    int keep_chip[TRN_L_MAX];
    int keep_length;
    int keep_spread;
    int keep_shift;
    bit keep_on;
    logic [31:0] keep_open;
    keep_on = attempt_on;
    keep_open = open_index;
    attempt_on = previous_on;
    open_index = previous_open;
    keep_length = code_length;
    keep_spread = spread;
    keep_shift = mag_shift;
    for (int j = 0; j < TRN_L_MAX; j++) keep_chip[j] = code_chip[j];
    code_length = previous_length;
    spread = previous_spread;
    mag_shift = previous_shift;
    for (int j = 0; j < TRN_L_MAX; j++) code_chip[j] = previous_chip[j];
    expected_output(index, y_i, y_q, magnitude);
    if (!previous_on || $signed(index - previous_open) < 0) begin
      y_i = 0;
      y_q = 0;
      magnitude = 0;
    end
    code_length = keep_length;
    spread = keep_spread;
    mag_shift = keep_shift;
    attempt_on = keep_on;
    open_index = keep_open;
    for (int j = 0; j < TRN_L_MAX; j++) code_chip[j] = keep_chip[j];
  endtask

  // Check the outputs of the current cycle
  task automatic check_outputs();
    logic [31:0] index;
    int y_i;
    int y_q;
    int magnitude;
    int got_i;
    int got_q;
    int got_magnitude;
    bit settled;
    settled = rst_n && (cycle - reset_cycle > Latency + 1);

    // Check the index and time pipeline
    if (settled) begin
      check(acq_mf_index == index_at[(cycle-Latency)%HistoryCycles], $sformatf(
            "acq_mf_index %h, expected %h", acq_mf_index, index_at[(cycle-Latency)%HistoryCycles]));
      check(acq_mf_time == time_at[(cycle-Latency)%HistoryCycles], $sformatf(
            "acq_mf_time %h, expected %h", acq_mf_time, time_at[(cycle-Latency)%HistoryCycles]));
      check(acq_mf_sync == sync_at[(cycle-Latency)%HistoryCycles], "acq_mf_sync");
    end

    // Compare every lane with the filter or with zero
    for (int lane = 0; lane < TRN_LANES && settled; lane++) begin
      index = acq_mf_index + 32'(lane);
      if (attempt_on && $signed(index - open_index) >= 0) begin
        expected_output(index, y_i, y_q, magnitude);
        value_outputs++;
      end else begin
        y_i = 0;
        y_q = 0;
        magnitude = 0;
      end
      mag_at[index[15:0]] = magnitude;
      got_i = int'($signed(acq_mf_i[16*lane+:16]));
      got_q = int'($signed(acq_mf_q[16*lane+:16]));
      got_magnitude = int'(acq_mag[20*lane+:20]);
      if ((cycle == start_cycle + 1 || cycle == stop_cycle + 1) &&
          !(got_i == y_i && got_q == y_q && got_magnitude == magnitude)) begin
        int old_i;
        int old_q;
        int old_magnitude;
        previous_output(index, old_i, old_q, old_magnitude);
        if (got_i == old_i && got_q == old_q && got_magnitude == old_magnitude) previous_matches++;
      end
      check(got_i == y_i && got_q == y_q && got_magnitude == magnitude, $sformatf(
            "output %h lane %0d (start +%0d, stop +%0d, reset +%0d): y (%0d, %0d) mag %0d, expected (%0d, %0d) mag %0d",
            index,
            lane,
            cycle - start_cycle,
            cycle - stop_cycle,
            cycle - reset_cycle,
            got_i,
            got_q,
            got_magnitude,
            y_i,
            y_q,
            magnitude
            ));
    end

    // Expect events only from the detection test
    if (!rst_n) begin
      return;
    end else if (detect_on) begin
      if (model_armed) check_detection();
    end else begin
      check(!acq_detect && !acq_cfo_done && !acq_nco_load && !acq_coh_start && !acq_srch_restart,
            "event without search sums");
    end
  endtask

  // Return the search sums of the outputs sum_lag cycles ago
  task automatic drive_sums();
    logic [31:0] base;
    logic [31:0] index;
    logic [31:0] offset;
    longint sum;
    int position;
    int pass;
    int peak;
    int step_from_cluster;
    pac_srch_valid <= 3'd0;
    if (!(detect_on && attempt_on) || sums_hold) return;
    base = index_at[(cycle-Latency-sum_lag)%HistoryCycles];
    pac_srch_index <= base;
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      index = base + 32'(lane);
      if ($signed(index - open_index) < 0) continue;
      if (!search_on && $signed(index - search_end) >= 0) continue;

      // Move to the restart origin from its own output on
      if (origin_pending && $signed(index - origin_next) >= 0) begin
        search_origin  = origin_next;
        origin_pending = 1'b0;
      end
      offset = index - search_origin;
      position = int'(offset % 32'(detect_p));
      pass = int'(offset / 32'(detect_p)) + 1;

      // Accumulate the magnitudes as the accumulator does, pass 1 writes them unread
      if (sums_mode == SumsAccumulated) begin
        if (pass == 1) begin
          sum = mag_at[index[15:0]];
        end else begin
          sum = longint'(search_sum[position]) - longint'(search_sum[position] >> detect_k) +
              longint'(mag_at[index[15:0]]);
          if (sum > SumMax) sum = SumMax;
        end
        search_sum[position] = int'(sum);

        // Noise, a cluster of strong sums held below the threshold, and a peak that grows and
        // moves by the jump after the first candidate
      end else begin
        sum = 1000 + rand_range(0, 100);
        step_from_cluster = (position - detect_cluster + detect_p) % detect_p;
        if (step_from_cluster < 6) sum = detect_cluster_level + rand_range(0, 50);

        // Send the far crossing only in the passes that confirm it, once the first restart holds
        if (late_on && model_candidates > 0) begin
          if (restart_events == 1 && !origin_pending && pass >= late_pass - detect_confirm &&
              pass <= late_pass && position == (detect_position + detect_jump) % detect_p) begin
            sum = late_level;
          end
        end else if (pass >= detect_peak_pass) begin
          peak = (detect_position + detect_wobble[(pass > 63) ? 63 : pass] +
                  ((model_candidates > 0) ? detect_jump : 0) + detect_p) % detect_p;
          if (position == peak || (detect_tie != 0 && position == (peak + detect_tie) % detect_p)) begin
            sum = 1000 + longint'(detect_step) * (pass - detect_peak_pass + 1);
            if (sum > SumMax) sum = SumMax;
          end
        end
      end
      pac_srch_valid[lane] <= 1'b1;
      pac_srch_sum[28*lane+:28] <= 28'(sum);
      pac_srch_pos[10*lane+:10] <= 10'(position);
      detector_element(index, int'(sum), position);
    end
  endtask

  // Send the gain tags of the detection test well ahead of their samples
  task automatic drive_tag(logic [31:0] index);
    logic [31:0] tag;
    logic [31:0] restart;
    int offset;
    int number;
    bit up;
    fe_tag_valid <= 1'b0;
    if (!(detect_on && attempt_on)) return;

    // Send the up step near the restart origin 40 cycles ahead of its output
    if (near_tag_armed) begin
      if ($signed(near_tag_index - index) > 120) return;
      check($signed(near_tag_index - index) >= 36, "bench: up step sent too late for its output");
      near_tag_armed = 1'b0;
      tag = near_tag_index;
      up = 1'b1;
    end else begin
      number = detect_tag_sent;
      if (number >= 2 || detect_tag_pass[number] == 0) return;
      offset = int'($signed(index - open_index));
      if (offset < (detect_tag_pass[number] - 1) * detect_p - 200 && !tag_at_start) return;
      tag_at_start = 1'b0;
      tag = index + 32'(3 * rand_range(20, 60));
      up = detect_tag_up[number];
      detect_tag_sent++;
    end
    fe_tag_valid <= 1'b1;
    fe_tag_index <= tag;
    fe_tag_ratio <= up ? 16'(rand_range(16385, 65535)) : 16'(rand_range(0, 16384));
    restart = tag + 32'(2 * spread * (code_length - 1) + 5);
    $display("mf:   tag %0s at %h, restart at %h, %0d cycles after seq_start", up ? "up" : "down",
             tag, restart, cycle - start_cycle);
    if (up && detector_state != DetDone && $signed(restart - open_index) > 0) begin
      if (!step_pending) step_first = tag + 32'd3;
      step_pending = 1'b1;
      step_restart = restart;
    end
  endtask

  // Drive the front end stream for the next edge
  task automatic drive_inputs();
    logic [31:0] index;
    int value_i;
    int value_q;
    index = fe_index + 32'(TRN_LANES);
    fe_index <= index;
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      if (stim == StimFrame) begin
        frame_sample(index + 32'(lane), value_i, value_q);
      end else begin
        value_i = draw_sample(index + 32'(lane), 1'b0);
        value_q = draw_sample(index + 32'(lane), 1'b1);
      end
      fe_i[8*lane+:8] <= 8'(value_i);
      fe_q[8*lane+:8] <= 8'(value_q);
      hist_i[16'(index+32'(lane))] = value_i;
      hist_q[16'(index+32'(lane))] = value_q;
    end
    index_at[cycle%HistoryCycles] = index;
    if ($urandom_range(63) == 0) begin
      sync_at[cycle%HistoryCycles] = 1'b1;
      time_at[cycle%HistoryCycles] = {8'($urandom()), $urandom()};
    end else begin
      sync_at[cycle%HistoryCycles] = 1'b0;
      time_at[cycle%HistoryCycles] = fe_time + 40'(TRN_TIME_STEP);
    end
    fe_sync <= sync_at[cycle%HistoryCycles];
    fe_time <= time_at[cycle%HistoryCycles];
    drive_tag(index);
    drive_sums();
  endtask

  // Run every cycle from one process, the tests act after cycle_done
  event cycle_done;
  bit driver_on;
  bit model_armed;
  bit take_attempt;
  bit take_stop;
  logic [31:0] pending_arm;
  always @(negedge clk) begin
    if (driver_on) begin
      if (take_attempt) begin
        take_attempt = 1'b0;
        save_previous();
        attempt_on = 1'b1;
        open_index = pending_arm + 32'(2 * next_spread * next_length);
        code_length = next_length;
        spread = next_spread;
        mag_shift = next_shift;
        for (int j = 0; j < TRN_L_MAX; j++) code_chip[j] = next_chip[j];
        search_origin = open_index;
        origin_pending = 1'b0;
        search_on = 1'b1;
        sums_hold = 1'b0;
        model_armed = 1'b1;
      end
      if (take_stop) begin
        take_stop = 1'b0;
        save_previous();
        attempt_on  = 1'b0;
        model_armed = 1'b0;
      end
      check_outputs();
      seq_start <= 1'b0;
      seq_stop  <= 1'b0;
      drive_inputs();
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  // Pulse seq_start with an arm index just ahead of the stream
  task automatic start_attempt(int arm_ahead, bit release_reset = 1'b0);
    step();
    if (release_reset) begin
      rst_n <= 1'b1;
      reset_cycle = cycle;
    end
    pending_arm = index_at[cycle%HistoryCycles] + 32'(arm_ahead);
    seq_start <= 1'b1;
    seq_arm_index <= pending_arm;
    preamble_phase = pending_arm;
    start_cycle = cycle;

    // Take the new attempt from the next cycle on, with its configuration
    take_attempt = 1'b1;
    step();
    apply_config();
  endtask

  // Pulse seq_stop, idle from the next cycle on
  task automatic stop_attempt();
    step();
    seq_stop <= 1'b1;
    stop_cycle = cycle;
    take_stop  = 1'b1;
    step();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Run one attempt through every stimulus kind
  task automatic run_attempt(int length, bit s16, int shift, int code_kind, int arm_ahead,
                             bit release_reset = 1'b0);
    int symbol_cycles;
    set_config(length, s16, shift, code_kind);
    start_attempt(arm_ahead, release_reset);
    symbol_cycles = (2 * spread * code_length) / 3 + 1;
    stim = StimRandom;
    run_cycles(symbol_cycles + 20);
    stim = StimPreamble;
    run_cycles(2 * symbol_cycles);
    stim = StimExtreme;
    run_cycles(symbol_cycles);
    stim = StimImpulse;
    impulse_lane = rand_range(0, 2);
    impulse_gap = rand_range(40, 400);
    run_cycles(symbol_cycles);
    stim = StimSparse;
    sparse_percent = rand_range(1, 20);
    run_cycles(symbol_cycles);
    stim = StimRandom;
    run_cycles(20);
  endtask

  // Clear the detector model and the events of the next attempt
  task automatic clear_detection();
    detector_sum = 0;
    detector_floor = 64;
    detector_floor_before = 64;
    step_pending = 1'b0;
    detect_tag_sent = 0;
    detector_max = -1;
    detector_previous_position = 0;
    detector_pass = 1;
    detector_count = 0;
    detector_state = DetSearch;
    search_hold = 1'b0;
    request_valid = 1'b0;
    restart_expected = 1'b0;
    candidate_cycle = 0;
    candidate_strong = 1'b0;
    outcome_ready = 1'b0;
    outcome_pass = 1'b0;
    outcome_due = 0;
    model_candidates = 0;
    model_failures = 0;
    model_replacements = 0;
    model_near = 0;
    model_weak = 0;
    model_retakes = 0;
    model_near_limit = 0;
    model_first_energy = -1;
    model_late_seen = 1'b0;
    model_late_gap = 0;
    model_late_far = 1'b0;
    late_on = 1'b0;
    testing_errors = 0;
    detect_events = 0;
    detect_cycle = 0;
    carrier_events = 0;
    restart_events = 0;
    near_tag_armed = 1'b0;
    design_kind = DesignNone;
    anchor_on = 1'b0;
    model_armed = 1'b0;
  endtask

  // Run the attempt until the carrier events or the end of the budget
  task automatic finish_detection(int budget);
    int settle;
    for (int i = 0; i < budget && carrier_events == 0; i++) step();

    // Let a candidate under test reach its outcome
    settle = (detect_symbols + 2) * (detect_p / 3 + 1) + 2 * CarrierLatency;
    for (
        int i = 0;
        i < settle && (detector_state == DetCandidate || request_valid || restart_expected);
        i++
    ) begin
      step();
    end
    run_cycles(20);
    check(
        restart_events == model_candidates && detect_events == ((detector_state == DetDone) ? 1 : 0)
            && carrier_events == detect_events && testing_errors == 0,
        $sformatf(
        "model %0d candidates, detection %0d, got %0d restarts, acq_detect %0d, carrier events %0d, %0d cycles of acq_testing wrong",
        model_candidates,
        detector_state == DetDone,
        restart_events,
        detect_events,
        carrier_events,
        testing_errors
        ));
    $display(
        "mf:   model: %0d candidates (%0d weak), %0d failed, %0d replaced, %0d near crossings left alone, %0d taken with the count kept, %0d tests within 1%% of the limit, %0s in %0d passes",
        model_candidates, model_weak, model_failures, model_replacements, model_near,
        model_retakes, model_near_limit,
        (detector_state == DetDone) ? "detection" : "no detection", detector_pass - 1);
  endtask

  task automatic end_detection();
    stop_attempt();
    detect_on = 1'b0;
  endtask

  // Aims of the synthetic detection tests
  typedef enum int {
    AimNone,
    AimReplace,
    AimRetake,
    AimWeak,
    AimDetectCycle,
    AimBeforeDetect,
    AimStopRequest,
    AimStartRequest
  } aim_e;

  // Swing of even and odd symbols for a ratio of lags 1, 2 and 4 at N = 5, found by bisection
  function automatic real swing_for(real ratio);
    real low;
    real high;
    real r;
    real a;
    real b;
    low  = 0.0;
    high = 0.99;
    for (int iteration = 0; iteration < 40; iteration++) begin
      r = (low + high) / 2.0;
      a = 1.0 + r;
      b = 1.0 - r;
      if ((8.0 * a * b + 6.0 * a * a + 2.0 * b * b) / (10.0 * a * a + 6.0 * b * b) > ratio) low = r;
      else high = r;
    end
    return (low + high) / 2.0;
  endfunction

  // Round a designed quarter sum
  function automatic int design_round(real value);
    return $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  // Design the quarter sums or the swing of the carrier captures for an exact test
  task automatic set_design(int limit_permille, int energy_aim);
    real ratio;
    real scale;
    real r;
    ratio = real'(limit_permille) / 1000.0;
    design_taps = 4;
    if (energy_aim >= 0) begin
      // Two captures of N = 2 whose lag and quarter energies add up to the aim
      design_kind = DesignPulses;
      design_taps = 1;
      case (energy_aim)
        1023: begin
          design_q3_i = '{9, -15};
          design_q3_q = '{11, -2};
          design_q2_i = '{5, -8};
          design_q2_q = '{8, -2};
        end
        1024: begin
          design_q3_i = '{-12, -12};
          design_q3_q = '{-7, -7};
          design_q2_i = '{-7, -7};
          design_q2_q = '{-6, -6};
        end
        default: begin
          design_q3_i = '{0, 0};
          design_q3_q = '{0, 0};
          design_q2_i = '{0, 0};
          design_q2_q = '{0, 0};
        end
      endcase
      $display(
          "mf:   quarter sums (%0d, %0d) (%0d, %0d) and (%0d, %0d) (%0d, %0d) for an energy sum of %0d",
          design_q3_i[0], design_q3_q[0], design_q2_i[0], design_q2_q[0], design_q3_i[1],
          design_q3_q[1], design_q2_i[1], design_q2_q[1], energy_aim);
    end else if (detect_symbols == 1) begin
      // Quarter 2 at lambda times quarter 3, for a ratio 2 lambda / (1 + 2 lambda^2)
      design_kind = DesignPulses;
      scale = (1.0 + $sqrt(1.0 - 2.0 * ratio * ratio)) / (2.0 * ratio);
      for (int parity = 0; parity < 2; parity++) begin
        design_q3_i[parity] = 280;
        design_q3_q[parity] = -140;
        design_q2_i[parity] = design_round(280.0 * scale);
        design_q2_q[parity] = design_round(-140.0 * scale);
      end
      $display("mf:   quarter 2 at %.4f times quarter 3 for a test ratio of %0d/1000", scale,
               limit_permille);
    end else if (detect_symbols == 2) begin
      // Equal quarters 3 and 2 scaled by 1 + r and 1 - r, for a ratio 1/2 + (1 - r^2) / (4 + 4 r^2)
      design_kind = DesignPulses;
      r = $sqrt((1.0 - (4.0 * ratio - 2.0)) / (1.0 + (4.0 * ratio - 2.0)));
      for (int parity = 0; parity < 2; parity++) begin
        scale = (parity == 0) ? 1.0 + r : 1.0 - r;
        design_q3_i[parity] = design_round(240.0 * scale);
        design_q3_q[parity] = design_round(120.0 * scale);
        design_q2_i[parity] = design_q3_i[parity];
        design_q2_q[parity] = design_q3_q[parity];
      end
      $display("mf:   captures alternate by %.4f for a test ratio of %0d/1000", r, limit_permille);
    end else begin
      design_kind  = DesignSwing;
      design_swing = swing_for(ratio);
      $display("mf:   symbols alternate by %.4f for a test ratio of %0d/1000", design_swing,
               limit_permille);
    end
  endtask

  // Give the taps of the designed quarter sums nonzero chips
  task automatic force_design_chips(int length);
    int chip;
    int tap;
    for (int k = 0; k < 8; k++) begin
      tap = (k < 4) ? k : length / 4 + k - 4;
      chip = $urandom_range(1) ? 1 : -1;
      next_chip[length-1-tap] = chip;
      next_code[2*(length-1-tap)+:2] = (chip > 0) ? TRN_TERN_PLUS : TRN_TERN_MINUS;
    end
  endtask

  // Choose the peak position, the restarted pass and the return lag that bring the confirmation
  // of a far crossing to the given cycle from acq_detect. P must be a multiple of 3, so that the
  // pass of the first candidate drops out of the cycle count.
  task automatic place_late_crossing(int offset);
    int reach_passes;
    int choice_position[$];
    int choice_pass[$];
    int choice_lag[$];
    longint ahead;
    longint to_last;
    longint to_end;
    int lag;
    int pick;
    check(detect_p % 3 == 0, "bench: the late crossing needs P divisible by 3");
    reach_passes = (detect_p >= 256) ? 1 : 2;
    ahead = longint'($signed(open_index - acq_mf_index));

    // Collect every position and restarted pass whose lag lies in the range of the other tests
    for (int position = 4; position < detect_p; position++) begin
      for (int pass = detect_confirm + 3; pass <= 24; pass++) begin
        to_last = ahead + position - 4 + (detect_symbols + 1) * detect_p;
        to_end = ahead + (1 + reach_passes + pass) * detect_p - 1;
        lag = int'(to_last / 3 - to_end / 3) + event_latency(int'(to_last % 3)) -
            CandidateLatency + offset;
        if (lag >= 4 && lag <= 29) begin
          choice_position.push_back(position);
          choice_pass.push_back(pass);
          choice_lag.push_back(lag);
        end
      end
    end
    if (choice_position.size() == 0) begin
      check(1'b0, "bench: no position places the far crossing");
      return;
    end

    // Take one at random, with a far sum well above any threshold of the attempt
    pick = $urandom_range(choice_position.size() - 1);
    detect_position = choice_position[pick];
    late_pass = choice_pass[pick];
    sum_lag = choice_lag[pick];
    late_level = int'((longint'(8000) * thr_table[detect_leak][2] * detect_thr) >>> 18);
    late_on = 1'b1;
    $display(
        "mf:   peak at %0d, far crossing at %0d confirmed in restarted pass %0d, sums after %0d cycles, %0d cycles from acq_detect",
        detect_position, (detect_position + detect_jump) % detect_p, late_pass, sum_lag, offset);
  endtask

  // Detection from synthetic search sums, then the carrier events
  task automatic run_detection(int length, bit s16, int position, bit periodic,
                               int limit_permille = 0, bit tag_first = 1'b0, int energy_aim = -1,
                               int symbols_field = -1, aim_e aim = AimNone);
    int wait_cycles;
    int scale;
    int estimate;
    bit exact;
    bit late;
    bit reached;
    longint target;
    exact = limit_permille != 0 || energy_aim >= 0;
    late = aim == AimDetectCycle || aim == AimBeforeDetect;
    set_config(length, s16, rand_range(0, 15), 0);
    if (exact) force_design_chips(length);
    detect_p = 2 * (s16 ? 16 : 4) * length;
    detect_leak = (aim == AimWeak) ? rand_range(3, 5) : rand_range(0, 7);
    detect_k = (detect_leak == 0) ? 1 : detect_leak;
    detect_confirm = (aim == AimNone) ? rand_range(0, 2) : rand_range(0, 1);
    detect_symbols_field = (symbols_field >= 0) ? symbols_field : exact ? 2 :
        (aim == AimReplace || aim == AimRetake) ? 15 : late ? rand_range(8, 15) : rand_range(0, 6);
    detect_symbols = (detect_symbols_field == 0) ? 1 : detect_symbols_field;
    detect_thr = (aim == AimWeak) ? 128 : (exact || aim == AimRetake) ? rand_range(1024, 4095) :
        $urandom_range(1) ? rand_range(128, 1024) : rand_range(1024, 4095);
    detect_recip = ((1 << 24) + detect_p / 2) / detect_p;
    detect_nco = int'($urandom_range(24'hFFFFFF));
    detect_peak_pass = (aim == AimNone) ? rand_range(1, 3) : 1;
    detect_position = position;
    detect_jump = (aim == AimReplace || late) ? detect_p / 2 : 0;
    detect_tie = ($urandom_range(1) && !exact && aim == AimNone) ? rand_range(1, detect_p - 1) : 0;
    for (int number = 0; number < 2; number++) begin
      detect_tag_pass[number] = 0;
      detect_tag_up[number]   = $urandom_range(3) != 0;
    end
    if ($urandom_range(1) && aim == AimNone)
      detect_tag_pass[0] = rand_range(1, detect_peak_pass + 4);
    if (detect_tag_pass[0] != 0 && $urandom_range(2) == 0) begin
      detect_tag_pass[1] = detect_tag_pass[0] + rand_range(0, 2);
    end

    // Send one up step in the cycle after seq_start
    if (tag_first) begin
      detect_tag_pass[0] = 1;
      detect_tag_pass[1] = 0;
      detect_tag_up[0] = 1;
      tag_at_start = 1'b1;
    end
    for (int pass = 0; pass < 64; pass++) begin
      case ($urandom_range(
          19
      ))
        0: detect_wobble[pass] = -2;
        1: detect_wobble[pass] = 2;
        2, 3, 4: detect_wobble[pass] = -1;
        5, 6, 7: detect_wobble[pass] = 1;
        default: detect_wobble[pass] = 0;
      endcase
      if (exact || aim != AimNone) detect_wobble[pass] = 0;
    end

    // Hold the cluster at about half the lowest threshold, and let the peak cross in a few passes,
    // in two when the restarted search must confirm again while the candidate is under test
    scale = (detect_thr >= 256) ? detect_thr / 256 : 1;
    detect_cluster = rand_range(0, detect_p - 1);
    detect_cluster_level = 1050 + rand_range(0, 1050 * scale);
    estimate = int'((longint'(1100) * thr_table[detect_leak][6] * detect_thr) >>> 18);
    detect_step = (aim == AimReplace || aim == AimRetake || late) ? estimate / 2 + 1 :
        (aim == AimWeak) ? estimate / 6 + 1 : estimate / rand_range(2, 6) + 1;
    $display(
        "mf:   detection L=%0d S=%0d k=%0d confirm %0d N=%0d THR %0d, peak at %0d from pass %0d, step %0d, tie %0d, jump %0d, cluster %0d at %0d, %0s samples",
        length, s16 ? 16 : 4, detect_k, detect_confirm, detect_symbols, detect_thr, position,
        detect_peak_pass, detect_step, detect_tie, detect_jump, detect_cluster_level,
        detect_cluster, periodic ? "periodic" : "random");

    // Repeat a random pattern with the symbol under a carrier offset, or send noise
    for (int sample = 0; sample < detect_p; sample ++) begin
      pattern_i[sample] = exact ? rand_range(-40, 40) : rand_range(-60, 60);
      pattern_q[sample] = exact ? rand_range(-40, 40) : rand_range(-60, 60);
    end
    segment_count = 0;
    noise_level   = 2;
    clear_detection();
    if (exact) set_design(limit_permille, energy_aim);
    sums_mode = SumsSynthetic;
    sum_lag = 4;
    near_tag_on = 1'b0;
    detect_next = 1'b1;
    detect_on = 1'b1;
    start_attempt(rand_range(0, 20));
    detect_next = 1'b0;
    if (periodic) begin
      segment_kind[0] = (design_kind == DesignPulses) ? SegDesign : SegPeriodic;
      segment_begin[0] = open_index - 32'(detect_p);
      segment_length[0] = 1 << 30;
      segment_frequency[0] = (design_kind == DesignPulses) ? 0.0 :
          real'(rand_range(-320, 320)) * 1.0e-6;
      segment_count = 1;
      stim = StimFrame;
      if (exact) noise_level = 0;
    end else begin
      stim = StimRandom;
    end
    if (late) place_late_crossing((aim == AimDetectCycle) ? 0 : -1);
    wait_cycles = (detect_peak_pass + 24 + detect_symbols + 4) * (detect_p / 3 + 1) + 400;

    // End the attempt on its first confirmed crossing, clear_lead cycles before its candidate
    if (aim == AimStopRequest || aim == AimStartRequest) begin
      for (int i = 0; i < wait_cycles && !request_valid; i++) step();
      if (!request_valid) begin
        check(1'b0, "bench: no confirmed crossing to end the attempt on");
        end_detection();
        return;
      end
      target = request_cycle - clear_lead;
      while (cycle < target - 1) step();
      $display("mf:   %0s %0d cycles before the candidate of the crossing at %0d",
               (aim == AimStopRequest) ? "seq_stop" : "seq_start", clear_lead, request_position);
      request_valid = 1'b0;
      if (aim == AimStopRequest) begin
        end_detection();
        check(!acq_srch_restart && !acq_testing, "acq_srch_restart or acq_testing after seq_stop");
        run_cycles(40);
        return;
      end

      // Start the next attempt over the crossing with the same settings
      clear_detection();
      detect_next = 1'b1;
      start_attempt(rand_range(0, 20));
      detect_next = 1'b0;
    end
    finish_detection(wait_cycles);

    // Check that the stimulus gave what the test is for
    if (energy_aim >= 0) begin
      check(model_first_energy == longint'(energy_aim), $sformatf(
            "bench: energy sum %0d of the first candidate, aimed at %0d",
            model_first_energy,
            energy_aim
            ));
      check(
          (energy_aim >= PreEnergyFloor) ? (detector_state == DetDone && model_failures == 0) :
                (model_failures >= 1 && detector_state != DetDone),
          $sformatf(
          "bench: energy %0d gave %0d candidates and %0d failures",
          energy_aim,
          model_candidates,
          model_failures
          ));
    end
    case (aim)
      AimReplace: reached = model_replacements >= 1;
      AimRetake: reached = model_near >= 1 && model_retakes >= 1;
      AimWeak: reached = model_weak >= 1 && detector_state == DetDone;
      AimDetectCycle:
      reached = model_late_seen && model_late_gap == 0 && model_late_far &&
          model_replacements == 0 && detector_state == DetDone;
      AimBeforeDetect:
      reached = model_late_seen && model_late_gap == -1 && model_late_far &&
          model_replacements == 1;
      default: reached = 1'b1;
    endcase
    check(reached, $sformatf("bench: the detection did not reach its aim %0s", aim.name()));
    end_detection();
  endtask

  // Frame stimulus kinds of the restart test
  typedef enum int {
    FramePreamble,
    FrameSts,
    FrameStsPreamble,
    FrameNoise,
    FrameNearStep,
    FrameOneSymbol,
    FrameStop,
    FrameStart
  } frame_e;

  // Detection from sums accumulated over the magnitudes of a frame stimulus
  task automatic frame_attempt(frame_e kind, int length, bit s16, int confirm, int symbols_field,
                               int thr, int step_delta, bit last, output bit reached);
    static int lags[3] = '{4, 10, 29};
    int nonzero;
    longint noise_mean;
    int shift;
    int passes;
    int sts_symbols;
    set_config(length, s16, 0, 0);
    detect_p = 2 * (s16 ? 16 : 4) * length;
    detect_leak = rand_range(3, 5);
    detect_k = detect_leak;
    detect_confirm = confirm;
    detect_symbols_field = symbols_field;
    detect_symbols = (symbols_field == 0) ? 1 : symbols_field;
    detect_thr = thr;
    detect_recip = ((1 << 24) + detect_p / 2) / detect_p;
    detect_nco = int'($urandom_range(24'hFFFFFF));
    detect_tag_pass[0] = 0;
    detect_tag_pass[1] = 0;
    noise_level = rand_range(8, 16);

    // Set the magnitude shift for a mean noise magnitude of 400 to 800
    nonzero = 0;
    for (int j = 0; j < length; j++) if (next_chip[j] != 0) nonzero++;
    noise_mean = 12 * longint'(nonzero) * (2 * noise_level * (noise_level + 1) / 3);
    shift = 0;
    while (shift < 15 && (noise_mean >> (shift + 1)) >= 400) shift++;
    next_shift = shift;

    clear_detection();
    sums_mode = SumsAccumulated;
    sum_lag = lags[$urandom_range(2)];
    near_tag_on = (kind == FrameNearStep);
    near_tag_delta = step_delta;
    segment_count = 0;
    stim = StimFrame;
    detect_next = 1'b1;
    detect_on = 1'b1;
    start_attempt(rand_range(0, 20));
    detect_next = 1'b0;

    // Place the signal segments after a few passes of noise
    sts_symbols = (kind == FrameStsPreamble) ? 14 : 40;
    case (kind)
      FramePreamble: begin
        segment_kind[0] = SegPreamble;
        segment_begin[0] = open_index + 32'(rand_range(detect_p, 3 * detect_p));
        segment_length[0] = 40 * detect_p;
        segment_amplitude[0] = rand_range(12, 40);
        segment_count = 1;
      end
      FrameSts, FrameStsPreamble, FrameNearStep, FrameOneSymbol, FrameStop, FrameStart: begin
        segment_kind[0] = SegSts;
        segment_begin[0] = open_index + 32'(rand_range(detect_p, 2 * detect_p));
        segment_length[0] = sts_symbols * detect_p;
        segment_amplitude[0] = rand_range(40, 80);
        segment_count = 1;
        if (kind == FrameStsPreamble) begin
          segment_kind[1] = SegPreamble;
          segment_begin[1] = segment_begin[0] + 32'(segment_length[0] + 1500);
          segment_length[1] = 40 * detect_p;
          segment_amplitude[1] = rand_range(12, 40);
          segment_count = 2;
        end
      end
      default: ;
    endcase
    for (int segment = 0; segment < segment_count; segment++) begin
      segment_frequency[segment] = real'(rand_range(-320, 320)) * 1.0e-6;
    end
    passes = (kind == FramePreamble) ? 30 : (kind == FrameNoise) ? 36 : sts_symbols + 48;
    $display(
        "mf:   frame %0s L=%0d S=%0d k=%0d confirm %0d N=%0d THR %0d, noise %0d, MAG_SHIFT %0d, sums after %0d cycles%0s",
        kind.name(), length, s16 ? 16 : 4, detect_k, confirm, detect_symbols, thr, noise_level,
        shift, sum_lag, (kind == FrameNearStep) ? $sformatf(", up step at origin plus %0d",
                                                            step_delta) : "");
    // End the attempt while its first candidate is under test, no event of it may follow
    if (kind == FrameStop || kind == FrameStart) begin
      for (int i = 0; i < passes * (detect_p / 3 + 1) && detector_state != DetCandidate; i++)
      step();
      run_cycles(rand_range(0, (detect_symbols - 1) * detect_p / 3));
      reached = detector_state == DetCandidate;
      if (reached || last) begin
        check(reached, $sformatf(
              "bench: the %0s stimulus did not end a candidate under test", kind.name()));
      end
      $display("mf:   %0s with candidate %0d under test",
               (kind == FrameStop) ? "stop" : "new attempt", model_candidates);

      // Leave the attempt running for the next one to start over it
      if (kind == FrameStart && reached) begin
        sums_hold = 1'b1;
        return;
      end
      end_detection();
      run_cycles((detect_symbols + 2) * (detect_p / 3 + 1) + 2 * CarrierLatency);
      return;
    end
    finish_detection(passes * (detect_p / 3 + 1));

    // Check that the stimulus gave what the attempt is for
    case (kind)
      FramePreamble: reached = detector_state == DetDone;
      FrameSts: reached = model_failures + model_replacements >= 2 && detector_state != DetDone;
      FrameStsPreamble:
      reached = model_failures + model_replacements >= 1 && detector_state == DetDone;
      FrameNearStep: reached = model_candidates >= 2;
      FrameOneSymbol: reached = model_failures >= 1;
      default: reached = model_candidates >= 1;
    endcase
    if (reached || last) begin
      check(reached, $sformatf("bench: the %0s stimulus did not reach its aim", kind.name()));
    end else begin
      $display("mf:   the %0s stimulus did not reach its aim, repeating the attempt", kind.name());
    end
    end_detection();
  endtask

  // Repeat a frame attempt with new random draws until its stimulus reaches its aim
  task automatic run_frame(frame_e kind, int length, bit s16, int confirm, int symbols_field,
                           int thr, int step_delta = 0);
    bit reached;
    reached = 1'b0;
    for (int trial = 0; trial < 3 && !reached; trial++) begin
      frame_attempt(kind, length, s16, confirm, symbols_field, thr, step_delta, trial == 2,
                    reached);
    end
  endtask

  // Reset the unit with the stream running
  task automatic pulse_reset(int length);
    step();
    rst_n <= 1'b0;
    attempt_on = 1'b0;
    repeat (length) step();
  endtask

  initial begin
    static int lengths[4] = '{16, 31, 64, 127};
    static int s16_lengths[3] = '{16, 31, 32};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("spec=%s", spec_path)) spec_path = "doc/acq.rst";
    if (tb_thr_listing_pkg::read_listing(spec_path, thr_table) != 62) begin
      $display("FAIL unit_mf_table_s%0d threshold table not found in %s", seed, spec_path);
      $finish;
    end
    void'($urandom(seed));
    $display("mf: matched filter testbench, seed %0d", seed);

    cycle = 0;
    reset_cycle = 0;
    start_cycle = 0;
    stop_cycle = 0;
    total_failed = 0;
    edge_errors = 0;
    edge_checks = 0;
    previous_matches = 0;
    previous_on = 1'b0;
    driver_on = 1'b0;
    model_armed = 1'b0;
    take_attempt = 1'b0;
    take_stop = 1'b0;
    detect_on = 1'b0;
    detect_next = 1'b0;
    near_tag_on = 1'b0;
    near_tag_armed = 1'b0;
    tag_at_start = 1'b0;
    late_on = 1'b0;
    clear_lead = 0;
    segment_count = 0;
    noise_level = 0;
    sums_mode = SumsSynthetic;
    sum_lag = 4;
    search_on = 1'b0;
    sums_hold = 1'b0;
    search_origin = 32'd0;
    origin_pending = 1'b0;
    restart_events = 0;
    detect_events = 0;
    detector_state = DetSearch;
    trace_on = $test$plusargs("trace");
    angle_step = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1};
    attempt_on = 1'b0;
    rst_n = 1'b0;
    seq_start = 1'b0;
    seq_stop = 1'b0;
    seq_arm_index = 32'd0;
    pac_srch_valid = 3'd0;
    fe_tag_valid = 1'b0;
    fe_tag_index = 32'd0;
    fe_tag_ratio = 16'd0;
    pac_srch_sum = 84'd0;
    pac_srch_pos = 30'd0;
    pac_srch_index = 32'd0;
    // Wrap the index in the restart test of every third seed
    fe_index = (seed % 3 == 0) ? 32'd0 - 32'(3 * rand_range(70000, 90000)) : $urandom();
    fe_time = {8'($urandom()), $urandom()};
    fe_sync = 1'b0;
    fe_i = 24'd0;
    fe_q = 24'd0;
    stim = StimRandom;
    set_config(16, 1'b0, 0, 0);
    apply_config();
    code_length = 16;
    spread = 4;
    mag_shift = 0;
    for (int j = 0; j < TRN_L_MAX; j++) code_chip[j] = 0;

    // Hold reset while the stream starts
    driver_on = 1'b1;
    repeat (6) step();
    rst_n <= 1'b1;
    reset_cycle = cycle;

    // Check the idle outputs before any attempt
    test_begin($sformatf("unit_mf_idle_s%0d", seed));
    stim = StimExtreme;
    run_cycles(200);
    test_end();

    // Sweep code lengths at S = 4
    test_begin($sformatf("unit_mf_s4_s%0d", seed));
    foreach (lengths[i]) begin
      $display("mf:   L=%0d S=4", lengths[i]);
      run_attempt(lengths[i], 1'b0, rand_range(0, 15), 0, rand_range(0, 30));
    end
    stop_attempt();
    run_cycles(40);
    test_end();

    // Sweep code lengths at S = 16
    test_begin($sformatf("unit_mf_s16_s%0d", seed));
    foreach (s16_lengths[i]) begin
      $display("mf:   L=%0d S=16", s16_lengths[i]);
      run_attempt(s16_lengths[i], 1'b1, rand_range(0, 15), 0, rand_range(0, 30));
    end
    stop_attempt();
    run_cycles(40);
    test_end();

    // Full scale with flat codes and no magnitude shift
    test_begin($sformatf("unit_mf_full_scale_s%0d", seed));
    for (int kind = 1; kind <= 3; kind++) begin
      $display("mf:   L=127 S=4 code kind %0d", kind);
      run_attempt(127, 1'b0, (kind == 3) ? 15 : 0, kind, 0);
      $display("mf:   L=32 S=16 code kind %0d", kind);
      run_attempt(32, 1'b1, (kind == 3) ? 14 : 0, kind, 2);
    end
    stop_attempt();
    test_end();

    // Random lengths, restarts during an attempt and idle gaps
    test_begin($sformatf("unit_mf_random_s%0d", seed));
    for (int round = 0; round < 6; round++) begin
      bit s16;
      int length;
      s16 = $urandom_range(1);
      length = s16 ? rand_range(16, 32) : rand_range(16, 127);
      $display("mf:   L=%0d S=%0d", length, s16 ? 16 : 4);
      run_attempt(length, s16, rand_range(0, 15), 0, rand_range(0, 40));
      if (round % 2 == 1) begin
        stop_attempt();
        stim = StimRandom;
        run_cycles(rand_range(5, 60));
      end
    end
    stop_attempt();
    test_end();

    // Reset in mid traffic, then start in the first cycle after it
    test_begin($sformatf("unit_mf_reset_s%0d", seed));
    set_config(31, 1'b0, 3, 0);
    start_attempt(5);
    stim = StimRandom;
    run_cycles(150);
    pulse_reset(3);
    run_attempt(64, 1'b0, 5, 0, 0, 1'b1);
    stop_attempt();
    run_cycles(20);
    test_end();

    // Detection and carrier estimate from returned sums
    test_begin($sformatf("unit_mf_detect_s%0d", seed));
    run_detection(16, 1'b0, rand_range(0, 120), 1'b1);
    run_detection(31, 1'b0, 247, 1'b1);
    run_detection(64, 1'b0, rand_range(0, 500), 1'b0);
    run_detection(127, 1'b0, rand_range(0, 1000), 1'b1);
    run_detection(16, 1'b1, 511, 1'b1);
    run_detection(32, 1'b1, rand_range(0, 1020), 1'b1);
    run_detection(127, 1'b0, 0, 1'b1);
    run_detection(127, 1'b0, 1015, 1'b1);
    run_detection(rand_range(16, 127), 1'b0, rand_range(0, 127), 1'b0);
    run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511), 1'b1);
    test_end();

    // Up step in the cycle after seq_start, after an attempt with another symbol length
    test_begin($sformatf("unit_mf_tag_start_s%0d", seed));
    run_detection(127, 1'b0, rand_range(0, 1015), 1'b1);
    run_detection(16, 1'b0, rand_range(0, 127), 1'b1, 0, 1'b1);
    run_detection(32, 1'b1, rand_range(0, 1023), 1'b1);
    run_detection(rand_range(16, 40), 1'b0, rand_range(0, 127), 1'b1, 0, 1'b1);
    test_end();

    // Candidates on frames, preamble test and search restart
    test_begin($sformatf("unit_mf_restart_s%0d", seed));
    check(TRN_ACQ_PRE_RATIO == PreRatio, $sformatf(
          "TRN_ACQ_PRE_RATIO is %0d, the specification gives %0d", TRN_ACQ_PRE_RATIO, PreRatio));
    run_frame(FramePreamble, 31, 1'b0, 1, 8, 256);
    run_frame(FramePreamble, rand_range(16, 32), 1'b1, rand_range(0, 2), rand_range(2, 15), 256);
    run_frame(FrameSts, 31, 1'b0, 0, rand_range(9, 15), 256);
    run_frame(FrameSts, rand_range(16, 64), 1'b0, 1, rand_range(9, 15), 256);
    run_frame(FrameStsPreamble, rand_range(16, 64), 1'b0, 1, rand_range(9, 15), 256);
    run_frame(FrameStsPreamble, 16, 1'b1, 1, rand_range(9, 15), 256);
    run_frame(FrameNoise, rand_range(16, 127), 1'b0, 0, rand_range(8, 15), rand_range(60, 110));
    run_frame(FrameNearStep, rand_range(16, 64), 1'b0, 1, rand_range(9, 15), 256, rand_range(-2, 2
              ));
    run_frame(FrameNearStep, 31, 1'b0, 1, 12, 256, 248 + rand_range(-1, 1));
    run_frame(FrameStart, rand_range(16, 64), 1'b0, 0, rand_range(4, 9), 256);
    run_frame(FrameStop, rand_range(16, 64), 1'b0, 0, rand_range(4, 9), 256);
    test_end();

    // Preamble test of strong candidates near its limit and at its energy floor
    test_begin($sformatf("unit_mf_preamble_test_s%0d", seed));
    run_detection(31, 1'b0, rand_range(124, 247), 1'b1, 645);
    run_detection(64, 1'b0, rand_range(256, 511), 1'b1, 648);
    run_detection(rand_range(16, 32), 1'b1, rand_range(260, 511), 1'b1, 651);
    run_detection(127, 1'b0, rand_range(508, 1015), 1'b1, 654);
    run_detection(31, 1'b0, rand_range(124, 247), 1'b1, 646, 1'b0, -1, 1);
    run_detection(rand_range(16, 64), 1'b0, rand_range(260, 511), 1'b1, 654, 1'b0, -1, 1);
    run_detection(rand_range(16, 32), 1'b1, rand_range(260, 511), 1'b1, 647, 1'b0, -1, 5);
    run_detection(rand_range(64, 127), 1'b0, rand_range(508, 1015), 1'b1, 653, 1'b0, -1, 5);
    run_detection(64, 1'b0, rand_range(256, 511), 1'b1, 0, 1'b0, 1023);
    run_detection(rand_range(16, 32), 1'b1, rand_range(260, 511), 1'b1, 0, 1'b0, 1024);
    run_detection(127, 1'b0, rand_range(508, 1015), 1'b1, 0, 1'b0, 0);
    run_frame(FramePreamble, rand_range(16, 127), 1'b0, rand_range(0, 1), rand_range(0, 1), 256);
    run_frame(FrameOneSymbol, rand_range(16, 127), 1'b0, 0, rand_range(0, 1), 256);
    test_end();

    // Candidates replaced by far crossings, near crossings left alone and weak candidates
    test_begin($sformatf("unit_mf_candidates_s%0d", seed));
    run_detection(rand_range(32, 127), 1'b0, rand_range(0, 255), 1'b1, 0, 1'b0, -1, -1, AimReplace);
    run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511), 1'b1, 0, 1'b0, -1, -1, AimReplace);
    run_detection(rand_range(16, 127), 1'b0, rand_range(0, 127), 1'b0, 0, 1'b0, -1, -1, AimRetake);
    run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511), 1'b0, 0, 1'b0, -1, -1, AimRetake);
    run_detection(rand_range(16, 127), 1'b0, rand_range(0, 127), 1'b0, 0, 1'b0, -1, -1, AimWeak);
    run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511), 1'b0, 0, 1'b0, -1, 1, AimWeak);
    test_end();

    // Far crossings confirmed in the cycle of acq_detect and in the cycle before it
    test_begin($sformatf("unit_mf_detect_cycle_s%0d", seed));
    run_detection(3 * rand_range(6, 42), 1'b0, 0, 1'b1, 0, 1'b0, -1, -1, AimDetectCycle);
    run_detection(3 * rand_range(6, 10), 1'b1, 0, 1'b1, 0, 1'b0, -1, -1, AimDetectCycle);
    run_detection(3 * rand_range(6, 42), 1'b0, 0, 1'b1, 0, 1'b0, -1, -1, AimBeforeDetect);
    run_detection(3 * rand_range(6, 10), 1'b1, 0, 1'b1, 0, 1'b0, -1, -1, AimBeforeDetect);
    test_end();

    // Attempts ended by seq_stop or seq_start between a confirmed crossing and its candidate
    test_begin($sformatf("unit_mf_stale_restart_s%0d", seed));
    for (int lead = 0; lead < 4; lead++) begin
      clear_lead = lead;
      run_detection(rand_range(16, 127), 1'b0, rand_range(0, 127), 1'b1, 0, 1'b0, -1, -1,
                    AimStopRequest);
      clear_lead = 3 - lead;
      run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511), 1'b1, 0, 1'b0, -1, -1,
                    AimStartRequest);
    end
    test_end();

    // Report the cycles right after seq_start and seq_stop
    test_name   = $sformatf("unit_mf_edges_s%0d", seed);
    test_checks = edge_checks;
    test_errors = edge_errors;
    $display("mf:   %0d mismatching edge outputs equal the output of the attempt before the edge",
             previous_matches);
    value_outputs = 0;
    test_end();

    $display("mf: done, %0d tests failed", total_failed);
    $finish;
  end

endmodule

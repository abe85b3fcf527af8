// Matched filter unit testbench

module tb_acq_mf;

  timeunit 1ns; timeprecision 1ps;

  `include "trn_defs.vh"

  localparam int HistoryDepth = 65536;
  localparam int Latency = 6;
  localparam longint CycleLimit = 400000;
  localparam int MagMax = (1 << TRN_MAG_W) - 1;

  // Stimulus kinds
  typedef enum int {
    StimRandom,
    StimExtreme,
    StimPreamble,
    StimImpulse,
    StimSparse,
    StimZero
  } stim_e;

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
      .acq_coh_origin     (acq_coh_origin)
  );

  // Sample history by index
  int hist_i[HistoryDepth];
  int hist_q[HistoryDepth];

  // Input history by cycle, for the index and time checks
  logic [31:0] index_at[16];
  logic [39:0] time_at[16];
  logic sync_at[16];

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
  int detect_cluster;
  int detect_cluster_level;
  int detect_wobble[64];
  int detect_tag_pass[2];
  int detect_tag_up[2];
  int detect_tag_sent;
  int angle_step[15];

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
  bit detector_done;
  bit step_pending;
  logic [31:0] step_first;
  logic [31:0] step_restart;
  logic [31:0] expect_peak;
  longint detect_due;
  int detect_events;
  logic [31:0] carrier_last;
  bit carrier_ready;
  longint carrier_due;
  int carrier_events;
  logic [23:0] expect_frequency;
  logic [31:0] expect_nco_index;
  logic [31:0] expect_origin;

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
    $display("mf: test %s", name);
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
    bit crossing;
    int delta;
    bit quiet;
    bit restart;
    threshold = 0;
    if (detector_done) return;
    if (sum > detector_max) begin
      detector_max = sum;
      detector_best_index = index;
      detector_best_position = position;
    end
    clip = (detector_pass >= 3) ? 16 * detector_floor_before : longint'(1) << 40;
    detector_sum += (sum > clip) ? clip : sum;
    if (position != detect_p - 1) return;

    // Decide the pass that ends here, no decision in a pass reached by an up step
    crossing = 1'b0;
    quiet = step_pending && $signed(index - step_first) >= 0 &&
        $signed(index - 32'(detect_p - 1) - step_restart) < 0;
    restart = step_pending && $signed(index + 32'd1 - step_restart) >= 0;
    if (detector_pass >= 2 && !quiet) begin
      gain = longint'(detect_thr) * thr_table[detect_leak][(detector_pass > 63) ? 63 : detector_pass];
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
    if (trace_on || crossing || quiet) begin
      $display("mf:   model: pass %0d floor %0d threshold %0d max %0d at %0d, count %0d%s",
               detector_pass, detector_floor, threshold, detector_max, detector_best_position,
               detector_count, quiet ? ", quiet" : "");
    end

    // Detect at the centre of the pulse filter
    if (detector_count == detect_confirm + 1) begin
      detector_done = 1'b1;
      expect_peak = detector_best_index - 32'd4;
      detect_due = cycle + 4;
      carrier_last = expect_peak + 32'((detect_symbols + 1) * detect_p);
      $display("mf:   model: detection at pass %0d, peak index %h (position %0d)", detector_pass,
               expect_peak, detector_best_position);
    end

    // Keep the floors of this pass and the one before
    detector_floor_before = detector_floor;
    detector_floor = (detector_sum * detect_recip) >>> 24;
    if (detector_floor < 64) detector_floor = 64;
    detector_sum = 0;
    detector_max = -1;
    detector_pass++;
    if (restart) begin
      step_pending  = 1'b0;
      detector_pass = 1;
      $display("mf:   model: restart after the gain step, next pass is pass 1");
    end
  endfunction

  // Vectoring CORDIC in units of 2^-16 turn
  function automatic int vector_angle(longint x_in, longint y_in);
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
  // the lag before
  task automatic lag_frequency(output longint frequency);
    longint out_i[16];
    longint out_q[16];
    longint quarter_i[4];
    longint quarter_q[4];
    longint z_re;
    longint z_im;
    longint unwrapped;
    longint error;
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
    for (int lag = 1; lag <= 8 && lag <= detect_symbols - 1; lag = lag * 2) begin
      z_re = 0;
      z_im = 0;
      for (int i = 2 + lag; i <= detect_symbols + 1; i++) begin
        z_re += out_i[i] * out_i[i-lag] + out_q[i] * out_q[i-lag];
        z_im += out_q[i] * out_i[i-lag] - out_i[i] * out_q[i-lag];
      end
      if (lag == 1) begin
        unwrapped = vector_angle(z_re, z_im);
      end else begin
        error = 2 * unwrapped - vector_angle(z_re, z_im);
        unwrapped = vector_angle(z_re, z_im) + ((error + 32768) >>> 16) * 65536;
        lag_shift++;
      end
    end
    frequency = (unwrapped * detect_recip) >>> (16 + lag_shift);
  endtask

  // Carrier word, NCO load index and coherent origin
  task automatic expected_carrier();
    longint quarter_i[4];
    longint quarter_q[4];
    longint zq_re;
    longint zq_im;
    longint frequency;
    logic [31:0] start;

    // Take the quarter products for one symbol, the lag products for more
    zq_re = 0;
    zq_im = 0;
    if (detect_symbols == 1) begin
      quarter_sums(expect_peak + 32'(2 * detect_p), quarter_i, quarter_q);
      for (int m = 0; m < 3; m++) begin
        zq_re += quarter_i[m+1] * quarter_i[m] + quarter_q[m+1] * quarter_q[m];
        zq_im += quarter_q[m+1] * quarter_i[m] - quarter_i[m+1] * quarter_q[m];
      end
      frequency = (4 * longint'(vector_angle(zq_re, zq_im)) * detect_recip) >>> 16;
    end else begin
      lag_frequency(frequency);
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
    $display("mf:   model: carrier frequency %h, origin %h", expect_frequency, expect_origin);
  endtask

  // Check detection and carrier events against the model
  task automatic check_detection();
    if (acq_detect) begin
      detect_events++;
      check(detector_done && detect_events == 1 && acq_peak_index == expect_peak, $sformatf(
            "acq_detect peak %h, expected %0s %h",
            acq_peak_index,
            detector_done ? "" : "none",
            expect_peak
            ));
      check(cycle <= detect_due, $sformatf("acq_detect %0d cycles late", cycle - detect_due));
    end
    if (detector_done && detect_events == 0 && cycle > detect_due) begin
      check(1'b0, "acq_detect missing");
      detect_due = cycle + 1000000;
    end

    // Form the carrier expectation once t[N+1] is on acq_mf_i
    if (detector_done && !carrier_ready && $signed(
            acq_mf_index - carrier_last
        ) <= 0 && $signed(
            acq_mf_index + 32'(2) - carrier_last
        ) >= 0) begin
      expected_carrier();
      carrier_ready = 1'b1;
      carrier_due   = cycle + ((detect_symbols == 1) ? 34 : 112);
    end
    if (acq_cfo_done || acq_nco_load || acq_coh_start) begin
      carrier_events++;
      check(carrier_ready && carrier_events == 1 && acq_cfo_done && acq_nco_load && acq_coh_start,
            "carrier events apart, repeated or early");
      check(
          acq_cfo_freq == expect_frequency && acq_nco_freq == expect_frequency &&
            acq_nco_index == expect_nco_index && acq_coh_origin == expect_origin,
          $sformatf(
          "carrier freq %h/%h index %h origin %h, expected %h index %h origin %h",
          acq_cfo_freq,
          acq_nco_freq,
          acq_nco_index,
          acq_coh_origin,
          expect_frequency,
          expect_nco_index,
          expect_origin
          ));
      check(cycle <= carrier_due, $sformatf("carrier events %0d cycles late", cycle - carrier_due));
    end
    if (carrier_ready && carrier_events == 0 && cycle > carrier_due) begin
      check(1'b0, "carrier events missing");
      carrier_due = cycle + 1000000;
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
    keep_shift  = mag_shift;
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
      check(acq_mf_index == index_at[(cycle-Latency)%16], $sformatf(
            "acq_mf_index %h, expected %h", acq_mf_index, index_at[(cycle-Latency)%16]));
      check(acq_mf_time == time_at[(cycle-Latency)%16], $sformatf(
            "acq_mf_time %h, expected %h", acq_mf_time, time_at[(cycle-Latency)%16]));
      check(acq_mf_sync == sync_at[(cycle-Latency)%16], "acq_mf_sync");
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
      check_detection();
    end else begin
      check(!acq_detect && !acq_cfo_done && !acq_nco_load && !acq_coh_start,
            "event without search sums");
    end
  endtask

  // Return synthetic search sums for the outputs of four cycles ago
  task automatic drive_sums();
    logic [31:0] base;
    logic [31:0] index;
    logic [31:0] offset;
    int sum;
    int position;
    int pass;
    int peak;
    int step_from_cluster;
    pac_srch_valid <= 3'd0;
    if (!(detect_on && attempt_on)) return;
    base = index_at[(cycle-Latency-4)%16];
    pac_srch_index <= base;
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      index = base + 32'(lane);
      if ($signed(index - open_index) < 0) continue;
      offset = index - open_index;
      position = int'(offset % 32'(detect_p));
      pass = int'(offset / 32'(detect_p)) + 1;

      // Noise, a cluster of strong sums held below the threshold, and a peak that grows
      sum = 1000 + rand_range(0, 100);
      step_from_cluster = (position - detect_cluster + detect_p) % detect_p;
      if (step_from_cluster < 6) sum = detect_cluster_level + rand_range(0, 50);
      if (pass >= detect_peak_pass) begin
        peak = (detect_position + detect_wobble[(pass > 63) ? 63 : pass] + detect_p) % detect_p;
        if (position == peak || (detect_tie != 0 && position == (peak + detect_tie) % detect_p)) begin
          sum = 1000 + detect_step * (pass - detect_peak_pass + 1);
          if (sum > (1 << 28) - 1) sum = (1 << 28) - 1;
        end
      end
      pac_srch_valid[lane] <= 1'b1;
      pac_srch_sum[28*lane+:28] <= 28'(sum);
      pac_srch_pos[10*lane+:10] <= 10'(position);
      detector_element(index, sum, position);
    end
  endtask

  // Send the gain tags of the detection test well ahead of their samples
  task automatic drive_tag(logic [31:0] index);
    logic [31:0] tag;
    logic [31:0] restart;
    int offset;
    int number;
    fe_tag_valid <= 1'b0;
    number = detect_tag_sent;
    if (!(detect_on && attempt_on) || number >= 2 || detect_tag_pass[number] == 0) return;
    offset = int'($signed(index - open_index));
    if (offset < (detect_tag_pass[number] - 1) * detect_p - 200) return;
    tag = index + 32'(3 * rand_range(20, 60));
    fe_tag_valid <= 1'b1;
    fe_tag_index <= tag;
    fe_tag_ratio <= detect_tag_up[number] ? 16'(rand_range(16385, 65535)) : 16'(rand_range(0, 16384));
    detect_tag_sent++;
    restart = tag + 32'(2 * spread * (code_length - 1) + 5);
    $display("mf:   tag %0s at %h, restart at %h", detect_tag_up[number] ? "up" : "down", tag,
             restart);
    if (detect_tag_up[number] && !detector_done && $signed(restart - open_index) > 0) begin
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
      value_i = draw_sample(index + 32'(lane), 1'b0);
      value_q = draw_sample(index + 32'(lane), 1'b1);
      fe_i[8*lane+:8] <= 8'(value_i);
      fe_q[8*lane+:8] <= 8'(value_q);
      hist_i[16'(index+32'(lane))] = value_i;
      hist_q[16'(index+32'(lane))] = value_q;
    end
    index_at[cycle%16] = index;
    if ($urandom_range(63) == 0) begin
      sync_at[cycle%16] = 1'b1;
      time_at[cycle%16] = {8'($urandom()), $urandom()};
    end else begin
      sync_at[cycle%16] = 1'b0;
      time_at[cycle%16] = fe_time + 40'(TRN_TIME_STEP);
    end
    fe_sync <= sync_at[cycle%16];
    fe_time <= time_at[cycle%16];
    drive_tag(index);
    drive_sums();
  endtask

  // Run every cycle from one process, the tests act after cycle_done
  event cycle_done;
  bit driver_on;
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
      end
      if (take_stop) begin
        take_stop = 1'b0;
        save_previous();
        attempt_on = 1'b0;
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
    pending_arm = index_at[cycle%16] + 32'(arm_ahead);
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

  // Detection from synthetic search sums, then the carrier events
  task automatic run_detection(int length, bit s16, int position);
    int wait_cycles;
    int scale;
    int estimate;
    set_config(length, s16, rand_range(0, 15), 0);
    detect_p = 2 * (s16 ? 16 : 4) * length;
    detect_leak = rand_range(0, 7);
    detect_k = (detect_leak == 0) ? 1 : detect_leak;
    detect_confirm = rand_range(0, 2);
    detect_symbols_field = rand_range(0, 6);
    detect_symbols = (detect_symbols_field == 0) ? 1 : detect_symbols_field;
    detect_thr = $urandom_range(1) ? rand_range(128, 1024) : rand_range(1024, 4095);
    detect_recip = ((1 << 24) + detect_p / 2) / detect_p;
    detect_nco = int'($urandom_range(24'hFFFFFF));
    detect_peak_pass = rand_range(1, 3);
    detect_position = position;
    detect_tie = $urandom_range(1) ? rand_range(1, detect_p - 1) : 0;
    for (int number = 0; number < 2; number++) begin
      detect_tag_pass[number] = 0;
      detect_tag_up[number] = $urandom_range(3) != 0;
    end
    if ($urandom_range(1)) detect_tag_pass[0] = rand_range(1, detect_peak_pass + 4);
    if (detect_tag_pass[0] != 0 && $urandom_range(2) == 0) begin
      detect_tag_pass[1] = detect_tag_pass[0] + rand_range(0, 2);
    end
    for (int pass = 0; pass < 64; pass++) begin
      case ($urandom_range(19))
        0: detect_wobble[pass] = -2;
        1: detect_wobble[pass] = 2;
        2, 3, 4: detect_wobble[pass] = -1;
        5, 6, 7: detect_wobble[pass] = 1;
        default: detect_wobble[pass] = 0;
      endcase
    end

    // Hold the cluster at about half the lowest threshold, and let the peak cross in a few passes
    scale = (detect_thr >= 256) ? detect_thr / 256 : 1;
    detect_cluster = rand_range(0, detect_p - 1);
    detect_cluster_level = 1050 + rand_range(0, 1050 * scale);
    estimate = int'((longint'(1100) * thr_table[detect_leak][6] * detect_thr) >>> 18);
    detect_step = estimate / rand_range(2, 6) + 1;
    $display(
        "mf:   detection L=%0d S=%0d k=%0d confirm %0d N=%0d THR %0d, peak at %0d from pass %0d, step %0d, tie %0d, cluster %0d at %0d",
        length, s16 ? 16 : 4, detect_k, detect_confirm, detect_symbols, detect_thr, position,
        detect_peak_pass, detect_step, detect_tie, detect_cluster_level, detect_cluster);

    // Clear the detector model
    detector_sum = 0;
    detector_floor = 64;
    detector_floor_before = 64;
    step_pending = 1'b0;
    detect_tag_sent = 0;
    detector_max = -1;
    detector_previous_position = 0;
    detector_pass = 1;
    detector_count = 0;
    detector_done = 1'b0;
    detect_events = 0;
    carrier_ready = 1'b0;
    carrier_events = 0;
    detect_due = 0;
    carrier_due = 0;

    detect_next = 1'b1;
    detect_on = 1'b1;
    start_attempt(rand_range(0, 20));
    detect_next = 1'b0;
    stim = StimRandom;
    wait_cycles = (detect_peak_pass + 24 + detect_symbols + 4) * (detect_p / 3 + 1) + 400;
    for (int i = 0; i < wait_cycles && carrier_events == 0; i++) step();
    run_cycles(20);
    check(detect_events == (detector_done ? 1 : 0) && carrier_events == detect_events, $sformatf(
          "detection model %0d, acq_detect %0d, carrier events %0d",
          detector_done,
          detect_events,
          carrier_events
          ));
    if (!detector_done) $display("mf:   model: no detection in %0d passes", detector_pass - 1);
    stop_attempt();
    detect_on = 1'b0;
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
    take_attempt = 1'b0;
    take_stop = 1'b0;
    detect_on = 1'b0;
    detect_next = 1'b0;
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
    fe_index = $urandom();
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
    run_detection(16, 1'b0, rand_range(0, 120));
    run_detection(31, 1'b0, 247);
    run_detection(64, 1'b0, rand_range(0, 500));
    run_detection(127, 1'b0, rand_range(0, 1000));
    run_detection(16, 1'b1, 511);
    run_detection(32, 1'b1, rand_range(0, 1020));
    run_detection(127, 1'b0, 0);
    run_detection(127, 1'b0, 1015);
    run_detection(rand_range(16, 127), 1'b0, rand_range(0, 127));
    run_detection(rand_range(16, 32), 1'b1, rand_range(0, 511));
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

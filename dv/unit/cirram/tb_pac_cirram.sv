// CIR RAM pipeline unit testbench

module tb_pac_cirram;

  timeunit 1ns; timeprecision 1ps;

  `include "trn_defs.vh"

  localparam longint CycleLimit = 900000;
  localparam int ScaleOne = 1 << 14;
  localparam int ScaleMax = (1 << 18) - 1;
  localparam int SumMax = (1 << 28) - 1;
  localparam int TapMax = (1 << 27) - 1;
  localparam int TapMin = -(1 << 27);
  localparam int PeakWindow = 16;
  localparam int SearchLatency = 10;
  localparam int ResultLatency = 20;
  localparam int ErrorLatency = 40;
  localparam int MaxTags = 16;
  localparam int MaxPasses = 4096;
  localparam int RandomSign = 2;

  // Model modes
  typedef enum int {
    ModeIdle,
    ModeSearch,
    ModeCoherent,
    ModeEnded
  } mode_e;

  // Expected event kinds
  typedef enum int {
    EvTrack,
    EvFreeze,
    EvSfd,
    EvReject,
    EvError,
    EvDone,
    EvKinds
  } event_kind_e;

  typedef struct {
    longint due;
    logic [31:0] index;
    longint re;
    longint im;
    logic [39:0] time_base;
    int code;
  } event_t;

  typedef struct {
    logic [31:0] index;
    int sum;
    int position;
    longint presented;
    bit optional;
  } search_t;

  typedef struct {
    logic [31:0] index;
    int ratio;
    real level;
    bit sent;
  } tag_t;

  typedef struct {
    logic [31:0] when;
    bit committed;
    int tap;
    int count;
  } plant_t;

  typedef struct {
    logic [31:0] origin;
    int lead;
    bit sent;
  } restart_t;

  logic clk;
  logic rst_n;

  logic seq_start;
  logic [31:0] seq_arm_index;
  logic seq_stop;
  logic seq_cir_hold;
  logic [6:0] cfg_frame_l;
  logic cfg_frame_s16;
  logic cfg_frame_sfd16;
  logic [31:0] cfg_sfd_pattern;
  logic [2:0] cfg_acq_leak_shift;
  logic [11:0] cfg_sfd_timeout;
  logic [3:0] cfg_sfd_mismatch_max;
  logic [7:0] cfg_sfd_plus;
  logic [7:0] cfg_sfd_corr;
  logic [7:0] cfg_sfd_false;
  logic [47:0] acq_mf_i;
  logic [47:0] acq_mf_q;
  logic [59:0] acq_mag;
  logic [31:0] acq_mf_index;
  logic [39:0] acq_mf_time;
  logic acq_coh_start;
  logic [31:0] acq_coh_origin;
  logic acq_srch_restart;
  logic [31:0] acq_srch_origin;
  logic acq_coh_strong;
  logic fe_tag_valid;
  logic [31:0] fe_tag_index;
  logic [15:0] fe_tag_ratio;
  logic fe_slip_valid;
  logic fe_slip_late;
  logic [31:0] fe_slip_index;
  logic fe_drift_valid;
  logic [15:0] fe_drift_frac;
  logic [31:0] fe_drift_index;
  logic fpt_rd_req;
  logic [9:0] fpt_rd_tap;
  logic seq_win_req;
  logic [9:0] seq_win_tap;

  logic [2:0] pac_srch_valid;
  logic [83:0] pac_srch_sum;
  logic [29:0] pac_srch_pos;
  logic [31:0] pac_srch_index;
  logic pac_sfd;
  logic [31:0] pac_sfd_index;
  logic [39:0] pac_sfd_time;
  logic pac_done;
  logic pac_error;
  logic [3:0] pac_error_code;
  logic [9:0] pac_peak_tap;
  logic [15:0] pac_symbols;
  logic [1:0] pac_slip_pending;
  logic pac_saturated;
  logic [7:0] pac_slips;
  logic pac_corrected;
  logic pac_reject;
  logic pac_freeze;
  logic [31:0] pac_freeze_index;
  logic [15:0] pac_drift_ref;
  logic [31:0] pac_drift_sum;
  logic pac_trk_valid;
  logic [31:0] pac_trk_re;
  logic [31:0] pac_trk_im;
  logic [31:0] pac_trk_index;
  logic pac_rd_valid;
  logic [447:0] pac_rd_data;
  logic pac_rd_error;
  logic pac_win_valid;
  logic [55:0] pac_win_data;
  logic pac_win_error;

  trn_pac dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_start           (seq_start),
      .seq_arm_index       (seq_arm_index),
      .seq_stop            (seq_stop),
      .seq_cir_hold        (seq_cir_hold),
      .cfg_frame_l         (cfg_frame_l),
      .cfg_frame_s16       (cfg_frame_s16),
      .cfg_frame_sfd16     (cfg_frame_sfd16),
      .cfg_sfd_pattern     (cfg_sfd_pattern),
      .cfg_acq_leak_shift  (cfg_acq_leak_shift),
      .cfg_sfd_timeout     (cfg_sfd_timeout),
      .cfg_sfd_mismatch_max(cfg_sfd_mismatch_max),
      .cfg_sfd_plus        (cfg_sfd_plus),
      .cfg_sfd_corr        (cfg_sfd_corr),
      .cfg_sfd_false       (cfg_sfd_false),
      .acq_mf_i            (acq_mf_i),
      .acq_mf_q            (acq_mf_q),
      .acq_mag             (acq_mag),
      .acq_mf_index        (acq_mf_index),
      .acq_mf_time         (acq_mf_time),
      .acq_coh_start       (acq_coh_start),
      .acq_coh_origin      (acq_coh_origin),
      .acq_srch_restart    (acq_srch_restart),
      .acq_srch_origin     (acq_srch_origin),
      .acq_coh_strong      (acq_coh_strong),
      .fe_tag_valid        (fe_tag_valid),
      .fe_tag_index        (fe_tag_index),
      .fe_tag_ratio        (fe_tag_ratio),
      .fe_slip_valid       (fe_slip_valid),
      .fe_slip_late        (fe_slip_late),
      .fe_slip_index       (fe_slip_index),
      .fe_drift_valid      (fe_drift_valid),
      .fe_drift_frac       (fe_drift_frac),
      .fe_drift_index      (fe_drift_index),
      .fpt_rd_req          (fpt_rd_req),
      .fpt_rd_tap          (fpt_rd_tap),
      .pld_rd_req          (1'b0),
      .pld_rd_tap          ('0),
      .pac_pld_rd_valid    (),
      .seq_win_req         (seq_win_req),
      .seq_win_tap         (seq_win_tap),
      .pac_srch_valid      (pac_srch_valid),
      .pac_srch_sum        (pac_srch_sum),
      .pac_srch_pos        (pac_srch_pos),
      .pac_srch_index      (pac_srch_index),
      .pac_sfd             (pac_sfd),
      .pac_sfd_index       (pac_sfd_index),
      .pac_sfd_time        (pac_sfd_time),
      .pac_done            (pac_done),
      .pac_error           (pac_error),
      .pac_error_code      (pac_error_code),
      .pac_peak_tap        (pac_peak_tap),
      .pac_symbols         (pac_symbols),
      .pac_slip_pending    (pac_slip_pending),
      .pac_saturated       (pac_saturated),
      .pac_slips           (pac_slips),
      .pac_corrected       (pac_corrected),
      .pac_reject          (pac_reject),
      .pac_freeze          (pac_freeze),
      .pac_freeze_index    (pac_freeze_index),
      .pac_drift_ref       (pac_drift_ref),
      .pac_drift_sum       (pac_drift_sum),
      .pac_trk_valid       (pac_trk_valid),
      .pac_trk_re          (pac_trk_re),
      .pac_trk_im          (pac_trk_im),
      .pac_trk_index       (pac_trk_index),
      .pac_rd_valid        (pac_rd_valid),
      .pac_rd_data         (pac_rd_data),
      .pac_rd_error        (pac_rd_error),
      .pac_win_valid       (pac_win_valid),
      .pac_win_data        (pac_win_data),
      .pac_win_error       (pac_win_error)
  );

  // Testbench state

  longint cycle;
  int seed;
  logic [31:0] stream_index;
  logic [31:0] first_index;
  logic [39:0] first_time;

  string test_name;
  int test_errors;
  int test_checks;
  int total_failed;
  int latency_checks;
  int latency_errors;
  bit first_read_after_done;
  bit follow_gain;
  bit trace_on;
  bit early_results;

  // Attempt configuration as latched at seq_start
  int cfg_p;
  int cfg_k;
  int cfg_nsfd;
  int cfg_pattern[16];
  int cfg_plus;
  int cfg_corr;
  int cfg_false;
  int cfg_timeout;
  int cfg_mm_max;
  logic [31:0] arm_index;
  logic [31:0] open_index;
  logic [31:0] search_origin;

  // Model state
  mode_e mode;
  bit hold;
  int unsigned search_sum[1024];
  int ram_i[2][1024];
  int ram_q[2][1024];
  bit ram_known[2][1024];
  int flip_bits[2][1024];
  int committed_set;
  longint coh_cycle;
  int pass_number;
  logic [31:0] pass_start;
  int symbols;
  int scale;
  int peak_tap;
  bit saturated;
  bit pass_reads;
  bit pass_saturated;
  longint metric_re;
  longint metric_im;
  logic [63:0] metric_energy;
  int best_tap;
  int best_value;
  int history_r[MaxPasses];
  int history_d[MaxPasses];
  bit history_erased[MaxPasses];
  int sfd_pass;
  bit freeze_sent;
  int corrections;
  int dut_corrections;
  bit done_seen;
  bit error_seen;
  int error_code_seen;

  // Scheduled stimulus
  tag_t tags[MaxTags];
  int tag_count;
  logic [31:0] slip_index[MaxTags];
  bit slip_late[MaxTags];
  bit slip_sent[MaxTags];
  bit slip_done[MaxTags];
  int slip_count;
  int pending_slip;
  int slips_net;
  int early_shift;
  bit skip_first_read;
  logic [31:0] previous_start;
  logic [31:0] origin_index;
  bit coh_pending;
  bit strong_next;
  bit coh_strong;
  logic [31:0] coh_when;
  logic [31:0] coh_origin;
  int pass_symbol[MaxPasses];
  int pass_symbol_count;
  int tail_symbol;
  int channel_i[1024];
  int channel_q[1024];
  int noise;
  int mag_kind;
  bit coh_origin_valid;
  bit extra_coh_pending;
  longint start_cycle;
  bit release_on_start;
  logic [31:0] drift_sent_index;
  bit drift_sent_any;
  logic [15:0] drift_held_frac;
  logic [31:0] drift_held_index;
  int pass_drift;
  bit level_due;
  bit level_before;
  int band_count;
  int level_size;
  int slip_base;
  int test_sum;
  int test_count;
  bit level_step_on;
  logic [31:0] level_step_index;
  real level_step_factor;
  int level_ratio;
  bit pass_opened;
  int drift_sum;
  int drift_ref;
  plant_t plant_q[$];
  restart_t restarts[$];
  logic [31:0] origin_q[$];
  int restarts_taken;
  int restart_lanes[TRN_LANES];
  int counted_passes;
  bit negative_end;
  bit slow_end;
  int outcome_pass;
  int error_pulses;
  int reject_pulses;
  int level_count;

  // Expected results
  search_t search_q[$];
  event_t expect_q[EvKinds][$];

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL unit_cirram_watchdog_s%0d cycle limit %0d reached in %s", seed, CycleLimit,
               test_name);
      $finish;
    end
  end

  // Result bookkeeping

  function automatic void check(bit ok, string what);
    test_checks++;
    if (!ok) begin
      test_errors++;
      if (test_errors <= 16)
        $display("cirram:   mismatch in %s at cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  task automatic test_begin(string name);
    test_name   = $sformatf("%s_s%0d", name, seed);
    test_errors = 0;
    test_checks = 0;
    $display("cirram: test %s", test_name);
  endtask

  task automatic test_end();
    if (test_errors == 0 && test_checks > 0) begin
      $display("PASS %s (%0d checks)", test_name, test_checks);
    end else begin
      $display("FAIL %s (%0d of %0d checks failed)", test_name, test_errors, test_checks);
      total_failed++;
    end
  endtask

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic string event_name(int kind);
    case (kind)
      EvTrack: return "tracking";
      EvFreeze: return "freeze";
      EvSfd: return "sfd";
      EvReject: return "reject";
      EvError: return "error";
      default: return "done";
    endcase
  endfunction

  // Arithmetic of the accumulator

  function automatic int sat_tap(longint value, inout bit clipped);
    if (value > TapMax) begin
      clipped = 1'b1;
      return TapMax;
    end
    if (value < TapMin) begin
      clipped = 1'b1;
      return TapMin;
    end
    return int'(value);
  endfunction

  function automatic int fold(int gain, int ratio);
    longint product;
    product = (longint'(gain) * ratio + (1 << 13)) >>> 14;
    return (product > ScaleMax) ? ScaleMax : int'(product);
  endfunction

  function automatic int scale_tap(int tap, int gain, inout bit clipped);
    return sat_tap((longint'(tap) * gain + (1 << 13)) >>> 14, clipped);
  endfunction

  function automatic int tap_field(logic [27:0] field);
    return int'($signed(field));
  endfunction

  function automatic logic [39:0] time_of(logic [31:0] index);
    return first_time + 40'(64 * longint'($signed(index - first_index)));
  endfunction

  function automatic bit earlier(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Fold every tag with low < T <= high, in index order
  function automatic int fold_tags(int gain, logic [31:0] low, logic [31:0] high, bit inclusive);
    int result;
    result = gain;
    for (int i = 0; i < tag_count; i++) begin
      if (earlier(
              low, tags[i].index
          ) && (inclusive ? !earlier(
              high, tags[i].index
          ) : earlier(
              tags[i].index, high
          ))) begin
        result = fold(result, tags[i].ratio);
      end
    end
    return result;
  endfunction

  function automatic bit erased_by_tag(logic [31:0] low, logic [31:0] high);
    for (int i = 0; i < tag_count; i++) begin
      if (earlier(low, tags[i].index) && earlier(tags[i].index, high)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected events

  function automatic void expect_event(int kind, longint due, logic [31:0] index, longint re,
                                       longint im, logic [39:0] time_base, int code);
    event_t item;
    item.due = due;
    item.index = index;
    item.re = re;
    item.im = im;
    item.time_base = time_base;
    item.code = code;
    expect_q[kind].push_back(item);
  endfunction

  function automatic void end_attempt_error(int code, longint due);
    expect_event(EvError, due, 32'd0, 0, 0, 40'd0, code);
    mode = ModeEnded;
    foreach (search_q[i]) search_q[i].optional = 1'b1;
  endfunction

  // Account for a pipeline read of one stored word
  function automatic bit read_word(int set, int tap, longint due);
    if (flip_bits[set][tap] == 1) corrections++;
    if (flip_bits[set][tap] >= 2) begin
      $display("cirram:   model: uncorrectable word set %0d tap %0d read", set, tap);
      early_results = 1'b1;
      end_attempt_error(TRN_ERR_RAM, due);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void write_word(int set, int tap, int value_i, int value_q);
    ram_i[set][tap] = value_i;
    ram_q[set][tap] = value_q;
    ram_known[set][tap] = 1'b1;
    flip_bits[set][tap] = 0;
  endfunction

  // Model: one matched filter output in index order

  function automatic void model_search(logic [31:0] index, int magnitude, longint presented,
                                       bit optional);
    int position;
    int search_pass;
    longint sum;
    search_t item;
    if (earlier(index, open_index)) return;

    // Move the search origin at the output of a taken restart
    while (origin_q.size() > 0) begin
      if (earlier(index, origin_q[0])) break;
      search_origin = origin_q.pop_front();
      $display("cirram:   model: search pass 0 again from output %h", search_origin);
    end
    position = int'((index - search_origin) % 32'(cfg_p));
    search_pass = int'((index - search_origin) / 32'(cfg_p));
    if (search_pass == 0) begin
      sum = magnitude;
    end else begin
      if (!optional && !read_word(1 - committed_set, position, presented + ErrorLatency)) return;
      sum = longint'(search_sum[position]) - (search_sum[position] >> cfg_k) + magnitude;
      if (sum > SumMax) begin
        sum = SumMax;
        saturated = 1'b1;
      end
    end
    item.index = index;
    item.sum = int'(sum);
    item.position = position;
    item.presented = presented;
    item.optional = optional;
    search_q.push_back(item);
    if (!optional) begin
      search_sum[position] = int'(sum);
      write_word(1 - committed_set, position, int'(sum), 0);
    end
  endfunction

  // Normalise a tracking vector to 31 bits
  function automatic void track_vector(longint re, longint im, output longint out_re,
                                       output longint out_im);
    longint magnitude_bits;
    int bits;
    int shift;
    magnitude_bits = ((re < 0) ? -re : re) | ((im < 0) ? -im : im);
    bits = 0;
    while (bits < 63 && (magnitude_bits >> bits) != 0) bits++;
    shift  = (bits > 30) ? bits - 30 : 0;
    out_re = re >>> shift;
    out_im = im >>> shift;
  endfunction

  // Rescale the committed CIR after the test pass and commit it
  function automatic bit rescale_pass(int gain, longint due);
    bit clipped;
    int value_i;
    int value_q;
    int best;
    int best_at;
    int source;
    clipped = 1'b0;
    best = -1;
    best_at = 0;
    for (int tap = 0; tap < cfg_p; tap++) begin
      source = (tap + ((pending_slip != 0) ? 1 : 0)) % cfg_p;
      if (!(tap == 0 && skip_first_read) && !read_word(committed_set, source, due)) return 1'b0;
      value_i = scale_tap(ram_i[committed_set][source], gain, clipped);
      value_q = scale_tap(ram_q[committed_set][source], gain, clipped);
      write_word(1 - committed_set, tap, value_i, value_q);
      if (tap >= cfg_p / 4 - PeakWindow && tap <= cfg_p / 4 + PeakWindow && ((value_i < 0 ? -value_i : value_i) +
                                             (value_q < 0 ? -value_q : value_q)) > best) begin
        best = (value_i < 0 ? -value_i : value_i) + (value_q < 0 ? -value_q : value_q);
        best_at = tap;
      end
    end
    committed_set = 1 - committed_set;
    scale = ScaleOne;
    if (pending_slip != 0) begin
      slips_net--;
      pending_slip = 0;
    end
    if (symbols >= 4) peak_tap = best_at;
    if (clipped) saturated = 1'b1;
    return 1'b1;
  endfunction

  // Decide a coherent pass at its last tap
  function automatic void end_pass(longint result_due);
    int r;
    int decision;
    logic [127:0] numerator;
    logic [127:0] quotient;
    longint magnitude;
    bit erased;
    bit test_pass;
    bit test_last;
    bit commit;
    longint track_re;
    longint track_im;
    int correlation;
    int mismatches;
    int nonzero;
    int used_scale;
    int final_scale;
    bit level_pass;
    bit wait_pass;
    bit faint;
    int r_size;
    int normalised;
    int lag;
    bit negative;
    bit slow;

    // Form the normalised metric
    if (!pass_reads) begin
      r = 256;
    end else if (metric_energy == 0) begin
      r = 0;
    end else begin
      magnitude = (metric_re < 0) ? -metric_re : metric_re;
      numerator = 128'(magnitude) * 128'(256) * 128'(symbols);
      quotient  = numerator / 128'(metric_energy);
      if (metric_re >= 0) r = (quotient > 511) ? 511 : int'(quotient);
      else r = (quotient > 512) ? -512 : -int'(quotient);
    end
    decision = (r > cfg_plus) ? 1 : ((r < -cfg_plus) ? -1 : 0);
    erased = erased_by_tag(previous_start, pass_start + 32'(cfg_p));
    test_pass = (sfd_pass >= 0) && (pass_number == sfd_pass + 1 || pass_number == sfd_pass + 2);
    test_last = (sfd_pass >= 0) && (pass_number == sfd_pass + 2);
    r_size = (r < 0) ? -r : r;
    faint = r_size <= cfg_plus / 4;
    level_pass = !test_pass && level_due && !erased && pass_reads && decision != 1 && !faint;
    wait_pass = level_before;
    commit = !erased && decision == 1 && !test_pass && !wait_pass;
    used_scale = scale;
    if (trace_on) begin
      $display(
          "cirram:   model: pass %0d start %h r %0d d %0d erased %0d level %0d%0d commit %0d N %0d scale %0d counted %0d",
          pass_number, pass_start, r, decision, erased, level_pass, wait_pass, commit, symbols,
          scale, counted_passes);
    end

    // Count the passes in band and update the level due flag
    if (!test_pass) begin
      if (erased && pass_reads) level_due = 1'b1;
      if (band_count >= 3) level_due = 1'b1;
      if (commit || level_pass) level_due = 1'b0;
      if (!pass_reads || erased || level_pass || wait_pass) band_count = 0;
      else if (!faint) band_count = (r_size <= cfg_plus) ? band_count + 1 : 0;
    end

    // Report a level pass as a full symbol and a wait pass at the new level
    if (wait_pass) begin
      normalised = (r_size * 256) / level_size;
      r = (r >= 0) ? ((normalised > 511) ? 511 : normalised) :
          ((normalised > 512) ? -512 : -normalised);
      decision = (r > cfg_plus) ? 1 : ((r < -cfg_plus) ? -1 : 0);
    end
    if (level_pass) begin
      level_size  = (r_size < 16) ? 16 : ((r_size > 512) ? 512 : r_size);
      level_ratio = 64 * level_size;
      level_count++;
      $display("cirram:   model: level pass %0d, r %0d, ratio %0d", pass_number, r, level_ratio);
      r = (r > 0) ? 256 : -256;
      decision = (r > 0) ? 1 : -1;
    end
    level_before = level_pass;

    // Send the tracking vector
    if (pass_reads && !erased && decision != 0 && !test_pass) begin
      track_vector(decision * metric_re, decision * metric_im, track_re, track_im);
      expect_event(EvTrack, result_due, pass_start + 32'(cfg_p + TRN_EVENT_LEAD), track_re,
                   track_im, 40'd0, 0);
    end

    // Keep the SFD history
    if (sfd_pass < 0) begin
      history_r[pass_number] = r;
      history_d[pass_number] = decision;
      history_erased[pass_number] = erased;
    end

    // Commit or discard
    if (commit) begin
      committed_set = 1 - committed_set;
      drift_sum += pass_drift;
      if (symbols < 65535) symbols++;
      scale = ScaleOne;
      if (symbols >= 4) peak_tap = best_tap;
      if (pending_slip != 0) begin
        slips_net--;
        pending_slip = 0;
        skip_first_read = 1'b1;
      end
      if (pass_saturated) saturated = 1'b1;
    end else begin
      scale = fold_tags(scale, previous_start, pass_start, 1'b1);
      if (wait_pass) scale = fold(scale, level_ratio);
    end

    // Look for the SFD
    if (sfd_pass < 0 && pass_number >= cfg_nsfd - 1) begin
      correlation = 0;
      mismatches = 0;
      nonzero = 0;
      for (int i = 0; i < cfg_nsfd; i++) begin
        int past;
        past = pass_number - cfg_nsfd + 1 + i;
        if (cfg_pattern[i] != 0) nonzero++;
        if (!history_erased[past]) begin
          correlation += cfg_pattern[i] * history_r[past];
          if (cfg_pattern[i] != history_d[past]) mismatches++;
        end
      end
      if (correlation >= cfg_corr * nonzero) begin
        if (mismatches <= cfg_mm_max) begin
          sfd_pass  = pass_number;
          drift_ref = pass_drift;
          expect_event(EvSfd, result_due, pass_start, 0, 0, time_of(pass_start), 0);
          $display("cirram:   model: SFD at pass %0d, index %h", pass_number, pass_start);
        end else begin
          expect_event(EvReject, result_due, 32'd0, 0, 0, 40'd0, 0);
        end
      end
    end

    // Apply the negative rule to the pass A passes back, and the commit rule to the counted
    // pass that brings the count to 2 * N_sfd
    lag = 0;
    for (int i = cfg_nsfd - 1; i >= 0; i--) if (cfg_pattern[i] != 1) lag = cfg_nsfd - 1 - i;
    negative = coh_strong && sfd_pass < 0 && pass_number >= lag && !history_erased[pass_number-lag] &&
        history_d[pass_number-lag] == -1;
    slow = 1'b0;
    if (!test_pass && !erased && !level_pass && !wait_pass) begin
      counted_passes++;
      slow = coh_strong && counted_passes == 2 * cfg_nsfd && symbols < cfg_nsfd;
    end

    // Freeze the AGC once
    if (!freeze_sent && ((pass_reads && (erased || decision != 1)) || sfd_pass == pass_number)) begin
      freeze_sent = 1'b1;
      expect_event(EvFreeze, result_due, pass_start + 32'(cfg_p + TRN_EVENT_LEAD), 0, 0, 40'd0, 0);
    end

    // Keep the first test pass for the sum
    if (test_pass && !test_last) begin
      test_sum   = erased ? 0 : r;
      test_count = erased ? 0 : 1;
    end

    if (test_last) begin
      if (!erased) begin
        test_sum += r;
        test_count++;
      end
      if (test_count > 0 && test_sum > test_count * cfg_false) begin
        $display("cirram:   model: false SFD, test pass sum %0d over %0d", test_sum, test_count);
        outcome_pass = pass_number;
        end_attempt_error(TRN_ERR_FALSE_SFD, result_due);
        return;
      end
      final_scale = fold_tags(used_scale, previous_start, pass_start, 1'b1);
      if (wait_pass) final_scale = fold(final_scale, level_ratio);
      if (pending_slip != slip_base) begin
        $display("cirram:   model: early slip of the test pass dropped");
        pending_slip = slip_base;
      end
      final_scale = fold_tags(final_scale, pass_start, pass_start + 32'(cfg_p), 1'b0);
      if (final_scale != ScaleOne || pending_slip != 0) begin
        $display("cirram:   model: rescale pass with scale %0d", final_scale);
        if (!rescale_pass(final_scale, result_due + cfg_p + ErrorLatency)) return;
      end
      expect_event(EvDone, result_due + cfg_p + 100, 32'd0, 0, 0, 40'd0, 0);
      outcome_pass = pass_number;
      mode = ModeEnded;
      $display("cirram:   model: done after %0d passes, %0d committed, peak tap %0d, drift %0d %0d",
               pass_number + 1, symbols, peak_tap, drift_sum, drift_ref);
      return;
    end

    // End at the timeout pass or by either rule of the preamble check
    if (sfd_pass < 0 && (pass_number == cfg_timeout || negative || slow)) begin
      $display("cirram:   model: SFD timeout at pass %0d, negative %0d, %0d counted, %0d committed",
               pass_number, negative, counted_passes, symbols);
      negative_end = negative;
      slow_end = slow;
      outcome_pass = pass_number;
      end_attempt_error(TRN_ERR_SFD_TIMEOUT, result_due);
      return;
    end

    // Start the next pass, taking at most one slip at the boundary
    pass_number++;
    pass_opened = 1'b0;
    previous_start = pass_start;
    if (test_pass) begin
      pass_start = pass_start + 32'(cfg_p);
    end else begin
      slip_base  = pending_slip;
      pass_start = pass_start + 32'(cfg_p) + 32'(take_slip(previous_start + 32'(cfg_p)));
    end
    if (pass_number >= MaxPasses) mode = ModeEnded;
  endfunction

  // Start of the pass that opens next, with the slip that its boundary will take
  function automatic logic [31:0] next_pass_start();
    logic [31:0] boundary;
    if (mode == ModeSearch || !pass_opened) return pass_start;
    boundary = pass_start + 32'(cfg_p);
    if (sfd_pass >= 0 && pass_number > sfd_pass) return boundary;
    for (int i = 0; i < slip_count; i++) begin
      if (slip_done[i] || earlier(slip_index[i], origin_index)) continue;
      if (!earlier(slip_index[i], boundary)) continue;
      return boundary + (slip_late[i] ? 32'd1 : 32'd0);
    end
    return boundary;
  endfunction

  // Take the lowest waiting slip below the boundary, return 1 for a late one
  function automatic int take_slip(logic [31:0] boundary);
    for (int i = 0; i < slip_count; i++) begin
      if (slip_done[i]) continue;
      if (earlier(slip_index[i], origin_index)) begin
        slip_done[i] = 1'b1;
        continue;
      end
      if (!earlier(slip_index[i], boundary)) continue;
      slip_done[i] = 1'b1;
      if (slip_late[i]) begin
        slips_net++;
        $display("cirram:   model: late slip %h taken, pass %0d starts one output later",
                 slip_index[i], pass_number);
        return 1;
      end
      if (pending_slip == 0) begin
        pending_slip = -1;
        early_shift++;
        $display("cirram:   model: early slip %h taken at pass %0d", slip_index[i], pass_number);
      end else begin
        $display("cirram:   model: early slip %h dropped at pass %0d", slip_index[i], pass_number);
      end
      return 0;
    end
    return 0;
  endfunction

  function automatic void model_coherent(logic [31:0] index, int value_i, int value_q,
                                         longint presented, int lane);
    int tap;
    int committed_i;
    int committed_q;
    int source;
    int scaled_i;
    int scaled_q;
    int new_i;
    int new_q;
    int value;
    bit clipped;
    if (earlier(index, pass_start)) return;
    tap = int'(index - pass_start);

    // Open the pass
    if (tap == 1) skip_first_read = 1'b0;
    if (tap == 0) begin
      pass_opened = 1'b1;
      pass_reads = (symbols > 0);
      pass_drift = (drift_held_index == pass_start) ? int'($signed(drift_held_frac)) : 0;
      pass_saturated = 1'b0;
      metric_re = 0;
      metric_im = 0;
      metric_energy = 0;
      best_tap = 0;
      best_value = -1;
    end

    // Update one tap
    clipped = 1'b0;
    if (pass_reads) begin
      source = (tap + ((pending_slip != 0) ? 1 : 0)) % cfg_p;
      if (!(tap == 0 && skip_first_read)) begin
        if (!read_word(committed_set, source, presented + ErrorLatency)) return;
      end
      committed_i = ram_i[committed_set][source];
      committed_q = ram_q[committed_set][source];
      scaled_i = scale_tap(committed_i, scale, clipped);
      scaled_q = scale_tap(committed_q, scale, clipped);
      new_i = sat_tap(longint'(scaled_i) + value_i, clipped);
      new_q = sat_tap(longint'(scaled_q) + value_q, clipped);
      if (tap >= peak_tap - 2 && tap <= peak_tap + 2) begin
        metric_re += longint'(value_i) * scaled_i + longint'(value_q) * scaled_q;
        metric_im += longint'(value_q) * scaled_i - longint'(value_i) * scaled_q;
        metric_energy += 64'(longint'(scaled_i) * scaled_i) + 64'(longint'(scaled_q) * scaled_q);
      end
    end else begin
      new_i = value_i;
      new_q = value_q;
    end
    if (clipped) pass_saturated = 1'b1;
    write_word(1 - committed_set, tap, new_i, new_q);

    // Track the peak of the pass
    value = (new_i < 0 ? -new_i : new_i) + (new_q < 0 ? -new_q : new_q);
    if (tap >= cfg_p / 4 - PeakWindow && tap <= cfg_p / 4 + PeakWindow && value > best_value) begin
      best_value = value;
      best_tap   = tap;
    end

    if (tap == cfg_p - 1) end_pass(presented + ((lane == 2) ? 1 : 0) + ResultLatency);
  endfunction

  function automatic void model_output(logic [31:0] index, int value_i, int value_q, int magnitude,
                                       longint presented, int lane);
    case (mode)
      ModeSearch: begin
        if (coh_cycle >= 0 && presented >= coh_cycle) begin
          if (presented == coh_cycle) model_search(index, magnitude, presented, 1'b1);
          mode = ModeCoherent;
        end else begin
          model_search(index, magnitude, presented, 1'b0);
        end
        if (mode == ModeCoherent) model_coherent(index, value_i, value_q, presented, lane);
      end
      ModeCoherent: model_coherent(index, value_i, value_q, presented, lane);
      default: ;
    endcase
  endfunction

  // Stimulus

  function automatic real gain_at(logic [31:0] index);
    real gain;
    gain = 1.0;
    for (int i = 0; i < tag_count; i++) begin
      if (!earlier(index, tags[i].index)) begin
        gain = gain * tags[i].level * real'(tags[i].ratio) / 16384.0;
      end
    end
    if (level_step_on && !earlier(index, level_step_index)) gain = gain * level_step_factor;
    return gain;
  endfunction

  function automatic int clamp_output(real value);
    int rounded;
    rounded = $rtoi(value + ((value < 0) ? -0.5 : 0.5));
    if (rounded > 16256) return 16256;
    if (rounded < -16256) return -16256;
    return rounded;
  endfunction

  // Draw one matched filter output
  task automatic draw_output(logic [31:0] index, output int value_i, output int value_q,
                             output int magnitude);
    int  tap;
    int  pass;
    int  symbol;
    real gain;
    if (mode == ModeCoherent && !earlier(
            index, pass_start
        ) && earlier(
            index, pass_start + 32'(cfg_p)
        )) begin
      tap  = (int'(index - pass_start) + early_shift) % cfg_p;
      pass = pass_number;
    end else begin
      tap  = int'((index - coh_origin) % 32'(cfg_p));
      pass = int'((index - coh_origin) / 32'(cfg_p));
    end
    if (coh_origin_valid && !earlier(index, coh_origin)) begin
      symbol = (pass < pass_symbol_count) ? pass_symbol[pass] : tail_symbol;
      if (symbol == RandomSign) symbol = ($urandom_range(1) == 1) ? 1 : -1;
      gain = follow_gain ? gain_at(index) : 1.0;
      value_i = clamp_output(gain * real'(symbol * channel_i[tap] + rand_range(-noise, noise)));
      value_q = clamp_output(gain * real'(symbol * channel_q[tap] + rand_range(-noise, noise)));
    end else begin
      value_i = rand_range(-200, 200);
      value_q = rand_range(-200, 200);
    end
    case (mag_kind)
      1: magnitude = (1 << TRN_MAG_W) - 1;
      2: magnitude = rand_range(0, 255);
      3: magnitude = (rand_range(0, 9) == 0) ? (1 << TRN_MAG_W) - 1 : rand_range(0, 4095);
      default: magnitude = int'($urandom_range((1 << TRN_MAG_W) - 1));
    endcase
  endtask

  // Plant bit errors in one stored word
  task automatic inject(int set, int tap, logic [63:0] mask);
    logic [7:0] address;
    address = 8'(set * 128 + tap / 8);
    case (tap % 8)
      0: dut.u_ram.g_bank[0].u_bank.inject_flip(address, mask);
      1: dut.u_ram.g_bank[1].u_bank.inject_flip(address, mask);
      2: dut.u_ram.g_bank[2].u_bank.inject_flip(address, mask);
      3: dut.u_ram.g_bank[3].u_bank.inject_flip(address, mask);
      4: dut.u_ram.g_bank[4].u_bank.inject_flip(address, mask);
      5: dut.u_ram.g_bank[5].u_bank.inject_flip(address, mask);
      6: dut.u_ram.g_bank[6].u_bank.inject_flip(address, mask);
      default: dut.u_ram.g_bank[7].u_bank.inject_flip(address, mask);
    endcase
  endtask

  // Plant bit errors when the stream reaches an output, in index order
  function automatic void schedule_plant(logic [31:0] when, bit committed, int tap, int count);
    plant_t item;
    int at;
    item.when = when;
    item.committed = committed;
    item.tap = tap;
    item.count = count;
    at = plant_q.size();
    while (at > 0 && earlier(when, plant_q[at-1].when)) at--;
    plant_q.insert(at, item);
  endfunction

  function automatic logic [63:0] flip_mask(int count);
    logic [63:0] mask;
    int first;
    int second;
    first = rand_range(0, 62);
    mask  = 64'd1 << first;
    if (count >= 2) begin
      second = rand_range(0, 61);
      if (second >= first) second++;
      mask |= 64'd1 << second;
    end
    return mask;
  endfunction

  task automatic plant(int set, int tap, int count);
    logic [63:0] mask;
    mask = flip_mask(count);
    $display("cirram:   plant %0d flipped bits in set %0d tap %0d (mask %h)", count, set, tap,
             mask);
    inject(set, tap, mask);
    flip_bits[set][tap] += count;
  endtask

  // Checks of the unit outputs, once per cycle

  function automatic void check_event(int kind, bit pulse, logic [31:0] index, longint re,
                                      longint im, logic [39:0] time_base, int code);
    event_t item;
    if (!pulse) return;
    // Results of the failing pass may come before its pac_error
    if (expect_q[kind].size() == 0 && early_results && !error_seen && kind != EvError &&
        kind != EvDone) begin
      $display("cirram:   %s event of the failing pass before pac_error, index %h", event_name(kind
               ), index);
      return;
    end
    if (expect_q[kind].size() == 0) begin
      check(1'b0, $sformatf(
            "unexpected %s event (index %h, code %0d, model pass %0d)",
            event_name(
                kind
            ),
            index,
            code,
            pass_number
            ));
      return;
    end
    item = expect_q[kind].pop_front();
    case (kind)
      EvTrack:
      check(index == item.index && re == item.re && im == item.im, $sformatf(
            "tracking index %h (%0d, %0d), expected %h (%0d, %0d)",
            index,
            re,
            im,
            item.index,
            item.re,
            item.im
            ));
      EvFreeze:
      check(index == item.index, $sformatf("freeze index %h, expected %h", index, item.index));
      EvSfd:
      check(
          index == item.index && time_base == item.time_base, $sformatf(
          "SFD index %h time %h, expected %h time %h", index, time_base, item.index, item.time_base
          ));
      EvError: begin
        check(code == item.code, $sformatf("error code %0d, expected %0d", code, item.code));
        if (code == TRN_ERR_SFD_TIMEOUT) begin
          $display("cirram:   SFD timeout %0d cycles after the end of its pass",
                   cycle - item.due + ResultLatency);
        end
      end
      default: check(1'b1, "");
    endcase
  endfunction

  task automatic check_outputs();
    search_t item;
    logic [31:0] index;

    // Match the returned search sums in stream order
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      if (pac_srch_valid[lane]) begin
        index = pac_srch_index + 32'(lane);
        if (earlier(index, open_index) && cycle - start_cycle <= SearchLatency + 2) continue;
        while (search_q.size() > 0 && search_q[0].optional && search_q[0].index != index) begin
          void'(search_q.pop_front());
        end
        if (search_q.size() == 0) begin
          check(1'b0, $sformatf("unexpected search sum for output %h", index));
        end else begin
          item = search_q.pop_front();
          check(
              index == item.index && int'(pac_srch_sum[28*lane+:28]) == item.sum &&
                int'(pac_srch_pos[10*lane+:10]) == item.position,
              $sformatf(
              "search output %h sum %0d position %0d, expected output %h sum %0d position %0d",
              index,
              pac_srch_sum[28*lane+:28],
              pac_srch_pos[10*lane+:10],
              item.index,
              item.sum,
              item.position
              ));
          check(cycle - item.presented == SearchLatency, $sformatf(
                "search sum of output %h after %0d cycles", index, cycle - item.presented));
        end
      end
    end
    while (search_q.size() > 0 && search_q[0].optional && cycle - search_q[0].presented > SearchLatency) begin
      void'(search_q.pop_front());
    end
    if (search_q.size() > 0 && cycle - search_q[0].presented > SearchLatency) begin
      check(1'b0, $sformatf("search sum of output %h missing", search_q[0].index));
      void'(search_q.pop_front());
    end

    // Match the events
    check_event(EvTrack, pac_trk_valid, pac_trk_index, longint'($signed(pac_trk_re)),
                longint'($signed(pac_trk_im)), 40'd0, 0);
    check_event(EvFreeze, pac_freeze, pac_freeze_index, 0, 0, 40'd0, 0);
    check_event(EvSfd, pac_sfd, pac_sfd_index, 0, 0, pac_sfd_time, 0);
    check_event(EvReject, pac_reject, 32'd0, 0, 0, 40'd0, 0);
    check_event(EvError, pac_error, 32'd0, 0, 0, 40'd0, int'(pac_error_code));
    check_event(EvDone, pac_done, 32'd0, 0, 0, 40'd0, 0);
    for (int kind = 0; kind < EvKinds; kind++) begin
      if (expect_q[kind].size() > 0 && expect_q[kind][0].due < cycle) begin
        check(1'b0, $sformatf(
              "%s event missing, due at cycle %0d", event_name(kind), expect_q[kind][0].due));
        void'(expect_q[kind].pop_front());
      end
    end

    // Expect the peak tap at P/4 while the attempt searches
    if (mode == ModeSearch && cycle > start_cycle + 1) begin
      check(int'(pac_peak_tap) == cfg_p / 4, $sformatf(
            "peak tap %0d in search, expected %0d", pac_peak_tap, cfg_p / 4));
    end

    // Check the committed state with the outcome
    if (pac_done) begin
      done_seen = 1'b1;
      first_read_after_done = 1'b1;
      check(
          int'(pac_symbols) == symbols && int'(pac_peak_tap) == peak_tap &&
            pac_slip_pending == 2'd0 && pac_slips == 8'(slips_net) && pac_saturated == saturated &&
            pac_drift_sum == 32'(drift_sum) && pac_drift_ref == 16'(drift_ref),
          $sformatf(
          "at done symbols %0d peak %0d slip %0d slips %0d saturated %0d drift %0d %0d, expected %0d %0d 0 %0d %0d %0d %0d",
          pac_symbols,
          pac_peak_tap,
          pac_slip_pending,
          pac_slips,
          pac_saturated,
          $signed(
              pac_drift_sum
          ),
          $signed(
              pac_drift_ref
          ),
          symbols,
          peak_tap,
          slips_net,
          saturated,
          drift_sum,
          drift_ref
          ));
    end
    if (pac_error) begin
      $display("cirram:   pac_error with code %0d at cycle %0d", pac_error_code, cycle);
      error_pulses++;
      error_seen = 1'b1;
      error_code_seen = int'(pac_error_code);
    end
    if (pac_corrected) dut_corrections++;
    if (pac_reject) reject_pulses++;
  endtask

  // Cycle driver

  // Check the cycle and return the one-cycle controls to idle
  task automatic begin_cycle();
    check_outputs();
    seq_start <= 1'b0;
    seq_stop <= 1'b0;
    acq_coh_start <= 1'b0;
    acq_srch_restart <= 1'b0;
    acq_coh_strong <= ^stream_index[5:3];
    fe_tag_valid <= 1'b0;
    fe_slip_valid <= 1'b0;
    fe_drift_valid <= 1'b0;
  endtask

  // Present the next three outputs and the scheduled events
  task automatic finish_cycle();
    int value_i;
    int value_q;
    int magnitude;
    logic [31:0] index;
    index = stream_index + 32'(TRN_LANES);
    stream_index = index;

    // Plant a scheduled error before the outputs that read it
    while (plant_q.size() > 0) begin
      plant_t item;
      if (earlier(index, plant_q[0].when)) break;
      item = plant_q.pop_front();
      plant(item.committed ? committed_set : 1 - committed_set, item.tap, item.count);
    end

    // Send the coherent start
    if (coh_pending && !earlier(index, coh_when)) begin
      coh_pending = 1'b0;
      acq_coh_start  <= 1'b1;
      acq_coh_origin <= coh_origin;
      acq_coh_strong <= strong_next;
      if (mode == ModeSearch && !hold) begin
        coh_cycle = cycle;
        coh_strong = strong_next;
        pass_start = coh_origin;
        pass_number = 0;
        pass_opened = 1'b0;
        level_due = 1'b0;
        level_before = 1'b0;
        slip_base = 0;
        band_count = 0;
        counted_passes = 0;
        negative_end = 1'b0;
        slow_end = 1'b0;
        origin_index = coh_origin;
        previous_start = coh_origin - 32'(cfg_p);
        $display("cirram:   coherent start at cycle %0d, origin %h, strong %0d", cycle, coh_origin,
                 coh_strong);
      end
    end else if (extra_coh_pending) begin
      extra_coh_pending = 1'b0;
      acq_coh_start  <= 1'b1;
      acq_coh_origin <= index + 32'(300);
      acq_coh_strong <= !coh_strong;
      $display("cirram:   second coherent start at cycle %0d, to be ignored", cycle);
    end

    // Send a search restart exactly its lead ahead of its origin
    foreach (restarts[i]) begin
      if (!restarts[i].sent && $signed(restarts[i].origin - index) < 3 * restarts[i].lead + 3) begin
        restarts[i].sent = 1'b1;
        acq_srch_restart <= 1'b1;
        acq_srch_origin  <= restarts[i].origin;
        if (mode == ModeSearch && coh_cycle < 0) begin
          origin_q.push_back(restarts[i].origin);
          restarts_taken++;
          restart_lanes[(restarts[i].origin-first_index)%TRN_LANES]++;
          $display("cirram:   search restart at cycle %0d, origin %h, %0d cycles ahead", cycle,
                   restarts[i].origin, restarts[i].lead);
        end else begin
          $display("cirram:   search restart at cycle %0d outside search, to be ignored", cycle);
        end
        break;
      end
    end

    // Send one gain tag ahead of its output
    for (int i = 0; i < tag_count; i++) begin
      if (!tags[i].sent && $signed(tags[i].index - index) < 40) begin
        tags[i].sent = 1'b1;
        fe_tag_valid <= 1'b1;
        fe_tag_index <= tags[i].index;
        fe_tag_ratio <= 16'(tags[i].ratio);
        break;
      end
    end

    // Send one slip ahead of its output
    for (int i = 0; i < slip_count; i++) begin
      if (!slip_sent[i] && $signed(slip_index[i] - index) < 40) begin
        slip_sent[i] = 1'b1;
        fe_slip_valid <= 1'b1;
        fe_slip_index <= slip_index[i];
        fe_slip_late  <= slip_late[i];
        break;
      end
    end

    // Send the drift event of the next pass start, now and then with a wrong index
    if (mode == ModeCoherent || (coh_cycle >= 0 && mode == ModeSearch)) begin
      logic [31:0] next_start;
      next_start = next_pass_start();
      if ((!drift_sent_any || drift_sent_index != next_start) && $signed(
              next_start - index
          ) < 30) begin
        drift_sent_any   = 1'b1;
        drift_sent_index = next_start;
        drift_held_frac  = 16'($urandom());
        drift_held_index = ($urandom_range(0, 7) == 0) ? next_start + 32'd1 : next_start;
        fe_drift_valid <= 1'b1;
        fe_drift_frac  <= drift_held_frac;
        fe_drift_index <= drift_held_index;
      end
    end

    // Present the outputs
    acq_mf_index <= index;
    acq_mf_time  <= time_of(index);
    for (int lane = 0; lane < TRN_LANES; lane++) begin
      draw_output(index + 32'(lane), value_i, value_q, magnitude);
      acq_mf_i[16*lane+:16] <= 16'(value_i);
      acq_mf_q[16*lane+:16] <= 16'(value_q);
      acq_mag[20*lane+:20]  <= 20'(magnitude);
      model_output(index + 32'(lane), value_i, value_q, magnitude, cycle, lane);
    end
  endtask

  // Run every cycle from one process, tests act after cycle_done
  event cycle_done;
  bit   driver_on;
  always @(negedge clk) begin
    if (driver_on) begin
      begin_cycle();
      finish_cycle();
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Run until the attempt has ended and every expected event was seen
  task automatic run_to_outcome(int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      step();
      waited++;
      if (mode == ModeEnded && (done_seen || error_seen)) begin
        bit pending;
        pending = 1'b0;
        for (int kind = 0; kind < EvKinds; kind++) if (expect_q[kind].size() > 0) pending = 1'b1;
        if (!pending) break;
      end
    end
    check(mode == ModeEnded && (done_seen || error_seen), $sformatf(
          "attempt without outcome after %0d cycles", limit));
  endtask

  // Drop the expectations of an attempt that ends
  function automatic void clear_expected();
    search_q.delete();
    for (int kind = 0; kind < EvKinds; kind++) expect_q[kind].delete();
  endfunction

  // Attempt control

  typedef struct {
    int length;
    bit s16;
    bit sfd16;
    logic [31:0] pattern;
    int leak;
    int timeout;
    int mismatch_max;
    int plus;
    int corr;
    int false_limit;
  } config_t;

  function automatic config_t default_config(int length, bit s16);
    config_t config_value;
    config_value.length = length;
    config_value.s16 = s16;
    config_value.sfd16 = 1'b0;
    // 0, +1, 0, -1, +1, 0, 0, -1 from value 0 up
    config_value.pattern = 32'h0000_C1C4;
    config_value.leak = 3;
    config_value.timeout = 60;
    config_value.mismatch_max = 1;
    config_value.plus = 128;
    config_value.corr = 128;
    config_value.false_limit = 128;
    return config_value;
  endfunction

  function automatic int pattern_value(logic [1:0] code);
    case (code)
      TRN_TERN_PLUS: return 1;
      TRN_TERN_MINUS: return -1;
      default: return 0;
    endcase
  endfunction

  // Pulse seq_start with the configuration, then scramble the ports
  task automatic start_attempt(config_t config_value, int arm_ahead);
    step();
    clear_expected();
    if (release_on_start) begin
      rst_n <= 1'b1;
      release_on_start = 1'b0;
    end
    seq_start <= 1'b1;
    arm_index = stream_index + 32'(TRN_LANES + arm_ahead);
    seq_arm_index <= arm_index;
    cfg_frame_l <= 7'(config_value.length);
    cfg_frame_s16 <= config_value.s16;
    cfg_frame_sfd16 <= config_value.sfd16;
    cfg_sfd_pattern <= config_value.pattern;
    cfg_acq_leak_shift <= 3'(config_value.leak);
    cfg_sfd_timeout <= 12'(config_value.timeout);
    cfg_sfd_mismatch_max <= 4'(config_value.mismatch_max);
    cfg_sfd_plus <= 8'(config_value.plus);
    cfg_sfd_corr <= 8'(config_value.corr);
    cfg_sfd_false <= 8'(config_value.false_limit);

    // Latch the model copy
    cfg_p = 2 * config_value.length * (config_value.s16 ? 16 : 4);
    cfg_k = (config_value.leak == 0) ? 1 : config_value.leak;
    cfg_nsfd = config_value.sfd16 ? 16 : 8;
    for (int i = 0; i < 16; i++) cfg_pattern[i] = pattern_value(config_value.pattern[2*i+:2]);
    cfg_plus = config_value.plus;
    cfg_corr = config_value.corr;
    cfg_false = config_value.false_limit;
    cfg_timeout = config_value.timeout;
    cfg_mm_max = config_value.mismatch_max;
    open_index = arm_index + 32'(cfg_p);
    search_origin = open_index;
    origin_q.delete();
    restarts.delete();
    start_cycle = cycle;
    mode = ModeSearch;
    coh_cycle = -1;
    coh_pending = 1'b0;
    strong_next = 1'b1;
    coh_strong = 1'b0;
    extra_coh_pending = 1'b0;
    coh_origin_valid = 1'b0;
    symbols = 0;
    scale = ScaleOne;
    peak_tap = cfg_p / 4;
    saturated = 1'b0;
    sfd_pass = -1;
    freeze_sent = 1'b0;
    pass_number = 0;
    tag_count = 0;
    slip_count = 0;
    early_results = 1'b0;
    pending_slip = 0;
    slips_net = 0;
    early_shift = 0;
    skip_first_read = 1'b0;
    level_step_on = 1'b0;
    drift_sum = 0;
    drift_ref = 0;
    drift_sent_any = 1'b0;
    corrections = 0;
    dut_corrections = 0;
    done_seen = 1'b0;
    error_seen = 1'b0;
    error_code_seen = 0;
    error_pulses = 0;
    reject_pulses = 0;
    level_count = 0;
    counted_passes = 0;
    negative_end = 1'b0;
    slow_end = 1'b0;
    outcome_pass = -1;
    plant_q.delete();
    $display("cirram:   attempt L=%0d S=%0d P=%0d k=%0d, arm %h", config_value.length,
             config_value.s16 ? 16 : 4, cfg_p, cfg_k, arm_index);

    // Scramble the configuration ports, the unit keeps its copy
    step();
    cfg_frame_l <= 7'($urandom());
    cfg_frame_s16 <= 1'($urandom());
    cfg_frame_sfd16 <= 1'($urandom());
    cfg_sfd_pattern <= $urandom();
    cfg_acq_leak_shift <= 3'($urandom());
    cfg_sfd_timeout <= 12'($urandom());
    cfg_sfd_mismatch_max <= 4'($urandom());
    cfg_sfd_plus <= 8'($urandom());
    cfg_sfd_corr <= 8'($urandom());
    cfg_sfd_false <= 8'($urandom());
  endtask

  task automatic stop_attempt();
    step();
    seq_stop <= 1'b1;
    step();
    clear_expected();
    mode = ModeIdle;
    origin_q.delete();
  endtask

  // Schedule coherent accumulation with a channel and a symbol list
  task automatic schedule_coherent(int lead_cycles, int peak_amplitude, int noise_amplitude,
                                   int peak_offset = 0);
    real angle;
    coh_origin = stream_index + 32'(3 * lead_cycles);
    coh_when = stream_index + 32'(3 * (lead_cycles - 40));
    coh_pending = 1'b1;
    coh_origin_valid = 1'b1;
    noise = noise_amplitude;
    for (int tap = 0; tap < cfg_p; tap++) begin
      channel_i[tap] = rand_range(-noise_amplitude, noise_amplitude);
      channel_q[tap] = rand_range(-noise_amplitude, noise_amplitude);
    end
    angle = real'(rand_range(0, 359)) * 3.14159265 / 180.0;
    channel_i[cfg_p/4] = $rtoi(peak_amplitude * $cos(angle));
    channel_q[cfg_p/4] = $rtoi(peak_amplitude * $sin(angle));
    for (int path = 1; path <= 4; path++) begin
      channel_i[cfg_p/4+path] = rand_range(-peak_amplitude / 3, peak_amplitude / 3);
      channel_q[cfg_p/4+path] = rand_range(-peak_amplitude / 3, peak_amplitude / 3);
    end

    // Move the strongest path away from P/4, which then holds half of it
    if (peak_offset != 0) begin
      channel_i[cfg_p/4+peak_offset] = channel_i[cfg_p/4];
      channel_q[cfg_p/4+peak_offset] = channel_q[cfg_p/4];
      channel_i[cfg_p/4] = channel_i[cfg_p/4] / 2;
      channel_q[cfg_p/4] = channel_q[cfg_p/4] / 2;
    end
  endtask

  // Preamble symbols, then the SFD pattern, then the given tail
  task automatic frame_symbols(int preamble, int tail);
    pass_symbol_count = 0;
    for (int j = 0; j < preamble; j++) pass_symbol[pass_symbol_count++] = 1;
    for (int i = 0; i < cfg_nsfd; i++) pass_symbol[pass_symbol_count++] = cfg_pattern[i];
    tail_symbol = tail;
  endtask

  function automatic void add_slip(logic [31:0] index, bit late);
    slip_index[slip_count] = index;
    slip_late[slip_count]  = late;
    slip_sent[slip_count]  = 1'b0;
    slip_done[slip_count]  = 1'b0;
    slip_count++;
  endfunction

  function automatic void add_tag(logic [31:0] index, int ratio);
    tags[tag_count].index = index;
    tags[tag_count].ratio = ratio;
    tags[tag_count].level = 1.0;
    tags[tag_count].sent  = 1'b0;
    tag_count++;
  endfunction

  // A gain step whose ratio cancels only part of a change of the channel level
  function automatic void add_level_tag(logic [31:0] index, int ratio, real level);
    add_tag(index, ratio);
    tags[tag_count-1].level = level;
  endfunction

  // Read ports

  task automatic read_first_path(int tap, int exact_latency);
    int got_i;
    int got_q;
    int waited;
    bit want_error;
    bit want_corrected;
    int set;
    step();
    fpt_rd_req <= 1'b1;
    fpt_rd_tap <= 10'(tap);
    set = committed_set;
    want_error = 1'b0;
    want_corrected = 1'b0;
    for (int k = 0; k < TRN_FPT_TAPS; k++) begin
      if (flip_bits[set][tap+k] >= 2) want_error = 1'b1;
      if (flip_bits[set][tap+k] == 1) want_corrected = 1'b1;
    end
    if (want_error && mode != ModeIdle) begin
      expect_event(EvError, cycle + 3 + ErrorLatency, 32'd0, 0, 0, 40'd0, TRN_ERR_RAM);
    end
    waited = 0;
    do begin
      step();
      waited++;
    end while (!pac_rd_valid && waited < 40);
    fpt_rd_req <= 1'b0;
    check(pac_rd_valid, $sformatf("no first-path read data for tap %0d", tap));
    if (exact_latency > 0 && first_read_after_done) begin
      latency_checks++;
      if (waited != exact_latency) begin
        latency_errors++;
        $display("cirram:   first-path read of tap %0d right after pac_done took %0d cycles", tap,
                 waited);
      end
    end else if (exact_latency > 0) begin
      check(waited == exact_latency, $sformatf(
            "first-path read of tap %0d took %0d cycles", tap, waited));
    end
    first_read_after_done = 1'b0;
    check(pac_rd_error == want_error, $sformatf(
          "first-path read of tap %0d error flag %0d", tap, pac_rd_error));
    check(pac_corrected == want_corrected, $sformatf(
          "first-path read of tap %0d corrected flag %0d, expected %0d",
          tap,
          pac_corrected,
          want_corrected
          ));
    if (want_corrected) corrections++;
    for (int k = 0; k < TRN_FPT_TAPS; k++) begin
      if (flip_bits[set][tap+k] < 2) begin
        got_i = tap_field(pac_rd_data[56*k+:28]);
        got_q = tap_field(pac_rd_data[56*k+28+:28]);
        check(ram_known[set][tap+k] && got_i == ram_i[set][tap+k] && got_q == ram_q[set][tap+k],
              $sformatf(
              "first-path tap %0d (%0d, %0d), expected (%0d, %0d)",
              tap + k,
              got_i,
              got_q,
              ram_i[set][tap+k],
              ram_q[set][tap+k]
              ));
      end
    end
  endtask

  task automatic read_window(int tap);
    int waited;
    int set;
    step();
    seq_win_req <= 1'b1;
    seq_win_tap <= 10'(tap);
    set = committed_set;
    waited = 0;
    do begin
      step();
      waited++;
    end while (!pac_win_valid && waited < 40);
    seq_win_req <= 1'b0;
    check(pac_win_valid && waited >= 3 && waited <= 6, $sformatf(
          "window read of tap %0d valid after %0d cycles", tap, waited));
    check(pac_win_error == (flip_bits[set][tap] >= 2), $sformatf(
          "window read of tap %0d error flag %0d", tap, pac_win_error));
    check(pac_corrected == (flip_bits[set][tap] == 1), $sformatf(
          "window read of tap %0d corrected flag %0d", tap, pac_corrected));
    if (flip_bits[set][tap] == 1) corrections++;
    if (flip_bits[set][tap] < 2) begin
      check(ram_known[set][tap] && tap_field(pac_win_data[27:0]) == ram_i[set][tap] && tap_field(
            pac_win_data[55:28]) == ram_q[set][tap], $sformatf(
            "window tap %0d (%0d, %0d), expected (%0d, %0d), other set (%0d, %0d)",
            tap,
            tap_field(
                pac_win_data[27:0]
            ),
            tap_field(
                pac_win_data[55:28]
            ),
            ram_i[set][tap],
            ram_q[set][tap]
            , ram_i[1-set][tap],
            ram_q[1-set][tap]
            ));
    end
  endtask

  // Read the whole committed CIR through both ports
  task automatic read_cir(bit window_too);
    for (int tap = 0; tap < cfg_p; tap += TRN_FPT_TAPS) read_first_path(tap, 3);
    if (window_too) begin
      for (int i = 0; i < 24; i++) read_window(rand_range(0, cfg_p - 1));
    end
  endtask

  task automatic check_corrections();
    check(dut_corrections == corrections, $sformatf(
          "%0d corrected pulses, expected %0d", dut_corrections, corrections));
  endtask

  // Tests

  // Hold reset with the stream running, release it with the next seq_start
  task automatic reset_unit(int length);
    step();
    rst_n <= 1'b0;
    committed_set = 0;
    drift_held_frac = 16'd0;
    drift_held_index = 32'd0;
    mode = ModeIdle;
    clear_expected();
    repeat (length) step();
    release_on_start = 1'b1;
  endtask

  // Search sums over several code lengths and leak shifts
  task automatic test_search();
    config_t config_value;
    test_begin("unit_cirram_search");
    config_value = default_config(16, 1'b0);
    config_value.leak = rand_range(1, 7);
    mag_kind = 0;
    start_attempt(config_value, 0);
    run_cycles(20 * 43);
    config_value = default_config(127, 1'b0);
    config_value.leak = 0;
    mag_kind = 3;
    start_attempt(config_value, 17);
    run_cycles(6 * 340);
    config_value = default_config(31, 1'b1);
    config_value.leak = 7;
    mag_kind = 0;
    start_attempt(config_value, 4);
    run_cycles(5 * 331);
    check(!pac_saturated && !error_seen, "saturated or error in search");
    stop_attempt();
    run_cycles(30);
    test_end();
  endtask

  // Full-scale magnitudes toward the largest reachable sum
  task automatic test_search_ceiling();
    config_t config_value;
    test_begin("unit_cirram_search_ceiling");
    config_value = default_config(16, 1'b0);
    config_value.leak = 7;
    mag_kind = 1;
    start_attempt(config_value, 1);
    run_cycles(1200 * 43);
    $display("cirram:   search sum at position 0 is %0d of %0d", search_sum[0], SumMax);
    check(search_sum[0] > (1 << 26), "search sums did not grow");
    check(!pac_saturated && !error_seen, "saturated or error in search");
    stop_attempt();
    test_end();
  endtask

  // A clean frame: preamble, SFD, then the gap
  task automatic test_clean(int length, bit s16, int preamble, int peak_offset);
    config_t config_value;
    test_begin($sformatf("unit_cirram_clean_l%0d_s%0d", length, s16 ? 16 : 4));
    config_value = default_config(length, s16);
    mag_kind = 2;
    start_attempt(config_value, rand_range(0, 20));
    run_cycles(2 * cfg_p / 3 + 10);
    schedule_coherent(cfg_p / 3 + 60, 3000, 40, peak_offset);
    frame_symbols(preamble, 0);
    run_to_outcome((preamble + 20) * cfg_p / 3 + 400);
    check(done_seen, "no pac_done");
    read_cir(1'b1);
    check_corrections();
    test_end();
  endtask

  // Random symbols, thresholds and noise
  task automatic test_random(string name, int rounds, bit with_restarts, bit no_preamble = 1'b0);
    config_t config_value;
    test_begin(name);
    for (int round = 0; round < rounds; round++) begin
      bit s16;
      int length;
      s16 = $urandom_range(1);
      length = s16 ? rand_range(16, 32) : rand_range(16, 64);
      config_value = default_config(length, s16);
      config_value.sfd16 = $urandom_range(1);
      config_value.pattern = $urandom();
      config_value.timeout = rand_range(20, 50);
      config_value.mismatch_max = rand_range(0, 3);
      config_value.plus = rand_range(40, 200);
      config_value.corr = rand_range(40, 200);
      config_value.false_limit = rand_range(40, 200);
      mag_kind = 0;
      start_attempt(config_value, rand_range(0, 30));
      run_cycles(rand_range(1, 3) * cfg_p / 3);

      // Restart the search once or twice before the coherent start. The acquisition unit
      // restarts at every candidate, so the start of a candidate that passes its test can
      // also come soon after the last restart, before or after its origin.
      if (with_restarts) begin
        int count;
        bit start_soon;
        logic [31:0] origin;
        count = rand_range(1, 2);
        start_soon = $urandom_range(1);
        for (int restart = 0; restart < count; restart++) begin
          origin = schedule_restart(rand_range(32, 40 + cfg_p / 3), rand_range(0, 1));
          if (start_soon && restart == count - 1) wait_restart_sent();
          else run_past(origin + 32'(rand_range(0, cfg_p)));
        end
      end

      // Make one detection in three weak, and half of them when no preamble follows
      strong_next = no_preamble ? ($urandom_range(1) == 1) : ($urandom_range(2) != 0);
      schedule_coherent(cfg_p / 3 + 50, rand_range(500, 6000), rand_range(10, 400), ($urandom_range(
                        1) == 1) ? rand_range(-cfg_p / 4 + 4, cfg_p / 4) : 0);
      pass_symbol_count = rand_range(2, 40);
      for (int j = 0; j < pass_symbol_count; j++) begin
        int draw;
        draw = rand_range(0, 9);
        pass_symbol[j] = (j < 3 || draw < 5) ? 1 : ((draw < 8) ? -1 : 0);
      end

      // Let the passes after the reference pass miss now and then
      if (no_preamble) begin
        if ($urandom_range(1) == 1) spread_paths(rand_range(500, 6000));
        for (int j = 1; j < 3 && j < pass_symbol_count; j++) begin
          int draw;
          draw = rand_range(0, 3);
          pass_symbol[j] = (draw == 0) ? 1 : ((draw == 1) ? -1 : ((draw == 2) ? 0 : RandomSign));
        end
      end
      tail_symbol = rand_range(-1, 1);

      // Add slips and gain steps to some attempts
      if ($urandom_range(1) == 1) begin
        int position;
        position = rand_range(2 * cfg_p, 5 * cfg_p);
        for (int i = 0; i < rand_range(1, 3); i++) begin
          add_slip(coh_origin + 32'(position), 1'($urandom_range(1)));
          position += rand_range(2 * cfg_p, 4 * cfg_p);
        end
      end
      if ($urandom_range(3) == 0) begin
        add_tag(coh_origin + 32'(rand_range(cfg_p, 8 * cfg_p)), (rand_range(0, 1
                ) == 1) ? rand_range(8211, 13014) : rand_range(20626, 32690));
      end
      run_to_outcome((config_value.timeout + 6) * (cfg_p / 3 + 1) + 500);
      if (done_seen) read_cir(1'b0);
      check_corrections();
    end
    stop_attempt();
    test_end();
  endtask

  // Gain tags: steps up and down, two close steps, a step in the test pass
  task automatic test_gain();
    config_t config_value;
    test_begin("unit_cirram_gain");

    // Single step down after a few committed passes
    config_value = default_config(32, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 3);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 8000, 30);
    frame_symbols(12, 0);
    add_tag(coh_origin + 32'(5 * cfg_p + 77), 8211);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a step down");
    read_cir(1'b0);

    // Single step up, and a second one 1.2 symbols later
    config_value = default_config(16, 1'b1);
    start_attempt(config_value, 9);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 2000, 30);
    frame_symbols(14, 0);
    add_tag(coh_origin + 32'(4 * cfg_p + 10), 20626);
    add_tag(coh_origin + 32'(4 * cfg_p + 10 + (cfg_p * 6) / 5), 25967);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after two steps");
    read_cir(1'b0);

    // A step in the last search symbol before the origin
    config_value = default_config(24, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 5000, 30);
    frame_symbols(8, 0);
    add_tag(coh_origin - 32'(cfg_p / 2), 13014);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a step before the origin");
    read_cir(1'b0);

    // A step inside the test pass, applied by the rescale pass
    config_value = default_config(20, 1'b0);
    start_attempt(config_value, 2);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 5000, 30);
    frame_symbols(6, 0);
    add_tag(coh_origin + 32'((6 + cfg_nsfd) * cfg_p + cfg_p / 2), 10338);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a step in the test pass");
    read_cir(1'b1);

    // A step inside the second test pass, also applied by the rescale pass
    config_value = default_config(20, 1'b0);
    start_attempt(config_value, 2);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 5000, 30);
    frame_symbols(6, 0);
    add_tag(coh_origin + 32'((7 + cfg_nsfd) * cfg_p + cfg_p / 2), 10338);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a step in the second test pass");
    read_cir(1'b1);

    // The channel falls by 10 dB and the gain steps up by 6 dB
    config_value = default_config(31, 1'b0);
    start_attempt(config_value, 4);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 20);
    frame_symbols(14, 0);
    add_level_tag(coh_origin + 32'(5 * cfg_p + 101), 32690, 0.316);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a level change");
    read_cir(1'b0);

    // The channel rises by 10 dB and the gain steps down by 6 dB
    config_value = default_config(31, 1'b0);
    start_attempt(config_value, 4);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 2000, 20);
    frame_symbols(14, 0);
    add_level_tag(coh_origin + 32'(6 * cfg_p + 3), 8211, 3.16);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a level rise");
    read_cir(1'b0);

    // The channel falls by 10 dB and the gain stays
    config_value = default_config(31, 1'b0);
    start_attempt(config_value, 4);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 20);
    frame_symbols(20, 0);
    level_step_on = 1'b1;
    level_step_index = coh_origin + 32'(6 * cfg_p + 50);
    level_step_factor = 0.316;
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a level drop without a gain step");
    read_cir(1'b0);

    // A gain step and a level drop two passes before an SFD that starts empty
    config_value = default_config(31, 1'b0);
    start_attempt(config_value, 4);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 20);
    frame_symbols(10, 0);
    add_level_tag(coh_origin + 32'(8 * cfg_p + 40), 32690, 0.316);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a level drop before an empty SFD symbol");
    read_cir(1'b0);
    check_corrections();
    test_end();
  endtask

  // Late and early slips, and a word that the pass after a slip commit takes from the pipeline
  task automatic test_slips();
    config_t config_value;
    test_begin("unit_cirram_slips");
    config_value = default_config(16, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30, 9);
    frame_symbols(20, 0);
    add_slip(coh_origin + 32'(5 * cfg_p + 50), 1'b1);
    add_slip(coh_origin + 32'(10 * cfg_p + 31), 1'b0);
    add_slip(coh_origin + 32'(14 * cfg_p + 11), 1'b0);

    // Spoil tap 0 that pass 11 writes, pass 12 must not read it
    schedule_plant(coh_origin + 32'(11 * cfg_p + 81), 1'b0, 0, 2);
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done with slips");
    read_cir(1'b1);
    test_end();
  endtask

  // An early slip still pending at the SFD, applied by the rescale pass
  task automatic test_slip_rescale();
    config_t config_value;
    test_begin("unit_cirram_slip_rescale");
    config_value = default_config(24, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    add_slip(coh_origin + 32'(15 * cfg_p + 20), 1'b0);
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done with a pending slip");
    read_cir(1'b1);

    // An early slip inside the SFD pass, taken at the test pass and dropped
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    add_slip(coh_origin + 32'(17 * cfg_p + 30), 1'b0);
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done with a slip in the SFD pass");
    read_cir(1'b1);
    test_end();
  endtask

  // Saturated taps through two rounds of the largest pending scale
  task automatic test_saturation();
    config_t config_value;
    test_begin("unit_cirram_saturation");
    config_value = default_config(16, 1'b0);
    config_value.plus = 0;
    config_value.timeout = 110;
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 16000, 10);
    pass_symbol_count = 0;
    tail_symbol = 1;

    // The signal keeps its level, so each round scales the CIR alone
    follow_gain = 1'b0;
    for (int round = 0; round < 2; round++) begin
      for (int i = 3; i >= 0; i--) begin
        add_tag(coh_origin + 32'((100 + 4 * round) * cfg_p - i), 65535);
      end
    end
    run_to_outcome(120 * (cfg_p / 3 + 1) + 400);
    check(error_seen && error_code_seen == TRN_ERR_SFD_TIMEOUT, "no SFD timeout");
    check(saturated, "model did not saturate, the test needs a larger step");
    run_cycles(40);
    check(pac_saturated == saturated && int'(pac_symbols) == symbols, $sformatf(
          "after the attempt saturated %0d symbols %0d, expected %0d %0d",
          pac_saturated,
          pac_symbols,
          saturated,
          symbols
          ));
    for (int tap = 0; tap < cfg_p; tap++) read_window(tap);
    follow_gain = 1'b1;
    stop_attempt();
    test_end();
  endtask

  // SFD timeout and false SFD outcomes
  task automatic test_outcomes();
    config_t config_value;
    test_begin("unit_cirram_outcomes");

    // Preamble that never ends
    config_value = default_config(16, 1'b0);
    config_value.timeout = 25;
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    pass_symbol_count = 0;
    tail_symbol = 1;
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_SFD_TIMEOUT, "no SFD timeout");

    // Preamble that goes on after the SFD
    config_value = default_config(16, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    frame_symbols(9, 1);
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_FALSE_SFD, "no false SFD");

    // Preamble that goes on after the SFD, with the second test pass erased
    config_value = default_config(16, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    frame_symbols(9, 1);
    add_tag(coh_origin + 32'((10 + cfg_nsfd) * cfg_p + cfg_p / 2), 16384);
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_FALSE_SFD,
          "no false SFD with the second test pass erased");

    // One preamble symbol after the SFD, which passes one test pass but not the sum of two
    config_value = default_config(16, 1'b0);
    config_value.false_limit = 200;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    frame_symbols(9, 0);
    pass_symbol[pass_symbol_count++] = 1;
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen && !error_seen, "one preamble symbol after the SFD ended the attempt");

    // Rejected candidates on every pass up to and including the timeout pass
    config_value = default_config(16, 1'b0);
    config_value.pattern = 32'h0000_1555;
    config_value.mismatch_max = 0;
    config_value.timeout = 20;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    pass_symbol_count = 0;
    tail_symbol = 1;
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_SFD_TIMEOUT, "no SFD timeout after rejections");

    // A second coherent start during accumulation is ignored
    config_value = default_config(20, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 4000, 30);
    frame_symbols(10, 0);
    run_cycles(cfg_p);
    extra_coh_pending = 1'b1;
    run_to_outcome(40 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a second coherent start");
    read_cir(1'b0);
    test_end();
  endtask

  // Single-bit errors in search, in accumulation and at the read ports
  task automatic test_ram_single();
    config_t config_value;
    test_begin("unit_cirram_ram_single");
    config_value = default_config(32, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 0);

    // Flip a search word in pass 2
    schedule_plant(open_index + 32'(2 * cfg_p + 80), 1'b0, rand_range(150, 250), 1);
    run_cycles(4 * cfg_p / 3);

    // Flip a committed word during pass 5
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    schedule_plant(coh_origin + 32'(5 * cfg_p + 80), 1'b1, rand_range(150, 250), 1);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done");

    // Flip committed words and read them through both ports
    for (int i = 0; i < 4; i++) begin
      int tap;
      do tap = rand_range(0, cfg_p - 1); while (flip_bits[committed_set][tap] != 0);
      step();
      plant(committed_set, tap, 1);
      read_first_path(tap & ~7, 3);
      read_window(tap);
    end
    read_cir(1'b0);
    check_corrections();
    test_end();
  endtask

  // Double-bit errors in accumulation, at the window port and at the first-path port
  task automatic test_ram_double();
    config_t config_value;
    test_begin("unit_cirram_ram_double");

    // Uncorrectable committed word during accumulation
    config_value = default_config(32, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    schedule_plant(coh_origin + 32'(4 * cfg_p + 80), 1'b1, rand_range(150, 210), 2);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_RAM, "no RAM error in accumulation");
    run_cycles(3 * cfg_p);

    // The committed CIR stays readable after the error
    for (int i = 0; i < 16; i++) read_window(rand_range(0, cfg_p - 1));

    // Uncorrectable search word in pass 1
    config_value = default_config(16, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 0);
    schedule_plant(open_index + 32'(cfg_p + 50), 1'b0, rand_range(90, 120), 2);
    run_to_outcome(6 * cfg_p / 3);
    check(error_seen && error_code_seen == TRN_ERR_RAM, "no RAM error in search");

    // A clean attempt, then uncorrectable words at the read ports
    config_value = default_config(32, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done");
    begin
      int tap;
      tap = rand_range(0, cfg_p - 1);
      step();
      plant(committed_set, tap, 2);
      read_window(tap);
      run_cycles(ErrorLatency);
      check(!error_seen, "window read of an uncorrectable word ended the attempt");
      read_first_path(tap & ~7, 3);
      run_cycles(ErrorLatency + 2);
      check(error_seen && error_code_seen == TRN_ERR_RAM,
            "first-path read of an uncorrectable word gave no RAM error");
    end
    stop_attempt();
    test_end();
  endtask

  // Uncorrectable committed word among the last taps of a pass, which must not commit
  task automatic test_ram_double_late();
    config_t config_value;
    test_begin("unit_cirram_ram_double_late");
    config_value = default_config(32, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    schedule_plant(coh_origin + 32'(4 * cfg_p + 80), 1'b1, cfg_p - 6, 2);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(error_seen && error_code_seen == TRN_ERR_RAM, "no RAM error at the end of a pass");
    run_cycles(3 * cfg_p);
    for (int i = 0; i < 16; i++) read_window(rand_range(0, cfg_p - 1));
    stop_attempt();
    test_end();
  endtask

  // A held CIR stays readable and unwritten while the next attempt searches
  task automatic test_hold();
    config_t config_value;
    test_begin("unit_cirram_hold");
    config_value = default_config(16, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done");

    // Search with the hold set, and a coherent start that must be ignored
    seq_cir_hold <= 1'b1;
    hold = 1'b1;
    config_value = default_config(64, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 5);
    run_cycles(cfg_p / 3 + 5);
    coh_origin = stream_index + 32'(3 * 80);
    coh_when = stream_index + 32'(3 * 30);
    coh_pending = 1'b1;
    run_cycles(4 * cfg_p / 3);
    for (int i = 0; i < 24; i++) read_window(rand_range(0, 127));
    check(!error_seen && !done_seen, "outcome while the CIR is held");
    stop_attempt();
    seq_cir_hold <= 1'b0;
    hold  = 1'b0;
    cfg_p = 128;
    read_cir(1'b0);
    test_end();
  endtask

  // seq_stop in mid accumulation
  task automatic test_stop();
    config_t config_value;
    test_begin("unit_cirram_stop");
    config_value = default_config(40, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(20, 0);
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 6)) step();
    while (int'(stream_index - pass_start) < cfg_p / 2) step();
    stop_attempt();
    run_cycles(3 * cfg_p);
    check(!error_seen && !done_seen, "outcome after seq_stop");
    for (int i = 0; i < 24; i++) read_window(rand_range(0, cfg_p - 1));
    test_end();
  endtask

  // Reset in mid accumulation, then an attempt from the first cycle after it
  task automatic test_reset();
    config_t config_value;
    test_begin("unit_cirram_reset");
    config_value = default_config(16, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(20, 0);
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 4)) step();
    reset_unit(3);
    config_value = default_config(32, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after reset");
    read_cir(1'b1);
    test_end();
  endtask

  // Search restarts

  // Queue a restart for an origin, sent exactly lead cycles before that output
  function automatic void add_restart(logic [31:0] origin, int lead);
    restart_t item;
    item.origin = origin;
    item.lead   = lead;
    item.sent   = 1'b0;
    restarts.push_back(item);
  endfunction

  // First origin O + m*P that leaves lead cycles from the next cycle, plus extra passes
  function automatic logic [31:0] next_origin(int lead, int extra_passes);
    logic [31:0] earliest;
    int passes;
    earliest = stream_index + 32'(3 * (lead + 1));
    if (earlier(earliest, open_index)) earliest = open_index + 32'd1;
    passes = int'((earliest - open_index + 32'(cfg_p - 1)) / 32'(cfg_p)) + extra_passes;
    return open_index + 32'(passes * cfg_p);
  endfunction

  function automatic logic [31:0] schedule_restart(int lead, int extra_passes);
    add_restart(next_origin(lead, extra_passes), lead);
    return next_origin(lead, extra_passes);
  endfunction

  task automatic run_past(logic [31:0] index);
    while (!earlier(index, stream_index)) step();
  endtask

  task automatic wait_restart_sent();
    while (!restarts[restarts.size()-1].sent) step();
  endtask

  // Restarts in search over random lengths, leaks and origin phases
  task automatic test_restart_search();
    config_t config_value;
    logic [31:0] origin;
    int count;
    int lead;
    int extra;
    test_begin("unit_cirram_restart_search");
    foreach (restart_lanes[lane]) restart_lanes[lane] = 0;
    for (int round = 0; round < 6; round++) begin
      bit s16;
      s16 = (round % 3 == 2);
      config_value = default_config(s16 ? rand_range(16, 32) : rand_range(16, 64), s16);
      config_value.leak = rand_range(0, 7);
      mag_kind = (round % 2 == 0) ? 0 : 3;
      start_attempt(config_value, round);
      run_cycles(rand_range(1, 3) * cfg_p / 3 + rand_range(0, cfg_p / 3));

      // Restart one to four times, the first at the 32-cycle limit in lane round mod 3
      count = rand_range(1, 4);
      for (int restart = 0; restart < count; restart++) begin
        lead  = (restart == 0) ? 32 : rand_range(32, 32 + cfg_p / 3);
        extra = rand_range(0, 1);
        if (restart == 0) begin
          for (extra = 0; extra < 2; extra++) begin
            origin = next_origin(lead, extra);
            if ((origin - first_index) % TRN_LANES == round % TRN_LANES) break;
          end
        end
        origin = schedule_restart(lead, extra);
        run_past(origin + 32'(rand_range(0, 2) * cfg_p + rand_range(0, cfg_p - 1)));
      end
      run_cycles(rand_range(1, 2) * cfg_p / 3);
      check(!pac_saturated && !error_seen, "saturated or error in search");
      stop_attempt();
    end
    $display("cirram:   restart origins in lanes 0, 1, 2: %0d %0d %0d", restart_lanes[0],
             restart_lanes[1], restart_lanes[2]);
    check(restart_lanes[0] > 0 && restart_lanes[1] > 0 && restart_lanes[2] > 0,
          "restart origins did not fall in every lane");
    test_end();
  endtask

  // Coherent accumulation after one and after two restarts
  task automatic test_restart_coherent();
    config_t config_value;
    logic [31:0] origin;
    test_begin("unit_cirram_restart_coherent");

    // One restart at the limit, coherent start in the new pass 1
    config_value = default_config(32, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 1);
    run_cycles(2 * cfg_p / 3);
    origin = schedule_restart(32, 0);
    run_past(origin + 32'(cfg_p + 20));
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(10, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after one restart");
    read_cir(1'b1);

    // Two restarts, coherent start in the second pass 0, a gain step in accumulation
    config_value = default_config(16, 1'b1);
    config_value.leak = 5;
    start_attempt(config_value, 2);
    run_cycles(cfg_p / 3 + 10);
    origin = schedule_restart(rand_range(33, 60), 1);
    run_past(origin + 32'(cfg_p / 2));
    origin = schedule_restart(32, 0);
    run_past(origin + 32'(10));
    schedule_coherent(cfg_p / 3 + 60, 3000, 30);
    frame_symbols(9, 0);
    add_tag(coh_origin + 32'(5 * cfg_p + 40), 20626);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after two restarts");
    read_cir(1'b1);

    // A restart whose origin comes after the coherent start never acts
    config_value = default_config(24, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(3 * cfg_p / 3);
    origin = schedule_restart(100, 0);
    wait_restart_sent();
    schedule_coherent(80, 5000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done with a restart pending at coherent start");
    read_cir(1'b0);
    check_corrections();
    test_end();
  endtask

  // Restarts in accumulation and after the outcome are ignored
  task automatic test_restart_ignored();
    config_t config_value;
    test_begin("unit_cirram_restart_ignored");
    config_value = default_config(20, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 5000, 30);
    frame_symbols(10, 0);
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 3)) step();

    // One origin on the search grid and one on a coherent pass start
    void'(schedule_restart(32, 1));
    wait_restart_sent();
    run_cycles(cfg_p / 3);
    add_restart(pass_start + 32'(2 * cfg_p), 40);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done with restarts in accumulation");

    // After pac_done the search set must stay as it is
    void'(schedule_restart(32, 0));
    wait_restart_sent();
    run_cycles(cfg_p);
    read_cir(1'b1);
    stop_attempt();
    test_end();
  endtask

  // A restart of an earlier attempt or while idle does not reach the next attempt
  task automatic test_restart_rearm();
    config_t config_value;
    test_begin("unit_cirram_restart_rearm");

    // Restart in search, seq_start again before its origin
    config_value = default_config(16, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 0);
    run_cycles(2 * cfg_p / 3);
    void'(schedule_restart(150, 0));
    wait_restart_sent();
    run_cycles(10);
    config_value = default_config(20, 1'b0);
    start_attempt(config_value, 0);
    run_cycles(6 * cfg_p / 3);
    check(!error_seen, "error after a restart of the previous attempt");

    // Restart while idle, with its origin inside the next search
    stop_attempt();
    add_restart(stream_index + 32'(3 * 250 + 3 + 7), 250);
    wait_restart_sent();
    run_cycles(5);
    config_value = default_config(16, 1'b0);
    start_attempt(config_value, 1);
    run_cycles(8 * cfg_p / 3);
    check(!error_seen, "error after a restart while idle");

    // Restart in search, seq_stop and seq_start before its origin
    void'(schedule_restart(120, 0));
    wait_restart_sent();
    stop_attempt();
    run_cycles(3);
    config_value = default_config(24, 1'b0);
    start_attempt(config_value, 2);
    run_cycles(5 * cfg_p / 3);
    check(!error_seen, "error after a restart before seq_stop");

    // Restart in search, reset before its origin, then a full attempt
    void'(schedule_restart(150, 0));
    wait_restart_sent();
    reset_unit(3);
    config_value = default_config(16, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done after a restart before reset");
    read_cir(1'b0);
    stop_attempt();
    test_end();
  endtask

  // Restarts in a search that runs while the host holds the CIR
  task automatic test_restart_hold();
    config_t config_value;
    logic [31:0] origin;
    int held_p;
    int taken;
    test_begin("unit_cirram_restart_hold");
    config_value = default_config(16, 1'b0);
    mag_kind = 2;
    start_attempt(config_value, 0);
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, 6000, 30);
    frame_symbols(8, 0);
    run_to_outcome(30 * cfg_p / 3 + 400);
    check(done_seen, "no pac_done");
    held_p = cfg_p;

    // Hold, search with an ignored coherent start and two restarts
    seq_cir_hold <= 1'b1;
    hold = 1'b1;
    config_value = default_config(48, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 2);
    run_cycles(cfg_p / 3 + 5);
    coh_origin = stream_index + 32'(3 * 80);
    coh_when = stream_index + 32'(3 * 30);
    coh_pending = 1'b1;
    run_cycles(40);
    taken  = restarts_taken;
    origin = schedule_restart(32, 0);
    for (int i = 0; i < 12; i++) read_window(rand_range(0, held_p - 1));
    run_past(origin + 32'(cfg_p + 30));
    origin = schedule_restart(rand_range(32, 80), 0);
    for (int i = 0; i < 12; i++) read_window(rand_range(0, held_p - 1));
    run_past(origin + 32'(2 * cfg_p));
    check(!error_seen && !done_seen, "outcome while the CIR is held");
    check(restarts_taken == taken + 2, "restarts under hold were not taken in search");
    stop_attempt();
    seq_cir_hold <= 1'b0;
    hold  = 1'b0;
    cfg_p = held_p;
    read_cir(1'b0);
    test_end();
  endtask

  // RAM errors around a restart: pass 0 does not read, later passes do
  task automatic test_restart_ram();
    config_t config_value;
    logic [31:0] origin;
    int tap;
    test_begin("unit_cirram_restart_ram");

    // Spoil two words that the new pass 0 overwrites, then one that its pass 1 reads
    config_value = default_config(32, 1'b0);
    mag_kind = 0;
    start_attempt(config_value, 0);
    run_past(open_index + 32'(2 * cfg_p + 10));
    origin = schedule_restart(40, 1);
    tap = rand_range(120, 160);
    schedule_plant(origin + 32'(40), 1'b0, tap, 2);
    schedule_plant(origin + 32'(40), 1'b0, tap + rand_range(1, 40), 1);
    run_past(origin + 32'(cfg_p + 60));
    check(!error_seen, "pass 0 of a new origin reported a planted word");
    check_corrections();
    tap = rand_range(210, 240);
    schedule_plant(origin + 32'(cfg_p + 100), 1'b0, tap, 2);
    run_to_outcome(4 * cfg_p / 3);
    check(error_seen && error_code_seen == TRN_ERR_RAM, "no RAM error in pass 1 of a new origin");
    stop_attempt();

    // Spoil a word that the old origin reads between the restart and its origin
    config_value = default_config(32, 1'b0);
    start_attempt(config_value, 1);
    run_past(open_index + 32'(2 * cfg_p + 10));
    origin = schedule_restart(70, 0);
    schedule_plant(origin - 32'(3 * 70), 1'b0, rand_range(120, 240), 2);
    run_to_outcome(4 * cfg_p / 3);
    check(error_seen && error_code_seen == TRN_ERR_RAM,
          "no RAM error in the old passes before a restart origin");
    stop_attempt();
    test_end();
  endtask


  // Preamble check

  // Start an attempt whose coherent start comes one pass later, with an empty symbol list
  task automatic start_check(config_t config_value, int peak_amplitude, int noise_amplitude);
    mag_kind = 2;
    start_attempt(config_value, rand_range(0, 20));
    run_cycles(cfg_p / 3 + 5);
    schedule_coherent(cfg_p / 3 + 60, peak_amplitude, noise_amplitude);
    pass_symbol_count = 0;
    tail_symbol = 0;
  endtask

  function automatic void add_symbols(int value, int count);
    for (int i = 0; i < count; i++) pass_symbol[pass_symbol_count++] = value;
  endfunction

  // Append preamble symbols and the SFD pattern
  function automatic void add_frame(int preamble);
    add_symbols(1, preamble);
    for (int i = 0; i < cfg_nsfd; i++) pass_symbol[pass_symbol_count++] = cfg_pattern[i];
  endfunction

  // Give the five metric taps paths of comparable size, so that a random-sign pass scores
  // anywhere between -256 and 256 instead of the sign of one strong path
  function automatic void spread_paths(int peak_amplitude);
    real angle;
    int  amplitude;
    for (int tap = cfg_p / 4 - 2; tap <= cfg_p / 4 + 2; tap++) begin
      angle = real'(rand_range(0, 359)) * 3.14159265 / 180.0;
      amplitude = rand_range(peak_amplitude / 2, peak_amplitude);
      channel_i[tap] = $rtoi(amplitude * $cos(angle));
      channel_q[tap] = $rtoi(amplitude * $sin(angle));
    end
  endfunction

  // Run past the outcome, then watch a quiet unit for two passes
  task automatic run_check_outcome(int passes);
    run_to_outcome(passes * (cfg_p / 3 + 1) + 500);
    run_cycles(2 * cfg_p / 3);
    check(error_pulses <= 1, $sformatf("%0d pac_error pulses in one attempt", error_pulses));
  endtask

  task automatic expect_timeout_at(int pass, bit negative, bit slow, string what);
    check(
        error_seen && error_code_seen == TRN_ERR_SFD_TIMEOUT && outcome_pass == pass &&
            negative_end == negative && slow_end == slow,
        $sformatf(
        "%s: code %0d at model pass %0d, negative %0d commit %0d, expected the SFD timeout at pass %0d, negative %0d commit %0d",
        what,
        error_code_seen,
        outcome_pass,
        negative_end,
        slow_end,
        pass,
        negative,
        slow
        ));
  endtask

  task automatic expect_done(int sfd_at, string what);
    check(done_seen && !error_seen && sfd_pass == sfd_at, $sformatf(
          "%s: done %0d error %0d SFD pass %0d, expected the SFD at pass %0d",
          what,
          done_seen,
          error_seen,
          sfd_pass,
          sfd_at
          ));
  endtask

  // Lag A of the negative rule for the configured pattern
  function automatic int negative_lag();
    int lag;
    lag = 0;
    for (int i = cfg_nsfd - 1; i >= 0; i--) if (cfg_pattern[i] != 1) lag = cfg_nsfd - 1 - i;
    return lag;
  endfunction

  // Random-sign passes after the reference pass, as on an STS, with TIMEOUT after pass 15 so
  // that either rule of the preamble check can end the attempt
  task automatic test_check_sts();
    config_t config_value;
    int negative_count;
    int slow_count;
    int committed;
    test_begin("unit_cirram_check_sts");
    negative_count = 0;
    slow_count = 0;
    committed = 0;
    for (int round = 0; round < 8; round++) begin
      bit s16;
      int peak;
      s16 = (round % 4 == 3);
      config_value = default_config(s16 ? rand_range(16, 24) : rand_range(16, 48), s16);
      config_value.plus = rand_range(64, 200);
      config_value.timeout = rand_range(16, 24);
      peak = rand_range(2000, 6000);
      start_check(config_value, peak, rand_range(10, 200));
      spread_paths(peak);
      add_symbols(1, 1);

      // Round 0 scores -1 on passes 1 and 2 for certain
      if (round == 0) add_symbols(-1, 2);
      tail_symbol = RandomSign;
      if (round % 3 == 2) begin
        add_tag(coh_origin + 32'(rand_range(cfg_p, 4 * cfg_p)), rand_range(8211, 32690));
      end
      run_check_outcome(config_value.timeout + 6);
      $display("cirram:   round %0d: negative %0d, commit %0d, %0d committed, outcome at pass %0d",
               round, negative_end, slow_end, symbols, outcome_pass);
      if (round == 0) expect_timeout_at(1 + negative_lag(), 1'b1, 1'b0, "-1 on passes 1 and 2");
      if (negative_end) negative_count++;
      if (slow_end) slow_count++;
      if (symbols >= 2) committed++;
    end
    $display(
        "cirram:   of 8 attempts %0d ended by the negative rule and %0d by the commit rule, %0d reached N = 2",
        negative_count, slow_count, committed);
    check(negative_count + slow_count >= 2, "too few attempts ended by the preamble check");
    stop_attempt();
    test_end();
  endtask

  // The negative rule A passes after a -1, with the default pattern (A = 7) and a 16-symbol
  // one (A = 15), and a -1 of a stopped attempt that must not reach the next one
  task automatic test_check_commit();
    config_t config_value;
    test_begin("unit_cirram_check_commit");
    config_value = default_config(32, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 3);
    add_symbols(-1, 1);
    add_symbols(1, 1);
    add_symbols(-1, 1);
    tail_symbol = 1;
    run_check_outcome(20);
    expect_timeout_at(10, 1'b1, 1'b0, "-1 at pass 3, A = 7");

    config_value = default_config(24, 1'b0);
    config_value.sfd16 = 1'b1;
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_symbols(-1, 1);
    tail_symbol = 1;
    run_check_outcome(25);
    expect_timeout_at(17, 1'b1, 1'b0, "-1 at pass 2, A = 15");

    // Passes of -1 up to the stop leave the history of the next attempt holding them
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    tail_symbol = -1;
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 4)) step();
    run_cycles(cfg_p / 6);
    stop_attempt();
    run_cycles(10);
    start_check(config_value, 5000, 30);
    add_frame(1);
    run_check_outcome(30);
    expect_done(8, "frame after a stopped attempt of -1 passes");
    read_cir(1'b0);
    test_end();
  endtask

  // Erased passes never count against a detection, in either rule
  task automatic test_check_erased();
    config_t config_value;
    test_begin("unit_cirram_check_erased");

    // One tag erases passes 1 and 2 of -1, and a frame follows
    config_value = default_config(32, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    add_symbols(-1, 2);
    add_frame(4);
    add_tag(coh_origin + 32'(cfg_p + cfg_p / 2), 16384);
    run_check_outcome(30);
    expect_done(14, "passes 1 and 2 of -1 erased by one tag");
    read_cir(1'b0);

    // Five tags erase passes 1 to 10, so pass 15 holds six commits, and the sixteenth
    // counted pass (25) holds more than N_sfd
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 20);
    add_frame(0);
    for (int pass = 1; pass <= 9; pass += 2) begin
      add_tag(coh_origin + 32'(pass * cfg_p + cfg_p / 2), 16384);
    end
    run_check_outcome(40);
    expect_done(27, "passes 1 to 10 erased before the commit rule");
    read_cir(1'b0);

    // The same erased passes with no commit after them end the attempt at pass 25
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    tail_symbol = 0;
    for (int pass = 1; pass <= 9; pass += 2) begin
      add_tag(coh_origin + 32'(pass * cfg_p + cfg_p / 2), 16384);
    end
    run_check_outcome(40);
    expect_timeout_at(25, 1'b0, 1'b1, "passes 1 to 10 erased, then empty passes");
    test_end();
  endtask

  // A level pass and its wait pass enter the negative rule with the values of the history and
  // are not counted by the commit rule
  task automatic test_check_level();
    config_t config_value;
    test_begin("unit_cirram_check_level");

    // Pass 1 erased, level pass 2 of -1, so the attempt ends at pass 9
    config_value = default_config(32, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_symbols(-1, 1);
    tail_symbol = 0;
    add_tag(coh_origin + 32'(cfg_p), 16384);
    run_check_outcome(20);
    expect_timeout_at(9, 1'b1, 1'b0, "level pass of -1");
    check(level_count == 1, $sformatf("%0d level passes, expected 1", level_count));

    // Pass 1 erased by a step to a 10 dB lower level, level pass 2 and wait pass 3 of +1, then
    // empty passes, so the sixteenth counted pass is pass 18
    config_value = default_config(32, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 4);
    tail_symbol = 0;
    add_level_tag(coh_origin + 32'(cfg_p), 16384, 0.316);
    run_check_outcome(30);
    check(level_count == 1, $sformatf("%0d level passes, expected 1", level_count));
    expect_timeout_at(18, 1'b0, 1'b1, "erased, level and wait passes before the commit rule");
    test_end();
  endtask

  // The SFD declared on the pass at which the negative rule would end the attempt
  task automatic test_check_sfd();
    config_t config_value;
    test_begin("unit_cirram_check_sfd");

    // Passes 1 to 5 erased one by one, empty passes 6 and 7, pattern +1 then seven empty
    // symbols (A = 6)
    config_value = default_config(32, 1'b0);
    config_value.pattern = 32'h0000_0001;
    start_check(config_value, 5000, 30);
    add_symbols(1, 6);
    tail_symbol = 0;
    for (int pass = 1; pass <= 5; pass++) add_tag(coh_origin + 32'(pass * cfg_p), 16384);
    run_check_outcome(30);
    expect_done(7, "pattern without -1");
    read_cir(1'b0);

    // Pattern +1, six empty symbols and -1 (A = 6), with +1 on pass 6, so the candidate of
    // pass 7 is rejected on a mismatch and its -1 ends the attempt at pass 13
    config_value.pattern = 32'h0000_C001;
    config_value.corr = 64;
    config_value.mismatch_max = 0;
    start_check(config_value, 5000, 30);
    add_symbols(1, 7);
    add_symbols(-1, 1);
    tail_symbol = 0;
    for (int pass = 1; pass <= 5; pass++) add_tag(coh_origin + 32'(pass * cfg_p), 16384);
    run_check_outcome(30);
    expect_timeout_at(13, 1'b1, 1'b0, "rejected candidate on a -1 pass");
    check(reject_pulses == 2, $sformatf("%0d pac_reject pulses, expected 2", reject_pulses));

    // A frame with the default pattern, whose first -1 lies A passes before the SFD pass
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_frame(3);
    run_check_outcome(30);
    expect_done(10, "SFD on the pass of the negative rule");
    check(!negative_end, "the negative rule ended a frame");
    read_cir(1'b0);
    test_end();
  endtask

  // An uncorrectable word in the pass at which the negative rule would end the attempt
  task automatic test_check_ram();
    config_t config_value;
    test_begin("unit_cirram_check_ram");
    for (int round = 0; round < 2; round++) begin
      config_value = default_config(32, 1'b0);
      start_check(config_value, 5000, 30);
      add_symbols(1, 1);
      tail_symbol = -1;
      schedule_plant(coh_origin + 32'(5 * cfg_p + 10), 1'b1, (round == 0) ? cfg_p - 6 : rand_range(
                     cfg_p / 2, cfg_p - 7), 2);
      run_check_outcome(20);
      check(error_seen && error_code_seen == TRN_ERR_RAM && !negative_end && outcome_pass < 0,
            $sformatf(
            "RAM error in the pass of the negative rule: code %0d, negative %0d, outcome pass %0d",
            error_code_seen,
            negative_end,
            outcome_pass
            ));
    end
    stop_attempt();
    test_end();
  endtask

  // The timeout rule at passes 0, 1 and 2, and erased passes up to the timeout
  task automatic test_check_timeout();
    config_t config_value;
    test_begin("unit_cirram_check_timeout");
    for (int timeout = 0; timeout <= 2; timeout++) begin
      config_value = default_config(16, 1'b0);
      config_value.timeout = timeout;
      start_check(config_value, 5000, 30);
      add_symbols(1, 1);
      tail_symbol = -1;
      run_check_outcome(10);
      expect_timeout_at(timeout, 1'b0, 1'b0, $sformatf("TIMEOUT %0d", timeout));
    end

    // Passes 1 to 6 of -1 erased by three tags, the timeout counts them
    config_value = default_config(16, 1'b0);
    config_value.timeout = 6;
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    tail_symbol = -1;
    for (int pass = 1; pass <= 5; pass += 2) begin
      add_tag(coh_origin + 32'(pass * cfg_p + cfg_p / 2), 16384);
    end
    run_check_outcome(15);
    expect_timeout_at(6, 1'b0, 1'b0, "passes 1 to 6 erased");

    // The timeout and the negative rule on the same pass
    config_value.timeout = 8;
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    tail_symbol = -1;
    run_check_outcome(15);
    expect_timeout_at(8, 1'b1, 1'b0, "timeout on the pass of the negative rule");
    stop_attempt();
    test_end();
  endtask

  // A weak detection is not checked by either rule, and the strength of one attempt does not
  // reach the next
  task automatic test_check_weak();
    config_t config_value;
    int timed_out;
    test_begin("unit_cirram_check_weak");

    // Two passes of -1 after the reference pass run to TIMEOUT
    config_value = default_config(32, 1'b0);
    config_value.timeout = 12;
    start_check(config_value, 5000, 30);
    strong_next = 1'b0;
    add_symbols(1, 1);
    add_symbols(-1, 2);
    tail_symbol = 1;
    run_check_outcome(20);
    expect_timeout_at(12, 1'b0, 1'b0, "weak detection with -1 on passes 1 and 2");

    // Random-sign passes, as on an STS, end by the timeout or a chance SFD
    timed_out = 0;
    for (int round = 0; round < 4; round++) begin
      bit s16;
      int peak;
      s16 = (round == 3);
      config_value = default_config(s16 ? rand_range(16, 24) : rand_range(16, 48), s16);
      config_value.plus = rand_range(64, 200);
      config_value.timeout = rand_range(6, 12);
      peak = rand_range(2000, 6000);
      start_check(config_value, peak, rand_range(10, 200));
      strong_next = 1'b0;
      spread_paths(peak);
      add_symbols(1, 1);
      tail_symbol = RandomSign;
      run_check_outcome(config_value.timeout + 6);
      $display("cirram:   weak round %0d: %0d committed, negative %0d, outcome at pass %0d",
               round, symbols, negative_end, outcome_pass);
      check(!slow_end, "the commit rule ended a weak detection");
      if (error_seen && error_code_seen == TRN_ERR_SFD_TIMEOUT) timed_out++;
    end
    check(timed_out > 0, "no weak detection on random-sign passes ended in the SFD timeout");

    // Empty passes after the reference pass of a weak detection run to TIMEOUT
    config_value = default_config(24, 1'b0);
    config_value.timeout = 20;
    start_check(config_value, 5000, 30);
    strong_next = 1'b0;
    add_symbols(1, 2);
    tail_symbol = 0;
    run_check_outcome(26);
    expect_timeout_at(20, 1'b0, 1'b0, "weak detection with two committed passes");

    // A strong attempt stopped early, then a weak one that runs past pass 15 to a frame
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 1);
    tail_symbol = 0;
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 2)) step();
    run_cycles(cfg_p / 6);
    stop_attempt();
    run_cycles(10);
    start_check(config_value, 5000, 30);
    strong_next = 1'b0;
    add_symbols(1, 2);
    add_symbols(0, 16);
    add_frame(2);
    run_check_outcome(40);
    expect_done(27, "weak detection after a stopped strong one");

    // A strong attempt after the weak one is checked again, with a weak second start ignored
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    tail_symbol = 0;
    while (mode == ModeSearch || (mode == ModeCoherent && pass_number < 1)) step();
    extra_coh_pending = 1'b1;
    run_check_outcome(25);
    expect_timeout_at(15, 1'b0, 1'b1, "strong detection after a weak one");
    test_end();
  endtask

  // Add commits, each followed by an empty pass
  function automatic void add_commits(int count);
    for (int i = 0; i < count; i++) begin
      add_symbols(1, 1);
      add_symbols(0, 1);
    end
  endfunction

  // The sixteenth counted pass ends a strong detection that holds fewer than N_sfd commits
  task automatic test_check_slow();
    config_t config_value;
    test_begin("unit_cirram_check_slow");

    // Seven committed passes at the end of pass 15, with TIMEOUT after it and at it
    for (int round = 0; round < 2; round++) begin
      config_value = default_config(24, 1'b0);
      config_value.timeout = (round == 0) ? 60 : 15;
      start_check(config_value, 5000, 30);
      add_symbols(1, 2);
      add_commits(5);
      tail_symbol = 0;
      run_check_outcome(config_value.timeout + 6);
      expect_timeout_at(15, 1'b0, 1'b1, $sformatf("seven commits, TIMEOUT %0d", config_value.timeout));
      check(symbols == 7, $sformatf("%0d committed passes, expected 7", symbols));
    end

    // The commit of pass 15 itself brings N to N_sfd, and a frame follows
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_commits(5);
    add_symbols(0, 3);
    add_symbols(1, 1);
    add_frame(3);
    run_check_outcome(40);
    expect_done(26, "N_sfd committed passes at pass 15");
    read_cir(1'b0);

    // The SFD declared at pass 15 with four committed passes
    config_value = default_config(24, 1'b0);
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_symbols(0, 6);
    add_frame(0);
    run_check_outcome(30);
    expect_done(15, "SFD at pass 15");
    check(symbols == 4, $sformatf("%0d committed passes, expected 4", symbols));
    read_cir(1'b0);

    // A 16-symbol SFD with passes 5 and 6 erased by one tag ends at pass 33 with 14 commits
    config_value = default_config(20, 1'b0);
    config_value.sfd16 = 1'b1;
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_commits(13);
    tail_symbol = 0;
    add_tag(coh_origin + 32'(5 * cfg_p + cfg_p / 2), 16384);
    run_check_outcome(45);
    expect_timeout_at(33, 1'b0, 1'b1, "16-symbol SFD with two erased passes");
    check(symbols == 14, $sformatf("%0d committed passes, expected 14", symbols));

    // The same passes with commits on passes 32 and 33 run on to TIMEOUT
    config_value.timeout = 40;
    start_check(config_value, 5000, 30);
    add_symbols(1, 2);
    add_commits(13);
    add_symbols(0, 4);
    tail_symbol = 1;
    add_tag(coh_origin + 32'(5 * cfg_p + cfg_p / 2), 16384);
    run_check_outcome(50);
    expect_timeout_at(40, 1'b0, 1'b0, "16 commits by the 32nd counted pass");
    test_end();
  endtask

  // The bound checker sees the pipeline at work
  int busy_cycles;
  int full_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pac_checker.access_on != 6'd0) busy_cycles++;
      if (dut.u_pac_checker.access_on == 6'h3F) full_cycles++;
    end
  end

  task automatic test_checker();
    test_begin("unit_cirram_checker");
    $display("cirram:   bank checker saw %0d busy cycles, %0d with six accesses", busy_cycles,
             full_cycles);
    check(full_cycles > 1000, "the bank checker saw too few full cycles");
    test_end();
  endtask

  // Force a bank clash so that the checker must fire
  task automatic force_clash();
    $display("cirram: forcing a bank clash, a_bank_disjoint must fail now");
    @(negedge clk);
    force dut.u_pac_checker.bank_clash = 1'b1;
    @(negedge clk);
    @(negedge clk);
    release dut.u_pac_checker.bank_clash;
    $display("cirram: forced clash released");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("cirram: CIR RAM pipeline testbench, seed %0d", seed);
    cycle = 0;
    total_failed = 0;
    busy_cycles = 0;
    driver_on = 1'b0;
    latency_checks = 0;
    latency_errors = 0;
    first_read_after_done = 1'b0;
    follow_gain = 1'b1;
    trace_on = $test$plusargs("trace");
    full_cycles = 0;
    rst_n = 1'b0;
    seq_start = 1'b0;
    seq_stop = 1'b0;
    seq_arm_index = 32'd0;
    seq_cir_hold = 1'b0;
    hold = 1'b0;
    cfg_frame_l = 7'd16;
    cfg_frame_s16 = 1'b0;
    cfg_frame_sfd16 = 1'b0;
    cfg_sfd_pattern = 32'd0;
    cfg_acq_leak_shift = 3'd1;
    cfg_sfd_timeout = 12'd0;
    cfg_sfd_mismatch_max = 4'd0;
    cfg_sfd_plus = 8'd0;
    cfg_sfd_corr = 8'd0;
    cfg_sfd_false = 8'd0;
    acq_mf_i = 48'd0;
    acq_mf_q = 48'd0;
    acq_mag = 60'd0;
    acq_coh_start = 1'b0;
    acq_coh_origin = 32'd0;
    acq_srch_restart = 1'b0;
    acq_srch_origin = 32'd0;
    acq_coh_strong = 1'b0;
    strong_next = 1'b1;
    coh_strong = 1'b0;
    restarts_taken = 0;
    foreach (restart_lanes[lane]) restart_lanes[lane] = 0;
    fe_tag_valid = 1'b0;
    fe_tag_index = 32'd0;
    fe_tag_ratio = 16'd0;
    fe_slip_valid = 1'b0;
    fe_slip_late = 1'b0;
    fe_slip_index = 32'd0;
    fe_drift_valid = 1'b0;
    fe_drift_frac = 16'd0;
    fe_drift_index = 32'd0;
    drift_held_frac = 16'd0;
    drift_held_index = 32'd0;
    fpt_rd_req = 1'b0;
    fpt_rd_tap = 10'd0;
    seq_win_req = 1'b0;
    seq_win_tap = 10'd0;
    release_on_start = 1'b0;
    extra_coh_pending = 1'b0;
    start_cycle = 0;
    first_index = $urandom();
    first_time = {8'($urandom()), $urandom()};
    stream_index = first_index - 32'(TRN_LANES);
    acq_mf_index = first_index;
    acq_mf_time = first_time;
    mode = ModeIdle;
    committed_set = 0;
    cfg_p = 128;
    tag_count = 0;
    coh_pending = 1'b0;
    coh_origin_valid = 1'b0;
    plant_q.delete();
    mag_kind = 0;
    for (int set = 0; set < 2; set++) begin
      for (int tap = 0; tap < 1024; tap++) begin
        ram_known[set][tap] = 1'b0;
        flip_bits[set][tap] = 0;
      end
    end

    if ($test$plusargs("force_clash")) begin
      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      repeat (5) @(negedge clk);
      force_clash();
      repeat (5) @(negedge clk);
      $display("cirram: the forced clash was not caught");
      $finish;
    end

    // Leave reset with the first seq_start
    driver_on = 1'b1;
    repeat (4) step();
    release_on_start = 1'b1;

    test_search();
    test_clean(16, 1'b0, 10, 0);
    test_clean(127, 1'b0, 4, 0);
    test_clean(32, 1'b1, 6, 0);
    test_clean(24, 1'b0, 9, 17);
    test_clean(20, 1'b1, 7, -16);
    test_gain();
    test_outcomes();
    test_random("unit_cirram_random", 8, 1'b0);
    test_saturation();
    test_slips();
    test_slip_rescale();
    test_ram_single();
    test_ram_double();
    test_hold();
    test_stop();
    test_reset();
    test_search_ceiling();
    test_ram_double_late();
    test_restart_search();
    test_restart_coherent();
    test_restart_ignored();
    test_restart_rearm();
    test_restart_hold();
    test_restart_ram();
    test_check_sts();
    test_check_commit();
    test_check_erased();
    test_check_level();
    test_check_sfd();
    test_check_ram();
    test_check_timeout();
    test_check_weak();
    test_check_slow();
    test_random("unit_cirram_restart_random", 6, 1'b1);
    test_random("unit_cirram_check_random", 10, 1'b0, 1'b1);
    test_checker();

    // Report the first read after every pac_done
    test_begin("unit_cirram_read_after_done");
    test_checks = latency_checks;
    test_errors = latency_errors;
    test_end();

    $display("cirram: done, %0d tests failed", total_failed);
    $finish;
  end

endmodule

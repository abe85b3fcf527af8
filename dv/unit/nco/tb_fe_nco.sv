// Front-end NCO unit testbench

`timescale 1ns / 1ps

module tb_fe_nco;

  localparam integer PW = 24;
  localparam integer QueueDepth = 4;
  localparam longint CycleLimit = 400000;
  localparam integer RandomCycles = 60000;

  // Leads at the pins, in samples. index_s3 trails the pins by 3 cycles.
  localparam integer PinAhead = 9;
  localparam integer EventLead = 3 * 64;
  localparam integer StartLead = 3 * 2;

  // A load replaces the attempt start up to the cycle after its sample was on the pins
  localparam integer StartHold = 3;

  // The specification does not fix the sample at which a pending event counts as taken, so the
  // stimulus keeps every event out of this window around index_s3 wherever that decides the outcome
  // (seq_start, seq_stop, a load that replaces another, an update at a full queue). The reference
  // fails a test whose stimulus breaks the rule.
  localparam integer ZoneBefore = 24;
  localparam integer ZoneAfter = 48;

  localparam integer KindStart = 0;
  localparam integer KindLoad = 1;
  localparam integer KindUpdate = 2;

  typedef struct {
    int kind;
    logic [31:0] sample;
    logic [PW-1:0] phase;
    logic [PW-1:0] freq;
  } event_t;

  reg clk;
  reg rst_n;

  // Unit inputs
  reg start;
  reg stop;
  reg active;
  reg [31:0] start_index;
  reg [PW-1:0] start_freq;
  reg load_valid;
  reg [PW-1:0] load_freq;
  reg [31:0] load_index;
  reg upd_valid;
  reg [31:0] upd_index;
  reg [PW-1:0] upd_phase;
  reg [PW-1:0] upd_freq;
  reg [31:0] index_s3;

  // Unit outputs
  wire [47:0] angle_s4;
  wire [71:0] freq_s4;
  wire [2:0] load_s4;
  wire [PW-1:0] freq_target;

  trn_fe_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .stop       (stop),
      .active     (active),
      .start_index(start_index),
      .start_freq (start_freq),
      .load_valid (load_valid),
      .load_freq  (load_freq),
      .load_index (load_index),
      .upd_valid  (upd_valid),
      .upd_index  (upd_index),
      .upd_phase  (upd_phase),
      .upd_freq   (upd_freq),
      .index_s3   (index_s3),
      .angle_s4   (angle_s4),
      .freq_s4    (freq_s4),
      .load_s4    (load_s4),
      .freq_target(freq_target)
  );

  // Reference state
  event_t events[$];
  logic [31:0] ref_next;
  logic [PW-1:0] ref_phase;
  logic [PW-1:0] ref_freq;
  logic [PW-1:0] ref_target;
  logic [31:0] index_base;

  // Counts
  longint cycle;
  int seed;
  string test_name;
  int test_errors;
  int test_checks;
  int total_failed;
  int stimulus_errors;
  int taken_loads;
  int taken_updates;
  int dropped_updates;
  int applied_updates;
  int cancelled_events;
  int attempts;
  int shared_samples;
  int shared_cycles;
  int held_updates;
  int replaced_starts;

  // Generator state
  int last_update_cycle;
  logic [31:0] last_update_sample;
  bit update_order_set;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  function automatic int ahead(logic [31:0] sample, logic [31:0] from);
    return $signed(sample - from);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic logic [31:0] pin_index();
    return index_s3 + PinAhead;
  endfunction

  // Count events of the kinds in mask at least low samples ahead of index_s3
  function automatic int count_from(int mask, int low);
    int count = 0;
    foreach (events[i])
    if (mask[events[i].kind] && ahead(events[i].sample, index_s3) >= low) count++;
    return count;
  endfunction

  function automatic bit zone_busy(int mask);
    return count_from(mask, -ZoneBefore) != count_from(mask, ZoneAfter + 1);
  endfunction

  function automatic int pending_updates();
    return count_from(1 << KindUpdate, -ZoneBefore);
  endfunction

  // Count the updates that the unit still holds, which leave one per cycle up to the pins
  function automatic int queued_updates();
    logic [31:0] samples[$];
    int left = 0;
    foreach (events[i]) if (events[i].kind == KindUpdate) samples.push_back(events[i].sample);
    for (int step = 0; step < PinAhead / 3; step++)
    if (left < samples.size() && ahead(samples[left], index_s3 + 32'(3 * step)) < 3) left++;
    return samples.size() - left;
  endfunction

  function automatic bit update_before(int position);
    for (int i = 0; i < position; i++) if (events[i].kind == KindUpdate) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit start_pending();
    return count_from(1 << KindStart, -1000000) != 0;
  endfunction

  function automatic bit load_pending();
    return count_from(1 << KindLoad, -ZoneBefore) != 0;
  endfunction

  // Sample of the pending load, or of the last pending update
  function automatic logic [31:0] pending_sample(int kind);
    logic [31:0] sample = 32'd0;
    foreach (events[i])
    if (events[i].kind == kind && ahead(events[i].sample, index_s3) >= -ZoneBefore)
      sample = events[i].sample;
    return sample;
  endfunction

  // Record one check
  function automatic void check(bit ok, string what);
    test_checks++;
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("nco:   mismatch in %s at cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  function automatic void stimulus_error(string what);
    stimulus_errors++;
    test_errors++;
    if (stimulus_errors <= 10) $display("nco:   stimulus in %s at cycle %0d: %s", test_name, cycle, what);
  endfunction

  // Drop every event of the kinds in mask that is still pending at the pins
  function automatic void cancel(int mask, string cause);
    logic [31:0] boundary = index_s3 + PinAhead;
    if (zone_busy(mask)) stimulus_error({"event in the boundary window at ", cause});
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (mask[events[i].kind] && ahead(events[i].sample, boundary) >= 0) begin
        events.delete(i);
        cancelled_events++;
      end
    end
  endfunction

  // Drop an attempt start that is still held as the pending load
  function automatic void replace_start();
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].kind == KindStart && ahead(events[i].sample, pin_index()) >= -StartHold) begin
        events.delete(i);
        replaced_starts++;
      end
    end
  endfunction

  // Reference of the unit, one sample at a time, and every check of a cycle
  always @(posedge clk) begin
    logic [31:0] sample;
    logic [PW-1:0] phase;
    logic [PW-1:0] freq;
    logic acq;
    bit loaded;
    bit update_taken;
    int waiting;

    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL unit_nco_watchdog_s%0d cycle limit %0d reached in %s", seed, CycleLimit, test_name);
      $finish;
    end

    if (!rst_n) begin
      events.delete();
      ref_next   = index_base - 32'd3;
      ref_phase  = {PW{1'b0}};
      ref_freq   = {PW{1'b0}};
      ref_target = {PW{1'b0}};
      index_s3 <= index_base;
    end else begin

      // Step the samples on the s4 outputs, those of index_s3 one cycle earlier
      update_taken = 1'b0;
      for (int lane = 0; lane < 3; lane++) begin
        sample = index_s3 - 32'd3 + 32'(lane);
        if (sample != ref_next) stimulus_error($sformatf("sample %h out of order", sample));
        phase = ref_phase + ref_freq;
        freq  = ref_freq;
        acq   = 1'b0;
        loaded = 1'b0;
        for (int kind = KindStart; kind <= KindUpdate; kind++) begin
          for (int i = 0; i < events.size(); i++) begin
            if (events[i].kind != kind || events[i].sample != sample) continue;
            if (kind == KindUpdate) begin
              // Hold a second update of the cycle back to lane 0 of the next cycle
              if (update_taken) begin
                events[i].sample = index_s3;
                held_updates++;
                continue;
              end
              if (update_before(i))
                stimulus_error($sformatf("update at %h ahead of an earlier one", sample));
              phase = phase + events[i].phase;
              freq  = freq + events[i].freq;
              applied_updates++;
              update_taken = 1'b1;
              if (loaded) shared_samples++;
            end else begin
              phase = {PW{1'b0}};
              freq  = events[i].freq;
              acq   = acq | (kind == KindLoad);
              loaded = 1'b1;
            end
            events.delete(i);
            i--;
          end
        end
        foreach (events[i])
        if (ahead(events[i].sample, sample) < 0)
          stimulus_error($sformatf("event at %h passed the NCO", events[i].sample));
        check(angle_s4[16*lane+:16] == phase[PW-1:8],
              $sformatf("sample %h lane %0d angle %h, expected %h", sample, lane,
                        angle_s4[16*lane+:16], phase[PW-1:8]));
        check(freq_s4[PW*lane+:PW] == freq,
              $sformatf("sample %h lane %0d frequency %h, expected %h", sample, lane,
                        freq_s4[PW*lane+:PW], freq));
        check(load_s4[lane] == acq,
              $sformatf("sample %h lane %0d load mark %b, expected %b", sample, lane, load_s4[lane], acq));
        ref_phase = phase;
        ref_freq  = freq;
        ref_next  = sample + 32'd1;
      end

      // Check the frequency word, then take the events of the cycle
      check(freq_target == ref_target,
            $sformatf("fe_freq %h, expected %h", freq_target, ref_target));
      if (start) begin
        ref_target = start_freq;
        cancel((1 << KindStart) | (1 << KindLoad) | (1 << KindUpdate), "seq_start");
        if (ahead(start_index, index_s3 + PinAhead) < StartLead)
          stimulus_error("seq_start less than 2 cycles ahead of its sample");
        events.push_back('{KindStart, start_index, {PW{1'b0}}, start_freq});
        attempts++;
      end else if (stop) begin
        cancel((1 << KindStart) | (1 << KindLoad) | (1 << KindUpdate), "seq_stop");
      end else if (active) begin
        if (load_valid) begin
          ref_target = load_freq + (upd_valid ? upd_freq : {PW{1'b0}});
          if (ahead(load_index, index_s3 + PinAhead) < EventLead) stimulus_error("late load");
          replace_start();
          cancel(1 << KindLoad, "a load");
          events.push_back('{KindLoad, load_index, {PW{1'b0}}, load_freq});
          taken_loads++;
        end else if (upd_valid) begin
          ref_target = ref_target + upd_freq;
        end
        if (upd_valid) begin
          if (load_valid) shared_cycles++;
          if (ahead(upd_index, index_s3 + PinAhead) < EventLead) stimulus_error("late update");
          if ((count_from(1 << KindUpdate, -ZoneBefore) >= QueueDepth) !=
              (count_from(1 << KindUpdate, ZoneAfter + 1) >= QueueDepth))
            stimulus_error("update at a full queue in the boundary window");
          waiting = queued_updates();
          if (waiting < QueueDepth) events.push_back('{KindUpdate, upd_index, upd_phase, upd_freq});
          else dropped_updates++;
          taken_updates++;
        end
      end

      index_s3 <= index_s3 + 32'd3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else if (start) active <= 1'b1;
    else if (stop) active <= 1'b0;
  end

  // Advance one cycle, clear the pulses and scramble the idle inputs
  task automatic next_cycle();
    @(negedge clk);
    start = 1'b0;
    stop = 1'b0;
    load_valid = 1'b0;
    upd_valid = 1'b0;
    start_index = $urandom();
    load_index = $urandom();
    load_freq = PW'($urandom());
    upd_index = $urandom();
    upd_phase = PW'($urandom());
    upd_freq = PW'($urandom());
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  // Wait until a sample has left the unit
  task automatic wait_sample(logic [31:0] sample);
    while (ahead(sample, index_s3 - 32'd3) >= -3) next_cycle();
  endtask

  // Drive one event in the current cycle
  task automatic send_start(logic [31:0] sample, logic [PW-1:0] freq);
    start = 1'b1;
    start_index = sample;
    start_freq = freq;
  endtask

  task automatic send_load(logic [31:0] sample, logic [PW-1:0] freq);
    load_valid = 1'b1;
    load_index = sample;
    load_freq  = freq;
  endtask

  task automatic send_update(logic [31:0] sample, logic [PW-1:0] phase, logic [PW-1:0] freq);
    upd_valid = 1'b1;
    upd_index = sample;
    upd_phase = phase;
    upd_freq  = freq;
  endtask

  // Sample that falls in lane k of a cycle, at least lead samples after the pins
  function automatic logic [31:0] sample_in_lane(int lead, int lane);
    logic [31:0] sample = pin_index() + 32'(lead);
    return sample + 32'((lane - int'((sample - index_s3) % 3) + 3) % 3);
  endfunction

  function automatic logic [PW-1:0] small_freq();
    return PW'(rand_range(-4096, 4096));
  endfunction

  // Reset the unit and restart the index at a new place
  task automatic reset_unit(logic [31:0] base);
    rst_n = 1'b0;
    index_base = base;
    wait_cycles(3);
    rst_n = 1'b1;
    update_order_set = 1'b0;
    last_update_cycle = -100;
  endtask

  task automatic test_begin(string name);
    test_name = $sformatf("unit_nco_%s_s%0d", name, seed);
    test_errors = 0;
    test_checks = 0;
    stimulus_errors = 0;
    taken_loads = 0;
    taken_updates = 0;
    dropped_updates = 0;
    applied_updates = 0;
    cancelled_events = 0;
    attempts = 0;
    shared_samples = 0;
    shared_cycles = 0;
    held_updates = 0;
    replaced_starts = 0;
    $display("nco: test %s at cycle %0d", test_name, cycle);
  endtask

  task automatic test_end();
    string counts;
    counts = $sformatf("%0d checks, %0d attempts, %0d loads, %0d updates of which %0d applied, %0d events cancelled",
                       test_checks, attempts, taken_loads, taken_updates, applied_updates, cancelled_events);
    if (test_errors == 0 && test_checks > 0) $display("PASS %s (%s)", test_name, counts);
    else begin
      $display("FAIL %s %0d of %0d checks failed (%s)", test_name, test_errors, test_checks, counts);
      total_failed++;
    end
  endtask

  // Events outside an attempt, a stop with the NCO running, and a reset in mid-attempt
  task automatic test_idle();
    logic [31:0] sample;
    test_begin("idle");
    reset_unit($urandom());
    for (int count = 0; count < 300; count++) begin
      next_cycle();
      if (count % 7 == 0) send_load(pin_index() + 32'(EventLead + count), PW'($urandom()));
      if (count % 23 == 0) send_update(pin_index() + 32'(EventLead + count), PW'($urandom()), PW'($urandom()));
      if (count % 41 == 0) stop = 1'b1;
    end

    next_cycle();
    sample = pin_index() + 32'(StartLead);
    send_start(sample, PW'($urandom()));
    wait_sample(sample);
    wait_cycles(20);
    stop = 1'b1;
    for (int count = 0; count < 400; count++) begin
      next_cycle();
      if (count % 5 == 0) send_load(pin_index() + 32'(EventLead), PW'($urandom()));
      if (count % 20 == 0) send_update(pin_index() + 32'(EventLead + 3), PW'($urandom()), PW'($urandom()));
    end

    next_cycle();
    sample = pin_index() + 32'(30);
    send_start(sample, PW'($urandom()));
    wait_sample(sample);
    next_cycle();
    send_load(pin_index() + 32'(EventLead + 60), PW'($urandom()));
    wait_cycles(25);
    send_update(pin_index() + 32'(EventLead + 90), PW'($urandom()), PW'($urandom()));
    wait_cycles(10);
    rst_n = 1'b0;
    index_base = $urandom();
    wait_cycles(2);
    rst_n = 1'b1;
    for (int count = 0; count < 300; count++) begin
      next_cycle();
      if (count % 11 == 0) send_load(pin_index() + 32'(EventLead), PW'($urandom()));
      if (count % 30 == 0) send_update(pin_index() + 32'(EventLead), PW'($urandom()), PW'($urandom()));
    end
    test_end();
  endtask

  // Starts in every lane and with long leads, loads in every lane and loads replaced
  task automatic test_start_load();
    logic [31:0] sample;
    logic [31:0] first;
    test_begin("start_load");
    reset_unit($urandom());
    for (int round = 0; round < 6; round++) begin
      next_cycle();
      sample = sample_in_lane(round < 3 ? StartLead : 300 * round, round % 3);
      send_start(sample, PW'($urandom()));
      wait_sample(sample);
      for (int lane = 0; lane < 3; lane++) begin
        next_cycle();
        sample = sample_in_lane(EventLead + 30 * lane, lane);
        send_load(sample, PW'($urandom()));
        wait_sample(sample);
        wait_cycles(lane);
      end

      // Replace a pending load by an earlier and by a later one
      next_cycle();
      first = pin_index() + 32'(EventLead + 400);
      send_load(first, PW'($urandom()));
      wait_cycles(30);
      send_load(first - 32'(rand_range(40, 120)), PW'($urandom()));
      wait_cycles(5);
      send_load(first + 32'(rand_range(1, 50)), PW'($urandom()));
      wait_cycles(200);
      next_cycle();
      stop = 1'b1;
      wait_cycles(20);
    end

    // Start again within an attempt once its start has passed
    next_cycle();
    sample = pin_index() + 32'(StartLead + 1);
    send_start(sample, PW'($urandom()));
    wait_sample(sample);
    next_cycle();
    sample = pin_index() + 32'(StartLead + 2);
    send_start(sample, PW'($urandom()));
    wait_sample(sample);
    wait_cycles(50);
    test_end();
  endtask

  // Updates in every lane, on the sample and in the cycle of a load, and a full queue
  task automatic test_update();
    logic [31:0] sample;
    logic [31:0] load_sample;
    test_begin("update");
    reset_unit($urandom());
    next_cycle();
    sample = pin_index() + 32'(StartLead);
    send_start(sample, small_freq());
    wait_sample(sample);

    for (int lane = 0; lane < 3; lane++) begin
      next_cycle();
      sample = sample_in_lane(EventLead + 10, lane);
      send_update(sample, PW'($urandom()), small_freq());
      wait_cycles(20);
    end

    // Load and update on one sample, the update taken before, with and after the load
    for (int order = 0; order < 3; order++) begin
      for (int lane = 0; lane < 3; lane++) begin
        next_cycle();
        load_sample = sample_in_lane(EventLead + 90, lane);
        if (order < 2) send_update(load_sample, PW'($urandom()), small_freq());
        if (order > 0) send_load(load_sample, PW'($urandom()));
        if (order != 1) begin
          wait_cycles(20);
          if (order == 0) send_load(load_sample, PW'($urandom()));
          else send_update(load_sample, PW'($urandom()), small_freq());
        end
        wait_sample(load_sample);
        wait_cycles(20);
      end
    end

    // Update in an earlier and in a later lane of the load's cycle
    for (int pair = 0; pair < 6; pair++) begin
      next_cycle();
      load_sample = sample_in_lane(EventLead + 90, pair % 3);
      send_load(load_sample, PW'($urandom()));
      if (pair < 3) sample = load_sample - 32'(pair % 3 == 0 ? 0 : 1);
      else sample = load_sample + 32'(pair % 3 == 2 ? 0 : 1);
      send_update(sample, PW'($urandom()), small_freq());
      wait_sample(load_sample);
      wait_cycles(20);
    end

    // Four pending updates, then a fifth that the NCO drops and fe_freq still adds
    for (int round = 0; round < 3; round++) begin
      next_cycle();
      sample = pin_index() + 32'(EventLead + 400);
      for (int count = 0; count < 5 + round; count++) begin
        send_update(sample + 32'(13 * count), PW'($urandom()), small_freq());
        wait_cycles(20);
      end
      wait_sample(sample + 32'(13 * (5 + round)));
      wait_cycles(20);
    end
    if (dropped_updates != 1 + 2 + 3) begin
      test_errors++;
      $display("nco:   %0d updates met a full queue, expected 6", dropped_updates);
    end
    next_cycle();
    stop = 1'b1;
    wait_cycles(50);
    test_end();
  endtask

  // Cancelling at seq_start and dropping at seq_stop
  task automatic test_start_stop();
    logic [31:0] sample;
    test_begin("start_stop");
    reset_unit($urandom());
    for (int round = 0; round < 8; round++) begin
      next_cycle();
      sample = pin_index() + 32'(StartLead + round);
      send_start(sample, small_freq());
      wait_sample(sample);

      // Queue a load and up to four updates, all far ahead
      next_cycle();
      send_load(pin_index() + 32'(EventLead + 1500 + 7 * round), PW'($urandom()));
      for (int count = 0; count < 1 + round % 4; count++) begin
        send_update(pin_index() + 32'(EventLead + 300 + 400 * count + round), PW'($urandom()), PW'($urandom()));
        wait_cycles(20);
      end

      // End the attempt with seq_stop, seq_start, or both in one cycle
      case (round % 4)
        0: stop = 1'b1;
        1: send_start(pin_index() + 32'(EventLead + 20 * round), small_freq());
        2: begin
          stop = 1'b1;
          send_start(pin_index() + 32'(EventLead + 20 * round), small_freq());
        end
        default: begin
          stop = 1'b1;
          send_update(pin_index() + 32'(EventLead + 50), PW'($urandom()), PW'($urandom()));
        end
      endcase

      // Stop a restarted attempt before its start, then send events outside the attempt
      for (int count = 0; count < 900; count++) begin
        next_cycle();
        if (count == 0 && round % 4 != 0) begin
          stop = 1'b1;
          send_update(pin_index() + 32'(EventLead + 20), PW'($urandom()), PW'($urandom()));
        end
        if (count % 50 == 25) begin
          send_load(pin_index() + 32'(EventLead + count), PW'($urandom()));
          send_update(pin_index() + 32'(EventLead + count), PW'($urandom()), PW'($urandom()));
        end
      end
    end

    // Updates and a load taken in the cycle of a seq_start within an attempt
    next_cycle();
    sample = pin_index() + 32'(StartLead + 3);
    send_start(sample, small_freq());
    wait_sample(sample);
    next_cycle();
    sample = pin_index() + 32'(StartLead + 4);
    send_start(sample, small_freq());
    send_load(pin_index() + 32'(EventLead), PW'($urandom()));
    send_update(pin_index() + 32'(EventLead + 5), PW'($urandom()), PW'($urandom()));
    wait_cycles(200);
    next_cycle();
    stop = 1'b1;
    wait_cycles(20);
    test_end();
  endtask

  // One cycle of random events within the rules of the specification
  task automatic random_cycle();
    logic [31:0] sample;
    int update_gap;
    next_cycle();
    update_gap = int'(cycle) - last_update_cycle;

    if (!active) begin
      if ($urandom_range(39) == 0 && !zone_busy(7)) begin
        send_start(pin_index() + 32'(StartLead + rand_range(0, 90)), $urandom_range(3) == 0 ? PW'($urandom()) : small_freq());
        update_order_set = 1'b0;
      end
      if ($urandom_range(7) == 0) send_load(pin_index() + 32'(EventLead + rand_range(0, 600)), PW'($urandom()));
      if ($urandom_range(7) == 0 && update_gap >= 20) begin
        send_update(pin_index() + 32'(EventLead + rand_range(0, 600)), PW'($urandom()), PW'($urandom()));
        last_update_cycle = int'(cycle);
      end
      return;
    end

    // End or restart the attempt
    if ($urandom_range(399) == 0 && !zone_busy(7)) begin
      stop = 1'b1;
      if ($urandom_range(3) == 0) begin
        send_start(pin_index() + 32'(StartLead + rand_range(0, 90)), small_freq());
        update_order_set = 1'b0;
      end else if ($urandom_range(1) == 0 && update_gap >= 20) begin
        send_update(pin_index() + 32'(EventLead + rand_range(0, 600)), PW'($urandom()), PW'($urandom()));
        last_update_cycle = int'(cycle);
      end
      return;
    end
    if ($urandom_range(999) == 0 && !zone_busy(7)) begin
      send_start(pin_index() + 32'(StartLead + rand_range(0, 90)), small_freq());
      update_order_set = 1'b0;
      return;
    end

    // Load once the start has passed, sometimes on the sample of a pending update
    if ($urandom_range(59) == 0 && !start_pending() && !zone_busy(1 << KindLoad)) begin
      sample = pin_index() + 32'(EventLead + rand_range(0, 600));
      if ($urandom_range(1) == 0 && pending_updates() > 0 &&
          ahead(pending_sample(KindUpdate), pin_index()) >= EventLead)
        sample = pending_sample(KindUpdate);
      send_load(sample, $urandom_range(3) == 0 ? PW'($urandom()) : small_freq());
    end

    // Update at most once in 20 cycles, in index order and with room in the queue
    if (($urandom_range(24) == 0 || (load_valid && $urandom_range(1) == 0)) && update_gap >= 20 &&
        pending_updates() < QueueDepth &&
        !start_pending()) begin
      sample = pin_index() + 32'(EventLead + rand_range(0, 600));
      if ($urandom_range(3) == 0 && load_pending() &&
          ahead(pending_sample(KindLoad), pin_index()) >= EventLead)
        sample = pending_sample(KindLoad);
      if (load_valid && $urandom_range(1) == 0) sample = load_index;
      if (!update_order_set || ahead(sample, last_update_sample) >= 3) begin
        send_update(sample, PW'($urandom()), $urandom_range(3) == 0 ? PW'($urandom()) : small_freq());
        last_update_cycle = int'(cycle);
        last_update_sample = sample;
        update_order_set = 1'b1;
      end
    end
  endtask

  task automatic test_random();
    test_begin("random");
    // Wrap the index during the run on every other seed
    reset_unit(seed % 2 == 0 ? 32'd0 - 32'(3 * rand_range(1000, 30000)) : $urandom());
    for (int count = 0; count < RandomCycles; count++) random_cycle();
    next_cycle();
    stop = 1'b1;
    wait_cycles(20);
    $display("nco:   %0d updates on the sample of a load, %0d in the cycle of a load", shared_samples,
             shared_cycles);
    if (taken_updates < 200 || taken_loads < 50 || attempts < 50 || cancelled_events < 20 ||
        shared_samples < 5 || shared_cycles < 20) begin
      test_errors++;
      $display("nco:   random run too thin");
    end
    test_end();
  endtask

  // Two updates whose samples fall in one NCO cycle
  task automatic test_update_pair();
    logic [31:0] sample;
    test_begin("update_pair");
    reset_unit($urandom());
    next_cycle();
    sample = pin_index() + 32'(StartLead);
    send_start(sample, small_freq());
    wait_sample(sample);
    for (int pair = 0; pair < 3; pair++) begin
      next_cycle();
      sample = sample_in_lane(EventLead + 100, pair == 2 ? 1 : 0);
      send_update(sample, PW'($urandom()), small_freq());
      wait_cycles(20);
      send_update(sample + 32'(pair == 1 ? 2 : 1), PW'($urandom()), small_freq());
      wait_sample(sample + 32'd3);
      wait_cycles(20);
    end
    next_cycle();
    stop = 1'b1;
    wait_cycles(20);
    $display("nco:   %0d updates held back to the next cycle", held_updates);
    if (held_updates != 3) begin
      test_errors++;
      $display("nco:   expected 3 updates held back");
    end
    test_end();
  endtask

  // A load taken before the sample of seq_start has been reached
  task automatic test_load_before_start();
    logic [31:0] sample;
    test_begin("load_before_start");
    reset_unit($urandom());
    next_cycle();
    sample = pin_index() + 32'(StartLead + 30);
    send_start(sample, small_freq());
    next_cycle();
    send_load(pin_index() + 32'(EventLead), small_freq());
    wait_cycles(200);

    // Load in the cycle of the start sample on the pins, and one and two cycles later
    for (int round = 0; round < 9; round++) begin
      next_cycle();
      sample = sample_in_lane(StartLead + 30, round % 3);
      send_start(sample, small_freq());
      while (ahead(sample, pin_index()) >= 3) next_cycle();
      wait_cycles(round / 3);
      send_load(pin_index() + 32'(EventLead), small_freq());
      wait_cycles(100);
    end
    next_cycle();
    stop = 1'b1;
    wait_cycles(20);
    $display("nco:   %0d starts replaced by a load", replaced_starts);
    if (replaced_starts != 7) begin
      test_errors++;
      $display("nco:   expected 7 starts replaced");
    end
    test_end();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("nco: front-end NCO testbench, seed %0d", seed);
    cycle = 0;
    total_failed = 0;
    test_name = "reset";
    rst_n = 1'b0;
    start = 1'b0;
    stop = 1'b0;
    start_freq = {PW{1'b0}};
    index_base = $urandom();
    wait_cycles(4);

    test_idle();
    test_start_load();
    test_update();
    test_start_stop();
    test_random();
    test_update_pair();
    test_load_before_start();

    $display("nco: done, %0d tests failed", total_failed);
    $finish;
  end

endmodule

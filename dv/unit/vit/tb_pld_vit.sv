// Viterbi decoder unit testbench

`timescale 1ns / 1ps

module tb_pld_vit;

  `include "trn_model_dpi.svh"

  localparam integer STEP_W = 11;
  localparam integer SOFT_W = 4;
  localparam integer TESTS = 10;
  localparam integer MAX_PAIRS = 1200;
  localparam integer MAX_BITS = 1048;
  localparam integer FIRST_TRACE_STEP = 63;
  localparam integer LATEST_END_STEP = 79;
  localparam integer BLOCK_STEPS = 16;
  localparam integer TRACE_START = 6;
  localparam integer FINAL_LIMIT = 119;
  localparam integer SPACING_MIN = 8;
  localparam integer SPACING_MAX = 14;
  localparam integer DRAIN_LIMIT = 400;
  localparam integer RESET_CYCLES = 4;

  // Test numbers, in the order of gen_pairs.py
  localparam integer TEST_LENGTHS = 0;
  localparam integer TEST_BURSTS = 2;
  localparam integer TEST_CLEAN = 3;
  localparam integer TEST_RESET = 9;

  // Eb/N0 points of 0, 2, 4 and 6 dB, in tenths of a dB
  localparam integer EBN0_POINTS = 4;
  localparam integer EBN0_STEP_X10 = 20;

  localparam integer END_AT_START = 0;
  localparam integer END_AFTER_LENGTH = 1;
  localparam integer END_LATEST = 2;

  reg clk;
  reg rst_n = 1'b0;
  reg vit_start = 1'b0;
  reg vit_stop = 1'b0;
  reg vit_soft_valid = 1'b0;
  reg [SOFT_W-1:0] vit_soft_a = '0;
  reg [SOFT_W-1:0] vit_soft_b = '0;
  reg vit_end_valid = 1'b0;
  reg [STEP_W-1:0] vit_end_step = '0;
  wire vit_bit_valid;
  wire vit_bit;
  wire vit_bit_last;

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  trn_pld_vit u_vit (
      .clk(clk),
      .rst_n(rst_n),
      .vit_start(vit_start),
      .vit_stop(vit_stop),
      .vit_soft_valid(vit_soft_valid),
      .vit_soft_a(vit_soft_a),
      .vit_soft_b(vit_soft_b),
      .vit_end_valid(vit_end_valid),
      .vit_end_step(vit_end_step),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit(vit_bit),
      .vit_bit_last(vit_bit_last)
  );

  string test_names[TESTS] = '{
      "lengths",
      "noise",
      "bursts",
      "clean",
      "late_end",
      "early_end",
      "spacing",
      "stop",
      "restart",
      "reset"
  };
  int test_runs[TESTS];
  int test_errors[TESTS];
  int seed;
  longint cycle = 0;

  // Decode in progress
  int pair_a[MAX_PAIRS];
  int pair_b[MAX_PAIRS];
  longint pair_cycle[MAX_PAIRS];
  int sent[MAX_BITS];
  int got_bit[MAX_BITS];
  longint got_cycle[MAX_BITS];
  int got_count;
  int last_flags;
  int last_index;
  longint end_cycle;

  // Figures over the run
  int block_latency_min = 1 << 30;
  int block_latency_max = -1;
  int final_latency_max = -1;
  int bit_errors[EBN0_POINTS];
  int bits_sent[EBN0_POINTS];

  // Record one error of the running test
  task automatic fail(input int test, input string message);
    test_errors[test]++;
    if (test_errors[test] <= 10) $display("vit: ERROR %s: %s", test_names[test], message);
  endtask

  // Advance one cycle and collect the decoder outputs
  task automatic tick();
    @(negedge clk);
    cycle++;
    vit_start = 1'b0;
    vit_stop = 1'b0;
    vit_soft_valid = 1'b0;
    vit_end_valid = 1'b0;
    if (vit_bit_valid === 1'b1 && got_count < MAX_BITS) begin
      got_bit[got_count] = int'(vit_bit);
      got_cycle[got_count] = cycle;
      if (vit_bit_last === 1'b1) begin
        last_flags++;
        last_index = got_count;
      end
      got_count++;
    end else if (vit_bit_last === 1'b1) begin
      last_flags++;
      last_index = -2;
    end
  endtask

  function automatic int signed4(input int value);
    return value < 0 ? value + 16 : value;
  endfunction

  // Run one decode from its header and pairs, and judge it
  task automatic run_decode(input int fd);
    int test;
    int length;
    int end_step;
    int burst_code;
    int ebn0_x10;
    int end_mode;
    int spacing;
    int stop_step;
    int break_step;
    int pairs;
    int fed = 0;
    int expected_count;
    int expected;
    int wait_cycles;
    int last_step;
    int point;
    int blocks;
    bit end_given = 1'b0;
    bit stopped = 1'b0;
    bit broken = 1'b0;
    longint stop_cycle = -1;
    longint ready_cycle;
    int mismatches = 0;
    int errors_sent = 0;

    void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", test, length, end_step, burst_code, ebn0_x10, end_mode,
                  spacing, stop_step, break_step, pairs));
    for (int t = 0; t < pairs; t++) void'($fscanf(fd, "%d %d", pair_a[t], pair_b[t]));
    for (int k = 0; k < 8 * (length + 3); k++) void'($fscanf(fd, "%d", sent[k]));
    test_runs[test]++;
    last_step = end_step > FIRST_TRACE_STEP ? end_step : FIRST_TRACE_STEP;

    // Reference decode of the same pairs
    trn_model_vit_clear();
    for (int t = 0; t < pairs; t++) trn_model_vit_pair(pair_a[t], pair_b[t]);
    expected_count = trn_model_vit_decode(end_step);
    if (expected_count != 8 * (length + 3)) fail(test, $sformatf("model gave %0d bits", expected_count));

    // Start, with a stop in the same cycle on every other decode
    got_count = 0;
    last_flags = 0;
    last_index = -1;
    end_cycle = -1;
    vit_start = 1'b1;
    vit_stop = (length % 2 == 1);
    tick();

    // Drop a bit of the decode before, released in the start cycle itself
    got_count = 0;
    last_flags = 0;
    last_index = -1;
    if (end_mode == END_AT_START) begin
      vit_end_valid = 1'b1;
      vit_end_step = STEP_W'(end_step);
      end_cycle = cycle;
      end_given = 1'b1;
      tick();
    end

    // Hand over the pairs until the last bit has left
    while (fed < pairs && last_flags == 0) begin
      wait_cycles = spacing != 0 ? spacing - 1 :
          ($urandom_range(9, 0) == 0 ? SPACING_MIN - 1 : $urandom_range(SPACING_MAX - 1, SPACING_MIN - 1));
      for (int w = 0; w < wait_cycles && last_flags == 0; w++) begin

        // Give the end step one cycle after the length octet, as the payload unit does
        if (!end_given && end_mode == END_AFTER_LENGTH && got_count >= 8) begin
          vit_end_valid = 1'b1;
          vit_end_step = STEP_W'(end_step);
          end_cycle = cycle;
          end_given = 1'b1;
        end
        if (!end_given && end_mode == END_LATEST && fed == LATEST_END_STEP && w == wait_cycles - 1) begin
          vit_end_valid = 1'b1;
          vit_end_step = STEP_W'(end_step);
          end_cycle = cycle;
          end_given = 1'b1;
        end
        tick();
      end
      if (last_flags != 0) break;
      if (fed == stop_step) begin
        vit_stop = 1'b1;
        stop_cycle = cycle;
        stopped = 1'b1;
        tick();
        break;
      end
      if (fed == break_step) begin
        broken = 1'b1;
        break;
      end
      vit_soft_valid = 1'b1;
      vit_soft_a = SOFT_W'(signed4(pair_a[fed]));
      vit_soft_b = SOFT_W'(signed4(pair_b[fed]));
      pair_cycle[fed] = cycle;
      fed++;
      tick();
    end

    // A restart leaves the decode to the next start, a reset to the reset test
    if (broken && test == TEST_RESET) begin
      stop_cycle = cycle;
      rst_n = 1'b0;
      repeat (RESET_CYCLES) tick();
      rst_n = 1'b1;
    end else if (broken) begin
      stop_cycle = cycle;
    end

    // Drain the bits of a stopped decode, or wait for the last one
    if (stopped) begin
      for (int k = 0; k < 4 && fed < pairs; k++) begin
        repeat (SPACING_MIN) tick();
        vit_soft_valid = 1'b1;
        vit_end_valid = 1'b1;
        vit_end_step = STEP_W'(end_step);
        fed++;
        tick();
      end
      repeat (DRAIN_LIMIT) tick();
    end else if (!broken) begin
      for (int k = 0; k < DRAIN_LIMIT && last_flags == 0; k++) tick();
      if (last_flags == 0) fail(test, $sformatf("length %0d: no last bit, %0d bits after %0d pairs", length,
                                                got_count, fed));
    end

    // Compare every released bit with the reference decoder
    for (int k = 0; k < got_count && k < expected_count; k++) begin
      expected = trn_model_vit_bit(k);
      if (got_bit[k] != expected) begin
        mismatches++;
        if (mismatches <= 3)
          fail(test, $sformatf("length %0d burst %0d: bit %0d is %0d, model %0d", length, 1 << burst_code, k,
                               got_bit[k], expected));
      end
    end
    if (stopped || broken) begin
      for (int k = 0; k < got_count; k++) begin
        if (got_cycle[k] > stop_cycle + 1)
          fail(test, $sformatf("length %0d: bit %0d released %0d cycles after the stop", length, k,
                               got_cycle[k] - stop_cycle));
      end
      if (got_count > expected_count) fail(test, $sformatf("%0d bits before the stop", got_count));
      if (last_flags != 0 && got_count != expected_count) fail(test, "last bit flagged after a stop");
    end else begin
      if (got_count != expected_count)
        fail(test, $sformatf("length %0d: %0d bits, model %0d", length, got_count, expected_count));
      if (last_flags != 1 || last_index != got_count - 1)
        fail(test, $sformatf("length %0d: last bit flagged %0d times, on bit %0d of %0d", length, last_flags,
                             last_index, got_count));
    end

    // Check the release times of the regular blocks and the final traceback
    if (!stopped && !broken && got_count == expected_count) begin
      for (int j = 0; BLOCK_STEPS * j + FIRST_TRACE_STEP <= last_step; j++) begin
        int first_bit = BLOCK_STEPS * j;
        int latency;
        if (j > 0 && BLOCK_STEPS * j + FIRST_TRACE_STEP > end_step) break;
        latency = int'(got_cycle[first_bit] - pair_cycle[BLOCK_STEPS*j+FIRST_TRACE_STEP]);
        if (latency < block_latency_min) block_latency_min = latency;
        if (latency > block_latency_max) block_latency_max = latency;
        for (int k = first_bit + 1; k < first_bit + BLOCK_STEPS; k++) begin
          if (got_cycle[k] != got_cycle[k-1] + 1)
            fail(test, $sformatf("length %0d: block %0d bit %0d not in consecutive cycles", length, j, k));
        end
      end
      blocks = end_step < FIRST_TRACE_STEP + BLOCK_STEPS ? 1 :
          (end_step - FIRST_TRACE_STEP) / BLOCK_STEPS + 1;
      ready_cycle = pair_cycle[last_step] > end_cycle ? pair_cycle[last_step] : end_cycle;
      if (got_cycle[BLOCK_STEPS*blocks-1] > ready_cycle) ready_cycle = got_cycle[BLOCK_STEPS*blocks-1];
      if (got_cycle[got_count-1] - ready_cycle > longint'(final_latency_max))
        final_latency_max = int'(got_cycle[got_count-1] - ready_cycle);
    end

    // Count errors against the bits sent, per Eb/N0 point
    if (!stopped && !broken) begin
      for (int k = 0; k < got_count && k < 8 * (length + 3); k++) if (got_bit[k] != sent[k]) errors_sent++;
      if (test == TEST_CLEAN && errors_sent != 0)
        fail(test, $sformatf("length %0d: %0d bits differ from the clean payload", length, errors_sent));
      point = ebn0_x10 / EBN0_STEP_X10;
      if (ebn0_x10 % EBN0_STEP_X10 == 0 && point >= 0 && point < EBN0_POINTS && test <= TEST_BURSTS) begin
        bit_errors[point] += errors_sent;
        bits_sent[point] += 8 * (length + 3);
      end
    end
  endtask

  initial begin
    string path;
    int fd;
    int count;
    static int passed = 0;
    static int failed = 0;

    if (!$value$plusargs("pairs=%s", path)) $fatal(1, "no +pairs= given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    $display("vit: seed %0d, %0d decodes from %s", seed, count, path);

    // Start in the first cycle after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int d = 0; d < count; d++) begin
      run_decode(fd);
      if (d % 25 == 24) $display("vit: %0d of %0d decodes run", d + 1, count);
    end
    $fclose(fd);

    $display("vit: first bit of a regular block %0d to %0d cycles after the pair of its traceback step",
             block_latency_min, block_latency_max);
    $display("vit: last bit at most %0d cycles after the last pair needed and the end step", final_latency_max);
    for (int p = 0; p < EBN0_POINTS; p++)
      $display("vit: Eb/N0 %0d dB: %0d of %0d decoded bits differ from the bits sent", p * EBN0_STEP_X10 / 10,
               bit_errors[p], bits_sent[p]);
    if (block_latency_max != block_latency_min) fail(TEST_LENGTHS, "regular block latency is not constant");

    // The final traceback starts as a block traceback does, after its pair
    if (final_latency_max > TRACE_START + FINAL_LIMIT)
      fail(TEST_LENGTHS, $sformatf("last bit %0d cycles after the final traceback was ready", final_latency_max));

    for (int t = 0; t < TESTS; t++) begin
      if (test_runs[t] == 0) begin
        $display("FAIL unit_vit_%s_s%0d no decode of this test in the pairs file", test_names[t], seed);
        failed++;
      end else if (test_errors[t] == 0) begin
        $display("PASS unit_vit_%s_s%0d %0d decodes", test_names[t], seed, test_runs[t]);
        passed++;
      end else begin
        $display("FAIL unit_vit_%s_s%0d %0d errors in %0d decodes", test_names[t], seed, test_errors[t],
                 test_runs[t]);
        failed++;
      end
    end
    $display("vit: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #100ms;
    $display("FAIL unit_vit_watchdog_s%0d simulation did not finish", seed);
    $finish;
  end

endmodule

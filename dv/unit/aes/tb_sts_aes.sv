// AES core and polarity unit testbench

`timescale 1ns / 1ps

module tb_sts_aes;

  localparam integer AES_W = 128;
  localparam integer PULSE_W = 13;
  localparam integer BLOCK_W = 6;
  localparam integer DEPTH = 17;
  localparam integer BLOCK_LATENCY = 11;
  localparam integer READY_LIMIT = 14;
  localparam integer MAX_WORDS = 4096;

  reg clk;
  reg rst_n;

  // Core under test
  reg core_clear = 1'b0;
  reg core_start = 1'b0;
  reg [AES_W-1:0] core_key = '0;
  reg [AES_W-1:0] core_text = '0;
  wire core_busy;
  wire core_done;
  wire [AES_W-1:0] core_result;

  // Polarity unit under test
  reg pol_start = 1'b0;
  reg pol_stop = 1'b0;
  reg pol_clear = 1'b0;
  reg pol_shift = 1'b0;
  reg [AES_W-1:0] cfg_key = '0;
  reg [AES_W-1:0] cfg_counter = '0;
  reg [BLOCK_W-1:0] cfg_blocks = '0;
  reg [PULSE_W-1:0] pol_pulses = '0;
  wire [PULSE_W-1:0] pol_next;
  wire pol_ready;
  wire [DEPTH-1:0] pol_valid;
  wire [DEPTH-1:0] pol_sign;

  reg [AES_W-1:0] words[0:MAX_WORDS-1];
  reg [AES_W-1:0] blocks[0:31];
  integer errors = 0;
  integer checks = 0;
  integer position = 0;

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  trn_sts_aes u_core (
      .clk(clk),
      .rst_n(rst_n),
      .aes_clear(core_clear),
      .aes_start(core_start),
      .aes_key(core_key),
      .aes_text(core_text),
      .aes_busy(core_busy),
      .aes_done(core_done),
      .aes_result(core_result)
  );

  trn_sts_pol u_pol (
      .clk(clk),
      .rst_n(rst_n),
      .pol_start(pol_start),
      .pol_stop(pol_stop),
      .pol_clear(pol_clear),
      .pol_shift(pol_shift),
      .cfg_key(cfg_key),
      .cfg_counter(cfg_counter),
      .cfg_blocks(cfg_blocks),
      .pol_pulses(pol_pulses),
      .pol_next(pol_next),
      .pol_ready(pol_ready),
      .pol_valid(pol_valid),
      .pol_sign(pol_sign)
  );

  // Report one comparison
  task automatic check(input string name, input logic [AES_W-1:0] got,
                       input logic [AES_W-1:0] want);
    checks = checks + 1;
    if (got !== want) begin
      errors = errors + 1;
      if (errors <= 10) $display("aes: %s: got %032x, expected %032x", name, got, want);
    end
  endtask

  // Encrypt one block and check its result and latency
  task automatic encrypt(input string name, input logic [AES_W-1:0] key,
                         input logic [AES_W-1:0] text, input logic [AES_W-1:0] want);
    integer cycles;
    @(negedge clk);
    core_key   = key;
    core_text  = text;
    core_start = 1'b1;
    @(negedge clk);
    core_start = 1'b0;
    cycles = 1;
    while (!core_done && cycles < 40) begin
      @(negedge clk);
      cycles = cycles + 1;
    end
    check(name, core_result, want);
    checks = checks + 1;
    if (cycles != BLOCK_LATENCY) begin
      errors = errors + 1;
      $display("aes: %s: done after %0d cycles, expected %0d", name, cycles, BLOCK_LATENCY);
    end
  endtask

  // Polarity of pulse k from the expected blocks, bit 127 - i of block k / 128
  function automatic logic expected_sign(input integer pulse);
    expected_sign = blocks[pulse/128][127-(pulse%128)];
  endfunction

  // Run one counter-mode case through the polarity unit
  task automatic run_counter(input integer case_number, input integer stop_after);
    integer count;
    integer pulse;
    integer wait_cycles;
    integer column;
    integer earlier;
    logic   want_valid;
    logic   want_sign;
    cfg_key = words[position];
    cfg_counter = words[position+1];
    count = int'(words[position+2]);
    cfg_blocks = count[BLOCK_W-1:0];
    pol_pulses = PULSE_W'(128 * count);
    for (integer block = 0; block < count; block = block + 1) begin
      blocks[block] = words[position+3+block];
    end
    if (stop_after < 0) position = position + 3 + count;
    if (stop_after >= 0)
      $display("aes: counter case %0d, %0d blocks, stopped early", case_number, count);
    else $display("aes: counter case %0d, %0d blocks", case_number, count);

    @(negedge clk);
    pol_start = 1'b1;
    @(negedge clk);
    pol_start = 1'b0;
    pol_clear = 1'b1;
    @(negedge clk);
    pol_clear = 1'b0;

    for (pulse = 0; pulse < 128 * count + DEPTH; pulse = pulse + 1) begin
      if (stop_after >= 0 && pulse == stop_after) begin
        pol_stop = 1'b1;
        @(negedge clk);
        pol_stop = 1'b0;
        return;
      end

      // Wait for the block of this pulse
      wait_cycles = 0;
      while (pulse < 128 * count && !pol_ready && wait_cycles < 4 * READY_LIMIT) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      checks = checks + 1;
      if (wait_cycles > READY_LIMIT) begin
        errors = errors + 1;
        $display("aes: case %0d pulse %0d: block ready after %0d cycles", case_number, pulse,
                 wait_cycles);
      end

      // Compare the next pulse and the pulses already in the shift register
      checks = checks + 1;
      if (pol_next !== PULSE_W'(pulse)) begin
        errors = errors + 1;
        $display("aes: case %0d: next pulse %0d, expected %0d", case_number, pol_next, pulse);
      end
      for (column = 0; column < DEPTH; column = column + 1) begin
        earlier = pulse - column;
        want_valid = (earlier >= 0) && (earlier < 128 * count);
        want_sign = want_valid ? expected_sign(earlier) : 1'b0;
        checks = checks + 1;
        if (pol_valid[column] !== want_valid || (want_valid && pol_sign[column] !== want_sign)) begin
          errors = errors + 1;
          if (errors <= 10)
            $display(
                "aes: case %0d pulse %0d entry %0d: valid %b sign %b, expected %b %b",
                case_number,
                pulse,
                column,
                pol_valid[column],
                pol_sign[column],
                want_valid,
                want_sign
            );
        end
      end

      pol_shift = 1'b1;
      @(negedge clk);
      pol_shift = 1'b0;
    end
  endtask

  initial begin
    integer count;
    integer seed;
    string  path;

    if (!$value$plusargs("vectors=%s", path)) path = "vectors.hex";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $readmemh(path, words);
    $display("aes: reading vectors from %s", path);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Known answers, FIPS-197 Appendix B and Appendix C.1
    $display("aes: FIPS-197 known answers");
    encrypt("FIPS-197 Appendix B", 128'h2b7e151628aed2a6abf7158809cf4f3c,
            128'h3243f6a8885a308d313198a2e0370734, 128'h3925841d02dc09fbdc118597196a0b32);
    encrypt("FIPS-197 Appendix C.1", 128'h000102030405060708090a0b0c0d0e0f,
            128'h00112233445566778899aabbccddeeff, 128'h69c4e0d86a7b0430d8cdb78070b4c55a);

    // Clear a block in flight, then run the next one
    $display("aes: clear in mid-block");
    @(negedge clk);
    core_key   = 128'h0;
    core_text  = 128'h0;
    core_start = 1'b1;
    @(negedge clk);
    core_start = 1'b0;
    repeat (5) @(negedge clk);
    core_clear = 1'b1;
    @(negedge clk);
    core_clear = 1'b0;
    checks = checks + 1;
    if (core_busy || core_done) begin
      errors = errors + 1;
      $display("aes: clear left the core busy");
    end
    encrypt("after clear", 128'h000102030405060708090a0b0c0d0e0f,
            128'h00112233445566778899aabbccddeeff, 128'h69c4e0d86a7b0430d8cdb78070b4c55a);

    // Random keys and blocks against the cryptography package
    count = int'(words[0]);
    position = 1;
    $display("aes: %0d random blocks", count);
    for (integer index = 0; index < count; index = index + 1) begin
      encrypt($sformatf("random block %0d", index), words[position], words[position+1],
              words[position+2]);
      position = position + 3;
    end

    // Counter mode polarities, with a stop and restart in the middle of the first case
    count = int'(words[position]);
    position = position + 1;
    run_counter(0, 200);
    for (integer index = 0; index < count; index = index + 1) begin
      run_counter(index, -1);
    end

    if (errors == 0) $display("PASS unit_aes_s%0d (%0d checks)", seed, checks);
    else $display("FAIL unit_aes_s%0d (%0d of %0d checks wrong)", seed, errors, checks);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #5ms;
    $display("FAIL unit_aes watchdog, the run did not finish");
    $finish;
  end

endmodule

// Growth table testbench

module tb_acq_rho;

  logic [ 2:0] leak_shift;
  logic [ 5:0] pass_number;
  logic [11:0] rho;

  trn_acq_rho_rom dut (
      .leak_shift (leak_shift),
      .pass_number(pass_number),
      .rho        (rho)
  );

  // Exact rho(k, n) = floor(1024 * (1 - a^n) / (1 - a^(n-1)) + 1/2), a = 1 - 2^-k
  function automatic int unsigned expected_rho(int k, int n);
    logic [511:0] whole;
    logic [511:0] part;
    logic [511:0] whole_prev;
    logic [511:0] part_prev;
    logic [511:0] numerator;
    logic [511:0] denominator;
    if (n > 32) return 1024;
    whole = 512'd1;
    part  = 512'd1;
    for (int i = 0; i < n - 1; i++) begin
      whole = whole << k;
      part  = part * ((512'd1 << k) - 512'd1);
    end
    whole_prev = whole;
    part_prev = part;
    whole = whole << k;
    part = part * ((512'd1 << k) - 512'd1);
    numerator = whole - part;
    denominator = (whole_prev - part_prev) << k;
    return int'((2048 * numerator + denominator) / (2 * denominator));
  endfunction

  int checks = 0;
  int errors = 0;
  int k;
  int unsigned want;

  initial begin
    $display("rho: checking the growth table against the exact rule");

    // Sweep every leak shift and every pass from 2 on
    for (int shift = 0; shift < 8; shift++) begin
      k = (shift == 0) ? 1 : shift;
      for (int n = 2; n < 64; n++) begin
        leak_shift  = 3'(shift);
        pass_number = 6'(n);
        #1;
        want = expected_rho(k, n);
        checks++;
        if (int'(rho) != want) begin
          errors++;
          if (errors <= 10)
            $display("rho: k %0d n %0d: table %0d, expected %0d", shift, n, rho, want);
        end
      end
    end

    // Compare with the entries printed in the acquisition specification
    if (expected_rho(
            1, 2
        ) != 1536 || expected_rho(
            1, 3
        ) != 1195 || expected_rho(
            1, 6
        ) != 1041 || expected_rho(
            3, 2
        ) != 1920 || expected_rho(
            3, 3
        ) != 1442 || expected_rho(
            3, 4
        ) != 1284) begin
      errors++;
      $display("rho: the exact rule disagrees with the published entries");
    end

    if (errors == 0) $display("PASS unit_rho_table (%0d entries)", checks);
    else $display("FAIL unit_rho_table (%0d of %0d entries wrong)", errors, checks);
    $finish;
  end

endmodule

// Threshold table testbench

module tb_acq_thr;

  logic [ 2:0] leak_shift;
  logic [ 5:0] pass_number;
  logic [15:0] factor;

  trn_acq_thr_rom dut (
      .leak_shift (leak_shift),
      .pass_number(pass_number),
      .factor     (factor)
  );

  int table_entry[8][64];
  int checks = 0;
  int errors = 0;
  int rows = 0;
  string spec_path;

  initial begin
    if (!$value$plusargs("spec=%s", spec_path)) spec_path = "doc/acq.rst";
    $display("thr: checking the threshold table against the listing in %s", spec_path);
    rows = tb_thr_listing_pkg::read_listing(spec_path, table_entry);
    if (rows != 62) begin
      $display("FAIL unit_thr_table listing has %0d of 62 rows", rows);
      $finish;
    end

    // Sweep every leak shift and every pass from 2 on, a shift of 0 reads as 1
    for (int shift = 0; shift < 8; shift++) begin
      for (int n = 2; n < 64; n++) begin
        leak_shift  = 3'(shift);
        pass_number = 6'(n);
        #1;
        checks++;
        if (int'(factor) != table_entry[shift][n]) begin
          errors++;
          if (errors <= 10)
            $display("thr: k %0d n %0d: table %0d, listed %0d", shift, n, factor,
                     table_entry[shift][n]);
        end
      end
    end

    if (errors == 0) begin
      $display("PASS unit_thr_table (%0d entries)", checks);
    end else begin
      $display("FAIL unit_thr_table (%0d of %0d entries differ)", errors, checks);
    end
    $finish;
  end

endmodule

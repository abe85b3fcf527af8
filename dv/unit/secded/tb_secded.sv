// SEC-DED encoder and decoder testbench

module tb_secded;

  timeunit 1ns; timeprecision 1ps;

  localparam int DataWidth = 56;
  localparam int WordWidth = 64;
  localparam int CodeBits = 63;
  localparam int CleanWords = 2000;
  localparam int SingleWords = 200;
  localparam int PairWords = 16;

  typedef struct {
    string name;
    logic [WordWidth-1:0] code;
    logic [DataWidth-1:0] data;
    logic single_error;
    logic double_error;
  } vector_t;

  logic clk;
  logic rst_n;
  logic [DataWidth-1:0] enc_data;
  logic [WordWidth-1:0] enc_code;
  logic code_valid;
  logic [WordWidth-1:0] code;
  logic data_valid;
  logic [DataWidth-1:0] data;
  logic single_error;
  logic double_error;

  int position[DataWidth];
  int seed = 32'h5ECDED01;
  vector_t pending[$];
  int errors[string];
  int checks[string];
  string names[$];

  trn_secded_enc encoder (
      .data(enc_data),
      .code(enc_code)
  );

  trn_secded_dec decoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .code_valid  (code_valid),
      .code        (code),
      .data_valid  (data_valid),
      .data        (data),
      .single_error(single_error),
      .double_error(double_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Hamming position of each data bit, skipping powers of two
  function automatic void build_positions();
    int next = 3;
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      while ((next & (next - 1)) == 0) next++;
      position[bit_index] = next;
      next++;
    end
  endfunction

  // Reference encoder from the Hamming positions
  function automatic logic [WordWidth-1:0] reference_encode(logic [DataWidth-1:0] value);
    logic [5:0] check = '0;
    logic parity;
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (value[bit_index]) check ^= position[bit_index][5:0];
    end
    parity = ^{value, check};
    return {1'b0, parity, check, value};
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    return DataWidth'({$random(seed), $random(seed)});
  endfunction

  function automatic void note(string name);
    if (!checks.exists(name)) begin
      checks[name] = 0;
      errors[name] = 0;
      names.push_back(name);
    end
  endfunction

  // Queue one decoder input with its expected result
  task automatic send(string name, logic [WordWidth-1:0] word, logic [DataWidth-1:0] expect_data,
                      logic expect_single, logic expect_double);
    vector_t entry;
    note(name);
    entry.name = name;
    entry.code = word;
    entry.data = expect_data;
    entry.single_error = expect_single;
    entry.double_error = expect_double;
    pending.push_back(entry);
    code_valid <= 1'b1;
    code <= word;
    @(posedge clk);
    if ($random(seed) % 8 == 0) begin
      code_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Compare decoder outputs one cycle after each input
  always @(posedge clk) begin
    if (rst_n && data_valid) begin
      automatic vector_t entry;
      if (pending.size() == 0) begin
        $display("FAIL decoder output without input");
        $finish;
      end
      entry = pending.pop_front();
      checks[entry.name]++;
      if (data !== entry.data || single_error !== entry.single_error ||
          double_error !== entry.double_error) begin
        errors[entry.name]++;
        if (errors[entry.name] <= 5)
          $display("  mismatch %s code %h: data %h single %b double %b, expected %h %b %b",
                   entry.name, entry.code, data, single_error, double_error, entry.data,
                   entry.single_error, entry.double_error);
      end
    end else if (rst_n) begin
      checks["secded_idle_flags"]++;
      if (single_error || double_error) errors["secded_idle_flags"]++;
    end
  end

  initial begin
    logic [DataWidth-1:0] value;
    logic [WordWidth-1:0] word;
    int failed;

    failed = 0;
    build_positions();
    note("secded_idle_flags");
    rst_n = 1'b0;
    code_valid = 1'b0;
    code = '0;
    enc_data = '0;
    repeat (3) @(posedge clk);

    // Check flags are low in reset
    note("secded_reset");
    checks["secded_reset"]++;
    if (data_valid !== 1'b0 || single_error !== 1'b0 || double_error !== 1'b0)
      errors["secded_reset"]++;
    rst_n <= 1'b1;
    @(posedge clk);

    // Encoder against the reference
    $display("checking encoder on %0d words", CleanWords);
    note("secded_encoder");
    for (int index = 0; index < CleanWords + 2; index++) begin
      value = (index == 0) ? '0 : (index == 1) ? '1 : random_data();
      enc_data = value;
      #1;
      checks["secded_encoder"]++;
      if (enc_code !== reference_encode(value)) begin
        errors["secded_encoder"]++;
        if (errors["secded_encoder"] <= 5)
          $display("  mismatch encoder data %h: %h, expected %h", value, enc_code,
                   reference_encode(value));
      end
    end

    // Clean words decode unchanged
    $display("checking %0d clean words", CleanWords);
    for (int index = 0; index < CleanWords; index++) begin
      value = random_data();
      send("secded_clean", reference_encode(value), value, 1'b0, 1'b0);
    end

    // Every single-bit error, bit 63 ignored
    $display("checking all 64 single-bit errors on %0d words", SingleWords);
    for (int index = 0; index < SingleWords; index++) begin
      value = random_data();
      word = reference_encode(value);
      for (int flip = 0; flip < WordWidth; flip++) begin
        if (flip == CodeBits) send("secded_bit63", word ^ (64'd1 << flip), value, 1'b0, 1'b0);
        else send("secded_single", word ^ (64'd1 << flip), value, 1'b1, 1'b0);
      end
    end

    // Every pair of errors within the 63 code bits
    $display("checking all %0d double-bit errors on %0d words", CodeBits * (CodeBits - 1) / 2,
             PairWords);
    for (int index = 0; index < PairWords; index++) begin
      value = random_data();
      word = reference_encode(value);
      for (int first = 0; first < CodeBits; first++) begin
        for (int second = first + 1; second < CodeBits; second++) begin
          automatic logic [WordWidth-1:0] bad;
          bad = word ^ (64'd1 << first) ^ (64'd1 << second);
          send("secded_double", bad, bad[DataWidth-1:0], 1'b0, 1'b1);
        end
      end
    end

    // Drain and report
    code_valid <= 1'b0;
    repeat (4) @(posedge clk);
    note("secded_drain");
    checks["secded_drain"]++;
    if (pending.size() != 0) errors["secded_drain"]++;

    foreach (names[index]) begin
      automatic string name = names[index];
      if (errors[name] == 0 && checks[name] > 0) begin
        $display("PASS %s (%0d checks)", name, checks[name]);
      end else begin
        $display("FAIL %s (%0d of %0d checks wrong)", name, errors[name], checks[name]);
        failed++;
      end
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("FAIL secded_watchdog");
    $finish;
  end

endmodule

// RAM wrapper model testbench

module tb_ram;

  timeunit 1ns; timeprecision 1ps;

  localparam int Width = 64;

  logic clk;
  logic ram_ce;
  logic ram_we;
  logic [7:0] ram_addr;
  logic [Width-1:0] ram_wdata;
  logic [Width-1:0] ram_rdata;
  logic [Width-1:0] twin_rdata;
  logic rf_we;
  logic [6:0] rf_waddr;
  logic [Width-1:0] rf_wdata;
  logic rf_re;
  logic [6:0] rf_raddr;
  logic [Width-1:0] rf_rdata;

  logic [Width-1:0] expect_ram[256];
  logic [Width-1:0] expect_rf[128];
  int seed = 32'h0BADC0DE;
  int errors[string];
  int checks[string];
  string names[$];

  trn_ram_sp256x64 ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  trn_ram_sp256x64 twin (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (1'b0),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(twin_rdata)
  );

  trn_rf_128x64 rf (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void check(string name, bit ok);
    if (!checks.exists(name)) begin
      checks[name] = 0;
      errors[name] = 0;
      names.push_back(name);
    end
    checks[name]++;
    if (!ok) errors[name]++;
  endfunction

  function automatic logic [Width-1:0] random_word();
    return {$random(seed), $random(seed)};
  endfunction

  // Read one RAM word, data comes one cycle later
  task automatic ram_read(logic [7:0] address, output logic [Width-1:0] value,
                          output logic [Width-1:0] twin_value);
    ram_ce <= 1'b1;
    ram_we <= 1'b0;
    ram_addr <= address;
    @(posedge clk);
    ram_ce <= 1'b0;
    @(negedge clk);
    value = ram_rdata;
    twin_value = twin_rdata;
  endtask

  task automatic rf_read(logic [6:0] address, output logic [Width-1:0] value);
    rf_re <= 1'b1;
    rf_raddr <= address;
    @(posedge clk);
    rf_re <= 1'b0;
    @(negedge clk);
    value = rf_rdata;
  endtask

  initial begin
    logic [Width-1:0] value;
    logic [Width-1:0] twin_value;
    logic [Width-1:0] first_value;
    int same_as_twin;
    int same_as_first;
    int failed;

    same_as_twin = 0;
    same_as_first = 0;
    failed = 0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    rf_we = 1'b0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_re = 1'b0;
    rf_raddr = '0;
    repeat (2) @(posedge clk);

    // Power-up contents are random and differ per instance
    $display("reading power-up contents");
    for (int address = 0; address < 256; address++) begin
      ram_read(8'(address), value, twin_value);
      if (address == 0) first_value = value;
      else if (value == first_value) same_as_first++;
      if (value == twin_value) same_as_twin++;
    end
    check("ram_random_start", same_as_first == 0 && same_as_twin == 0);

    // Write every word, then read it back
    $display("writing and reading 256 RAM words");
    for (int address = 0; address < 256; address++) begin
      expect_ram[address] = random_word();
      ram_ce <= 1'b1;
      ram_we <= 1'b1;
      ram_addr <= 8'(address);
      ram_wdata <= expect_ram[address];
      @(posedge clk);
    end
    ram_ce <= 1'b0;
    ram_we <= 1'b0;
    for (int address = 255; address >= 0; address--) begin
      ram_read(8'(address), value, twin_value);
      check("ram_write_read", value == expect_ram[address]);
    end

    // Back-to-back reads return one word per cycle
    $display("checking back-to-back reads");
    ram_ce <= 1'b1;
    ram_we <= 1'b0;
    for (int address = 0; address < 256; address++) begin
      ram_addr <= 8'(address);
      @(posedge clk);
      #1;
      check("ram_read_latency", ram_rdata == expect_ram[address]);
    end
    ram_ce <= 1'b0;

    // Backdoor bit flips
    $display("injecting bit flips");
    for (int trial = 0; trial < 64; trial++) begin
      automatic logic [7:0] address = 8'($random(seed));
      automatic logic [Width-1:0] mask = 64'd1 << trial;
      if (trial % 2 == 1) mask = mask | (64'd1 << ((trial + 17) % 64));
      @(negedge clk);
      ram.inject_flip(address, mask);
      expect_ram[address] = expect_ram[address] ^ mask;
      ram_read(address, value, twin_value);
      check("ram_inject_flip", value == expect_ram[address]);
    end

    // Register file write and read ports together
    $display("writing and reading 128 register file words");
    for (int address = 0; address < 128; address++) begin
      expect_rf[address] = random_word();
      rf_we <= 1'b1;
      rf_waddr <= 7'(address);
      rf_wdata <= expect_rf[address];
      rf_re <= address > 0;
      rf_raddr <= 7'(address - 1);
      @(posedge clk);
      #1;
      if (address > 0) check("rf_write_read", rf_rdata == expect_rf[address-1]);
    end
    rf_we <= 1'b0;
    rf_re <= 1'b0;
    for (int address = 0; address < 128; address++) begin
      rf_read(7'(address), value);
      check("rf_write_read", value == expect_rf[address]);
    end

    $display("injecting register file bit flips");
    for (int trial = 0; trial < 16; trial++) begin
      automatic logic [6:0] address = 7'($random(seed));
      automatic logic [Width-1:0] mask = random_word();
      @(negedge clk);
      rf.inject_flip(address, mask);
      expect_rf[address] = expect_rf[address] ^ mask;
      rf_read(address, value);
      check("rf_inject_flip", value == expect_rf[address]);
    end

    foreach (names[index]) begin
      automatic string name = names[index];
      if (errors[name] == 0) $display("PASS %s (%0d checks)", name, checks[name]);
      else begin
        $display("FAIL %s (%0d of %0d checks wrong)", name, errors[name], checks[name]);
        failed++;
      end
    end
    $finish;
  end

  initial begin
    #1ms;
    $display("FAIL ram_watchdog");
    $finish;
  end

endmodule

// Two-chain testbench

`timescale 1ns / 1ps

module trn_tb_dual;

  `include "trn_defs.vh"
  `include "trn_regs.vh"

  localparam int CHAINS = 2;
  localparam int MAX_SETTLE = 256;

  // Pins shared by the chains
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [39:0] tb_time = '0;
  logic tb_sync = 1'b0;
  logic pwrite = 1'b0;
  logic [13:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  // Pins of each chain
  logic [17:0] adc_i[CHAINS];
  logic [17:0] adc_q[CHAINS];
  logic [4:0] rf_gain[CHAINS];
  logic psel[CHAINS];
  logic penable[CHAINS];
  logic [31:0] prdata[CHAINS];
  logic pready[CHAINS];
  logic pslverr[CHAINS];
  logic m_axis_tvalid[CHAINS];
  logic m_axis_tready[CHAINS];
  logic [31:0] m_axis_tdata[CHAINS];
  logic [3:0] m_axis_tkeep[CHAINS];
  logic m_axis_tlast[CHAINS];
  logic irq[CHAINS];

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    trn_rx u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .adc_i(adc_i[chain]),
        .adc_q(adc_q[chain]),
        .rf_gain(rf_gain[chain]),
        .tb_time(tb_time),
        .tb_sync(tb_sync),
        .psel(psel[chain]),
        .penable(penable[chain]),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(prdata[chain]),
        .pready(pready[chain]),
        .pslverr(pslverr[chain]),
        .m_axis_tvalid(m_axis_tvalid[chain]),
        .m_axis_tready(m_axis_tready[chain]),
        .m_axis_tdata(m_axis_tdata[chain]),
        .m_axis_tkeep(m_axis_tkeep[chain]),
        .m_axis_tlast(m_axis_tlast[chain]),
        .irq(irq[chain])
    );
  end

  initial begin
    #5;
    forever #1.5025 clk = ~clk;
  end

  longint cycle = 0;
  int errors = 0;
  int watchdog = 4000000;
  int stim_fd[CHAINS];
  longint play_start = -1;
  longint play_left = 0;
  int reports[CHAINS];

  always @(negedge clk) cycle++;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // RF gain stage and ADC of each chain. A code that appears on rf_gain in
  // cycle c applies to the samples of cycle c + settle on.
  int settle = 16;
  logic [4:0] gain_line[CHAINS][MAX_SETTLE];
  logic [4:0] gain_logged[CHAINS];
  bit gain_known[CHAINS];

  function automatic logic [5:0] adc_quantize(input real analog, input int gain);
    real scaled = analog * (10.0 ** ((real'(gain) - 16.0) / 10.0));
    int level = int'($floor(scaled + 0.5));
    if (level > 31) level = 31;
    if (level < -32) level = -32;
    return level[5:0];
  endfunction

  // Drive both chains from their own stimulus files
  initial begin : pin_driver
    logic [31:0] word;
    logic [17:0] next_i;
    logic [17:0] next_q;
    int gain;
    for (int chain = 0; chain < CHAINS; chain++) begin
      adc_i[chain] = '0;
      adc_q[chain] = '0;
      gain_logged[chain] = 5'd0;
      gain_known[chain] = 1'b0;
    end
    forever begin
      @(posedge clk);
      tb_time <= tb_time + 40'd192;
      if (play_start == cycle + 1) $display("PLAY cycle %0d time %0d", cycle + 1, tb_time + 40'd192);
      for (int chain = 0; chain < CHAINS; chain++) begin

        // Log every new gain code with the cycle that carried it
        if (!$isunknown(rf_gain[chain]) && (!gain_known[chain] || rf_gain[chain] != gain_logged[chain])) begin
          $display("GAIN chain %0d cycle %0d code %0d", chain, cycle, rf_gain[chain]);
          gain_logged[chain] = rf_gain[chain];
          gain_known[chain] = 1'b1;
        end
        gain_line[chain][cycle%MAX_SETTLE] = rf_gain[chain];
        if (cycle + 1 >= settle) gain = int'(gain_line[chain][(cycle+1-settle)%MAX_SETTLE]);
        else gain = int'(rf_gain[chain]);

        for (int lane = 0; lane < 3; lane++) begin
          if (play_start >= 0 && cycle + 1 >= play_start && play_left > 0) begin
            void'($fread(word, stim_fd[chain]));
            next_i[6*lane+:6] = adc_quantize(real'($signed({word[23:16], word[31:24]})) / 256.0, gain);
            next_q[6*lane+:6] = adc_quantize(real'($signed({word[7:0], word[15:8]})) / 256.0, gain);
          end else begin
            next_i[6*lane+:6] = '0;
            next_q[6*lane+:6] = '0;
          end
        end
        adc_i[chain] <= next_i;
        adc_q[chain] <= next_q;
      end
      if (play_start >= 0 && cycle + 1 >= play_start && play_left > 0) play_left -= 3;
      if (cycle >= watchdog) begin
        fail($sformatf("watchdog expired after %0d cycles", watchdog));
        finish_test();
      end
    end
  end

  // Collect the report packets of each chain
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_sink
    initial begin
      int unsigned words[$];
      m_axis_tready[chain] = 1'b1;
      forever begin
        @(posedge clk);
        if (rst_n && m_axis_tvalid[chain] && m_axis_tready[chain]) begin
          words.push_back(m_axis_tdata[chain]);
          if (m_axis_tlast[chain]) begin
            $write("REPORT chain %0d cycle %0d words", chain, cycle);
            foreach (words[k]) $write(" %08h", words[k]);
            $write("\n");
            if (words.size() != TRN_REPORT_WORDS || words[0][31:24] != TRN_REPORT_MAGIC)
              fail($sformatf("chain %0d packet of %0d words, word 0 %08h", chain, words.size(), words[0]));
            words.delete();
            reports[chain]++;
          end
        end
      end
    end
  end

  // APB transfer to one chain
  task automatic apb(input int chain, input bit write, input int addr, input int unsigned data,
                     output int unsigned rdata, output bit error, output longint access_cycle);
    @(negedge clk);
    psel[chain] = 1'b1;
    penable[chain] = 1'b0;
    pwrite = write;
    paddr = addr[13:0];
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable[chain] = 1'b1;
    do begin
      @(posedge clk);
    end while (!pready[chain]);
    access_cycle = cycle;
    rdata = prdata[chain];
    error = pslverr[chain];
    @(negedge clk);
    psel[chain] = 1'b0;
    penable[chain] = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic finish_test();
    $display("TB_DONE cycles %0d reports %0d %0d errors %0d", cycle, reports[0], reports[1], errors);
    for (int chain = 0; chain < CHAINS; chain++) if (stim_fd[chain] != 0) $fclose(stim_fd[chain]);
    $finish;
  endtask

  // Command script
  initial begin : script
    string path;
    string stim_path;
    string line;
    string command;
    int fd;
    longint a;
    longint b;
    longint c;
    longint d;
    longint access_cycle;
    longint limit;
    int unsigned rdata;
    bit error;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "no +script= given");
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (chain == 0 && !$value$plusargs("stim0=%s", stim_path)) $fatal(1, "no +stim0= given");
      if (chain == 1 && !$value$plusargs("stim1=%s", stim_path)) $fatal(1, "no +stim1= given");
      stim_fd[chain] = $fopen(stim_path, "rb");
      if (stim_fd[chain] == 0) $fatal(1, "cannot open %s", stim_path);
      psel[chain] = 1'b0;
      penable[chain] = 1'b0;
      reports[chain] = 0;
    end
    void'($value$plusargs("watchdog=%d", watchdog));
    tb_time = 40'hFF_FFF0_0000;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // Reset both chains together
    #0.5 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    while (trn_tb_script_pkg::next_command(fd, line, command, a, b, c, d)) begin
      case (command)
        "write": begin
          apb(int'(a), 1'b1, int'(b), int'(c), rdata, error, access_cycle);
          if (error) fail($sformatf("chain %0d write %03h got PSLVERR", a, b));
        end
        "arm": begin
          apb(int'(a), 1'b1, TRN_REG_CTRL, 1 << TRN_CTRL_ARM, rdata, error, access_cycle);
          if (error) fail($sformatf("chain %0d ARM write got PSLVERR", a));
          $display("ARM chain %0d cycle %0d", a, access_cycle);
        end
        "play": begin
          @(posedge clk);
          play_left = 3 * ((a + 2) / 3);
          play_start = cycle + 2;
        end
        "wait_cycles": repeat (a) @(posedge clk);
        "settle": settle = int'(a);
        "wait_reports": begin
          limit = cycle + b;
          while ((reports[0] + reports[1]) < a && cycle < limit) @(posedge clk);
          if ((reports[0] + reports[1]) < a) fail($sformatf("no report %0d within %0d cycles", a, b));
        end
        "end": break;
        default: fail($sformatf("unknown command %s", command));
      endcase
    end
    finish_test();
  end

endmodule

// RAM error injection

  // Flip bits of a CIR tap in both RAM sets of its bank
  task automatic inject(input int tap, input int unused, input longint mask);
    logic [7:0] word_low;
    logic [7:0] word_high;
    word_low = 8'(tap / TRN_BANKS);
    word_high = 8'(128 + tap / TRN_BANKS);
    @(negedge clk);
`ifdef TRN_GATE
    // The netlist has no RAM backdoor
    fail("RAM error injection is not available in the netlist");
`else
    case (tap % TRN_BANKS)
      0: begin
        u_dut.u_pac.u_ram.g_bank[0].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[0].u_bank.inject_flip(word_high, 64'(mask));
      end
      1: begin
        u_dut.u_pac.u_ram.g_bank[1].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[1].u_bank.inject_flip(word_high, 64'(mask));
      end
      2: begin
        u_dut.u_pac.u_ram.g_bank[2].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[2].u_bank.inject_flip(word_high, 64'(mask));
      end
      3: begin
        u_dut.u_pac.u_ram.g_bank[3].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[3].u_bank.inject_flip(word_high, 64'(mask));
      end
      4: begin
        u_dut.u_pac.u_ram.g_bank[4].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[4].u_bank.inject_flip(word_high, 64'(mask));
      end
      5: begin
        u_dut.u_pac.u_ram.g_bank[5].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[5].u_bank.inject_flip(word_high, 64'(mask));
      end
      6: begin
        u_dut.u_pac.u_ram.g_bank[6].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[6].u_bank.inject_flip(word_high, 64'(mask));
      end
      default: begin
        u_dut.u_pac.u_ram.g_bank[7].u_bank.inject_flip(word_low, 64'(mask));
        u_dut.u_pac.u_ram.g_bank[7].u_bank.inject_flip(word_high, 64'(mask));
      end
    endcase
`endif
    $display("INJECT tap %0d mask %016h", tap, mask);
  endtask

  // Plant a word in the cycle whose pins carry the given sample of the attempt
  task automatic inject_at(input longint sample, input int tap, input longint mask);
    longint target = last_arm_cycle + TRN_ARM_LAT + (sample + 2) / 3;
    if (target <= cycle + 1) begin
      fail($sformatf("planting for cycle %0d requested in cycle %0d", target, cycle));
      return;
    end
    do @(posedge clk); while (cycle < target - 1);
    inject(tap, 0, mask);
    flip_log.push_back('{target, tap, mask});
    $display("INJECT_AT cycle %0d sample %0d", target, 3 * (target - last_arm_cycle - TRN_ARM_LAT));
  endtask

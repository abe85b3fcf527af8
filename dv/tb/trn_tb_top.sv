// Trnava-UWB top-level testbench

`timescale 1ns / 1ps

module trn_tb_top;

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_model_dpi.svh"

  localparam int HIST_BITS = 21;
  localparam int HIST_SIZE = 1 << HIST_BITS;
  localparam int MAX_SETTLE = 256;
  localparam int CFG_FIRST = 'h014;
  localparam int CFG_LAST = 'h0AC;
  localparam int CFG_EXTRA[4] = '{TRN_REG_STS_CFG, TRN_REG_PLD_CFG, TRN_REG_TRK_STEP, TRN_REG_TRK_LIMIT};
  localparam int MODEL_GRACE = 200000;
  localparam int TRN_MODEL_STS_TAPS = 256;
  localparam int TRN_MODEL_STS_REFERENCE = 1;
  localparam int TRN_MODEL_STS_DONE_INDEX = 3;
  localparam int TRN_MODEL_STS_SATURATED = 4;
  localparam int TRN_MODEL_STS_WINDOW = 11;
  localparam longint TRN_MODEL_STS_PARTIAL = 1;
  localparam longint TRN_MODEL_STS_FINAL = 2;
  localparam int TRN_MODEL_PLD_STATUS = 15;
  localparam int TRN_MODEL_PLD_CODED = 11;
  localparam int TRN_MODEL_PLD_TRACKS = 13;
  localparam int TRN_MODEL_FPT_DRIFT = 8;
  localparam int TRACE_CFO_FREQ = 4;
  localparam int TRACE_PEAK_INDEX = 3;
  localparam int TRACE_SEARCH_PASSES = 12;
  localparam int TRACE_PASSES = 9;
  localparam int TRACE_COMMITS = 10;
  localparam int TRACE_CANDIDATES = 16;
  localparam int CAND_PASSED = 5;
  localparam int TRACE_FREQ = 14;

  // Pins
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [17:0] adc_i = '0;
  logic [17:0] adc_q = '0;
  logic [4:0] rf_gain;
  logic [39:0] tb_time = '0;
  logic tb_sync = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [13:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic irq;

  trn_rx u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_i(adc_i),
      .adc_q(adc_q),
      .rf_gain(rf_gain),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  // Start the clock after rst_n has fallen
  initial begin
    #5;
    forever #1.5025 clk = ~clk;
  end

  // Test state
  longint cycle = 0;
  int errors = 0;
  int watchdog = 2000000;
  int verbose = 0;
  int stim_fd = 0;
  int tready_percent = 100;
  int unsigned tready_state = 1;
  int tready_run = 0;
  bit tready_level = 1'b1;
  bit pstrb_random = 1'b0;
  real idle_noise = 0.0;
  int settle = 16;
  bit in_reset = 1'b1;
  longint reset_end_cycle = 0;

  // Cycle number, counted on the falling edge so that every process sees the
  // same value at a rising edge, where it names the cycle that is ending
  always @(negedge clk) cycle++;

  // Pin history, indexed by cycle
  logic [17:0] hist_i[HIST_SIZE];
  logic [17:0] hist_q[HIST_SIZE];
  logic [39:0] hist_time[HIST_SIZE];
  bit hist_sync[HIST_SIZE];
  logic [4:0] hist_gain[HIST_SIZE];
  longint hist_last = -1;
  logic [4:0] gain_line[MAX_SETTLE];

  // Stimulus playback
  longint play_start = -1;
  longint play_offset = 0;
  longint play_left = 0;
  longint play_pending_offset = 0;
  longint play_pending_length = 0;
  bit play_pending = 1'b0;

  // Time base sync schedule
  longint sync_cycle = -1;
  logic [39:0] sync_value = '0;

  // Register image and write log for the model
  typedef struct {
    longint cycle;
    int addr;
    int unsigned value;
  } reg_write_t;
  reg_write_t write_log[$];
  int unsigned ctrl_image = 0;
  longint commit_log[$];
  longint commit_replayed = -1;

  // Reports
  typedef struct {
    longint valid_cycle;
    longint first_cycle;
    longint last_cycle;
    int unsigned words[$];
    logic [3:0] keeps[$];
  } packet_t;
  mailbox #(packet_t) packet_box = new();
  int reports = 0;
  int reports_since_reset = 0;
  int steps_since_reset = 0;
  int corrections_since_reset = 0;
  int code_count[16];
  int packets_opened = 0;
  int opened_code = 0;
  longint opened_cycle = -1;
  bit commit_on_error = 1'b0;
  int scored = 0;
  longint expect_first_cycle[$];
  longint last_attempt_start = -1;
  longint last_decision_cycle = -1;
  longint last_report_first_cycle = -1;
  bit last_report_error = 1'b0;
  longint last_timeout_outcome = -1;
  int model_cir_taps = 0;
  bit model_cir_valid = 1'b0;
  bit model_sts_valid = 1'b0;
  bit scoring = 1'b0;
  int unscored = 0;
  bit unscored_keep_cir = 1'b0;
  longint last_arm_cycle = -1;

  // Planted RAM words, for the model
  typedef struct {
    longint cycle;
    int tap;
    longint mask;
  } flip_t;
  flip_t flip_log[$];

  // Report an error
  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic int sext6(input logic [5:0] value);
    return int'($signed(value));
  endfunction

  // Register reset values, loaded by the script from the interface specification
  int unsigned reset_values[int];

  function automatic int unsigned reset_value(input int addr);
    return reset_values.exists(addr) ? reset_values[addr] : 0;
  endfunction

  // Tell the registers that an arm samples for the attempt
  function automatic bit is_config(input int addr);
    if (addr >= CFG_FIRST && addr <= CFG_LAST) return 1'b1;
    foreach (CFG_EXTRA[k]) if (addr == CFG_EXTRA[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Register image at a given cycle
  function automatic int unsigned image_at(input int addr, input longint at_cycle);
    int unsigned value = reset_value(addr);
    foreach (write_log[n]) begin
      if (write_log[n].cycle <= at_cycle && write_log[n].addr == addr) value = write_log[n].value;
    end
    return value;
  endfunction

  // Gaussian idle noise
  function automatic real gauss();
    real u1 = (real'($urandom_range(32'hFFFFFF, 1))) / 16777216.0;
    real u2 = (real'($urandom_range(32'hFFFFFF, 0))) / 16777216.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // RF gain stage and ADC
  function automatic logic [5:0] adc_quantize(input real analog, input int gain);
    real scaled = analog * (10.0 ** ((real'(gain) - 16.0) / 10.0));
    int level = int'($floor(scaled + 0.5));
    if (level > 31) level = 31;
    if (level < -32) level = -32;
    return level[5:0];
  endfunction

  // Drive the pins once per cycle
  initial begin : pin_driver
    logic [31:0] word;
    logic [17:0] next_i;
    logic [17:0] next_q;
    int gain;
    real analog_i;
    real analog_q;
    forever begin
      @(posedge clk);

      // Record the cycle that ends at this edge
      hist_i[cycle[HIST_BITS-1:0]] = adc_i;
      hist_q[cycle[HIST_BITS-1:0]] = adc_q;
      hist_time[cycle[HIST_BITS-1:0]] = tb_time;
      hist_sync[cycle[HIST_BITS-1:0]] = tb_sync;
      hist_gain[cycle[HIST_BITS-1:0]] = rf_gain;
      hist_last = cycle;
      if (in_reset && cycle + 1 >= reset_end_cycle && reset_end_cycle > 0) in_reset = 1'b0;

      // Gain of the next cycle's samples
      gain_line[cycle%MAX_SETTLE] = rf_gain;
      if (cycle + 1 >= settle) gain = int'(gain_line[(cycle+1-settle)%MAX_SETTLE]);
      else gain = int'(rf_gain);

      // Time base and sync
      if (cycle + 1 == sync_cycle) begin
        tb_sync <= 1'b1;
        tb_time <= sync_value;
      end else begin
        tb_sync <= 1'b0;
        tb_time <= tb_time + 40'd192;
      end

      // Start a queued segment
      if (play_pending && play_start == cycle + 1) begin
        play_pending = 1'b0;
        play_offset = play_pending_offset;
        play_left = play_pending_length;
        void'($fseek(stim_fd, play_offset * 4, 0));
      end

      // Samples of this cycle
      for (int lane = 0; lane < 3; lane++) begin
        if (play_left > 0) begin
          void'($fread(word, stim_fd));
          analog_i = real'($signed({word[23:16], word[31:24]})) / 256.0;
          analog_q = real'($signed({word[7:0], word[15:8]})) / 256.0;
          play_left--;
        end else if (idle_noise > 0.0) begin
          analog_i = idle_noise * gauss() / $sqrt(2.0);
          analog_q = idle_noise * gauss() / $sqrt(2.0);
        end else begin
          analog_i = 0.0;
          analog_q = 0.0;
        end
        next_i[6*lane+:6] = adc_quantize(analog_i, gain);
        next_q[6*lane+:6] = adc_quantize(analog_q, gain);
      end
      adc_i <= next_i;
      adc_q <= next_q;

      if (cycle >= watchdog) begin
        fail($sformatf("watchdog expired after %0d cycles", watchdog));
        finish_test();
      end
    end
  end

  // Payload tracking events on their way to the front end, kept for the
  // scoreboard with their index relative to the attempt's first sample
  typedef struct {
    int unsigned arm_index;
    int index;
    int re;
    int im;
  } pld_event_t;
  pld_event_t pld_events[$];

  // Arm index of every attempt by its seq_start cycle, to find the events of
  // an attempt even when its report leaves after the next attempt ran
  typedef struct {
    longint cycle;
    int unsigned arm_index;
  } arm_entry_t;
  arm_entry_t arm_log[$];

  // Payload trace: the soft pairs at the decoder ports and the tracking events
  // of the payload unit, printed with +pld_trace to compare with the model
  bit pld_trace = 1'b0;
  initial pld_trace = $test$plusargs("pld_trace");
  always @(posedge clk) begin
    if (u_dut.seq_start === 1'b1 && rst_n && !in_reset) arm_log.push_back('{cycle, u_dut.seq_arm_index});
    if (u_dut.pld_trk_valid === 1'b1 && rst_n && !in_reset)
      pld_events.push_back('{u_dut.seq_arm_index, int'(u_dut.pld_trk_index - u_dut.seq_arm_index),
                             int'(u_dut.pld_trk_re), int'(u_dut.pld_trk_im)});
`ifndef TRN_GATE
    if (pld_trace && u_dut.u_pld.u_vit.vit_start) $display("PLD_START_RTL cycle %0d", cycle);
    if (pld_trace && u_dut.u_pld.u_vit.vit_soft_valid)
      $display("PLD_PAIR_RTL %0d %0d cycle %0d", $signed(u_dut.u_pld.u_vit.vit_soft_a),
               $signed(u_dut.u_pld.u_vit.vit_soft_b), cycle);
`endif
    if (pld_trace && u_dut.pld_trk_valid)
      $display("PLD_TRK_RTL %0d %0d %0d", int'(u_dut.pld_trk_index - u_dut.seq_arm_index), $signed(u_dut.pld_trk_re),
               $signed(u_dut.pld_trk_im));
  end

`ifndef TRN_GATE
  // Log the detection candidates of the acquisition unit
  always @(posedge clk) begin
    if (rst_n && !in_reset && u_dut.acq_srch_restart === 1'b1) $display("ACQ_RESTART cycle %0d", cycle);
    if (rst_n && !in_reset && u_dut.acq_detect === 1'b1) $display("ACQ_DETECT cycle %0d", cycle);
  end

  // Record the last tracking event and the seq_stop of each attempt. The front
  // end drops an update whose event came less than 21 cycles before seq_stop,
  // while the model's final frequency word keeps it.
  longint track_last_cycle = -1;
  longint track_stop_cycle = -1;
  bit track_attempt_open = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      track_attempt_open = 1'b0;
    end else begin
      if (u_dut.seq_start === 1'b1) begin
        track_attempt_open = 1'b1;
        track_last_cycle = -1;
      end
      if (track_attempt_open && (u_dut.pac_trk_valid === 1'b1 || u_dut.sts_trk_valid === 1'b1 ||
                                 u_dut.pld_trk_valid === 1'b1))
        track_last_cycle = cycle;
      if (u_dut.seq_stop === 1'b1) begin
        track_attempt_open = 1'b0;
        track_stop_cycle = cycle;
      end
    end
  end
`endif

  // Draw from the TREADY generator, a 32-bit xorshift with its own seed so
  // that the pattern does not move when other processes draw numbers
  function automatic int unsigned tready_draw(input int unsigned limit);
    tready_state ^= tready_state << 13;
    tready_state ^= tready_state >> 17;
    tready_state ^= tready_state << 5;
    return tready_state % (limit + 1);
  endfunction

  // Next TREADY level. A negative rate gives runs of random length, high for 1
  // to 64 cycles and low for 1 to 64 cycles or, one run in eight, 100 to 400
  function automatic bit tready_next();
    if (tready_percent >= 0) return tready_draw(99) < tready_percent;
    if (tready_run == 0) begin
      tready_level = !tready_level;
      if (tready_level) tready_run = 1 + int'(tready_draw(63));
      else if (tready_draw(7) == 0) tready_run = 100 + int'(tready_draw(300));
      else tready_run = 1 + int'(tready_draw(63));
    end
    tready_run--;
    return tready_level;
  endfunction

  // AXI4-Stream sink
  initial begin : stream_sink
    packet_t packet;
    static bit open = 1'b0;
    static longint valid_cycle = -1;
    forever begin
      @(posedge clk);
      if (in_reset) begin
        open = 1'b0;
        valid_cycle = -1;
        m_axis_tready <= 1'b0;
        continue;
      end
      if (m_axis_tvalid && !open && valid_cycle < 0) valid_cycle = cycle;
      if (m_axis_tvalid && m_axis_tready) begin
        if (!open) begin
          packet.words.delete();
          packet.keeps.delete();
          packet.valid_cycle = valid_cycle;
          packet.first_cycle = cycle;
          open = 1'b1;
          packets_opened++;
          opened_code = int'(m_axis_tdata[3:0]);
          opened_cycle = cycle;
        end
        packet.words.push_back(m_axis_tdata);
        packet.keeps.push_back(m_axis_tkeep);
        check_beat(packet.words.size(), packet.words[0]);
        if (m_axis_tlast) begin
          packet.last_cycle = cycle;
          open = 1'b0;
          valid_cycle = -1;
          packet_box.put(packet);
        end
      end
      m_axis_tready <= tready_next();
    end
  end

  // Host that commits the next key and counter on word 0 of every error report, so
  // that the automatic re-arm in E+18 copies a fresh set
  initial begin : error_commit
    static int seen = 0;
    forever begin
      @(posedge clk);
      if (packets_opened != seen) begin
        seen = packets_opened;
        if (commit_on_error && opened_code != int'(TRN_OK) && opened_code != int'(TRN_ERR_ABORTED)) begin
          reg_write(TRN_REG_STS_COMMIT, 1, 4'hF, 1'b0);
          $display("COMMIT_ON_ERROR code %0d, word 0 in cycle %0d, commit in cycle %0d", opened_code, opened_cycle,
                   commit_log[$]);
        end
      end
    end
  end

  // Beat checks on TLAST and TKEEP
  task automatic check_beat(input int count, input int unsigned word0);
    int octets = int'(word0[23:16]);
    int total = TRN_REPORT_WORDS + (octets + 3) / 4;
    logic [3:0] keep = 4'hF;
    if (count == 1 && word0[31:24] != TRN_REPORT_MAGIC)
      fail($sformatf("report word 0 %08h lacks the 0xA5 marker", word0));
    if (count == total && octets % 4 != 0) keep = 4'hF >> (4 - octets % 4);
    if (m_axis_tkeep !== keep) fail($sformatf("beat %0d TKEEP %h, expected %h", count, m_axis_tkeep, keep));
    if (m_axis_tlast !== (count == total))
      fail($sformatf("beat %0d of %0d TLAST %b", count, total, m_axis_tlast));
  endtask

  // APB transfer. The host drives its pins with blocking assignments at the
  // falling edge, because nonblocking updates from two consecutive transfers
  // in one time step were seen to land out of order in Verilator.
  realtime apb_end_time = -1.0;
  bit apb_lock = 1'b0;

  task automatic apb(input bit write, input int addr, input int unsigned data, input logic [3:0] strb,
                     output int unsigned rdata, output bit error, output longint access_cycle);
    // Take turns with the host process that commits on error reports
    while (apb_lock) @(negedge clk);
    apb_lock = 1'b1;
    if ($realtime != apb_end_time) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[13:0];
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    access_cycle = cycle;
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_end_time = $realtime;
    apb_lock = 1'b0;
  endtask

  // Register write with the image kept for the model
  task automatic reg_write(input int addr, input int unsigned data, input logic [3:0] strb,
                           input bit expect_error);
    int unsigned rdata;
    int unsigned merged;
    bit error;
    longint access_cycle;
    apb(1'b1, addr, data, strb, rdata, error, access_cycle);
    if (error !== expect_error)
      fail($sformatf("write %03h PSLVERR %b, expected %b", addr, error, expect_error));
    if (!error && addr == TRN_REG_STS_COMMIT && strb[0] && data[0]) commit_log.push_back(access_cycle);
    if (!error && is_config(addr)) begin
      merged = image_at(addr, access_cycle);
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      write_log.push_back('{access_cycle, addr, merged});
    end
  endtask

  // Full register write, split into random byte strobes where allowed
  task automatic reg_write_full(input int addr, input int unsigned data);
    logic [3:0] left = 4'hF;
    logic [3:0] strb;
    if (pstrb_random) begin
      if ($urandom_range(3, 0) == 0) reg_write(addr, ~data, 4'h0, 1'b0);
      while (left != 0) begin
        strb = 4'($urandom) & left;
        if (strb == 0) strb = left;
        reg_write(addr, data, strb, 1'b0);
        left &= ~strb;
      end
    end else begin
      reg_write(addr, data, 4'hF, 1'b0);
    end
  endtask

  task automatic reg_read(input int addr, output int unsigned rdata, output bit error);
    longint access_cycle;
    apb(1'b0, addr, 0, 4'h0, rdata, error, access_cycle);
  endtask

  // Arm by register write and queue a segment for the attempt's first sample
  task automatic arm(input longint offset, input longint length);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    apb(1'b1, TRN_REG_CTRL, ctrl_image | (1 << TRN_CTRL_ARM), 4'hF, rdata, error, access_cycle);
    if (error) fail("ARM write got PSLVERR");
    last_arm_cycle = access_cycle;
    expect_first_cycle.push_back(access_cycle + TRN_ARM_LAT);
    if (length > 0) begin
      play_pending_offset = offset;
      play_pending_length = length;
      play_start = access_cycle + TRN_ARM_LAT;
      play_pending = 1'b1;
    end
  endtask

  // Play a segment from the next cycle on
  task automatic play(input longint offset, input longint length);
    @(posedge clk);
    play_pending_offset = offset;
    play_pending_length = length;
    play_start = cycle + 2;
    play_pending = 1'b1;
  endtask

  // Write ARM while busy, which must start nothing
  task automatic arm_ignored();
    int unsigned rdata;
    bit error;
    longint access_cycle;
    apb(1'b1, TRN_REG_CTRL, ctrl_image | (1 << TRN_CTRL_ARM), 4'hF, rdata, error, access_cycle);
    if (error) fail("ARM write got PSLVERR");
    $display("NOTE ignored ARM written in cycle %0d", access_cycle);
  endtask

  // Poll a register until its masked value matches
  task automatic wait_read(input int addr, input int unsigned value, input int unsigned mask,
                           input longint timeout);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint limit = cycle + timeout;
    while (cycle < limit) begin
      apb(1'b0, addr, 0, 4'h0, rdata, error, access_cycle);
      if (!error && (rdata & mask) == (value & mask)) begin
        $display("WAIT_READ %03h = %08h in cycle %0d", addr, rdata, access_cycle);
        return;
      end
    end
    fail($sformatf("read %03h: %08h, expected %08h mask %08h within %0d cycles", addr, rdata, value, mask,
                   timeout));
  endtask

  task automatic wait_reports(input int count, input longint timeout);
    longint limit = cycle + timeout;
    while (scored < count && cycle < limit) @(posedge clk);
    if (scored < count) fail($sformatf("no report %0d within %0d cycles", count, timeout));
  endtask

  // Wait for the next report with a given outcome code
  task automatic wait_code(input int code, input longint timeout);
    int seen = code_count[code];
    longint limit = cycle + timeout;
    while (code_count[code] == seen && cycle < limit) @(posedge clk);
    if (code_count[code] == seen) fail($sformatf("no report with code %0d within %0d cycles", code, timeout));
  endtask

  // Wait until the queued and the playing segment have left the pins
  task automatic wait_play(input longint timeout);
    longint limit = cycle + timeout;
    while ((play_pending || play_left > 0) && cycle < limit) @(posedge clk);
    if (play_pending || play_left > 0) fail($sformatf("segment still playing after %0d cycles", timeout));
  endtask

  // Poll STATUS until the state matches, HOLD counting as IDLE
  task automatic wait_state(input int state, input longint timeout, output longint seen_cycle);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint limit = cycle + timeout;
    seen_cycle = -1;
    while (cycle < limit) begin
      apb(1'b0, TRN_REG_STATUS, 0, 4'h0, rdata, error, access_cycle);
      if (int'(rdata[3:0]) == state || (state == TRN_ST_IDLE && rdata[3:0] == TRN_ST_HOLD)) begin
        seen_cycle = access_cycle;
        return;
      end
    end
    fail($sformatf("state %0d not reached within %0d cycles", state, timeout));
  endtask

  // Abort and measure the cycles to idle
  task automatic abort_attempt(input int limit);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint seen_cycle;
    apb(1'b1, TRN_REG_CTRL, ctrl_image | (1 << TRN_CTRL_ABORT), 4'hF, rdata, error, access_cycle);
    wait_state(TRN_ST_IDLE, 64, seen_cycle);
    $display("ABORT_IDLE %0d", seen_cycle - access_cycle);
    if (seen_cycle < 0 || seen_cycle - access_cycle > limit)
      fail($sformatf("abort took %0d cycles to idle", seen_cycle - access_cycle));
  endtask

  // Drop what the testbench knows of attempts before a reset
  function automatic void forget_attempts();
    write_log.delete();
    expect_first_cycle.delete();
    reports_since_reset = 0;
    steps_since_reset = 0;
    corrections_since_reset = 0;
    model_cir_valid = 1'b0;
    last_report_error = 1'b0;
    last_decision_cycle = -1;
    last_timeout_outcome = -1;
    last_attempt_start = reset_end_cycle - 1;
    play_pending = 1'b0;
    play_left = 0;
  endfunction

  // Reset the block, optionally with an APB read at the first cycle after it.
  // With early set, the setup phase falls in the last reset cycle, so the
  // access phase is the first cycle after reset.
  task automatic reset_block(input int length, input bit access_after, input bit early, input bit arm_after = 1'b0,
                             input longint arm_offset = 0, input longint arm_length = 0);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    reset_end_cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 3;
    forget_attempts();
    @(posedge clk);
    if (!early) @(posedge clk);
    if (arm_after) begin
      arm(arm_offset, arm_length);
      if (last_arm_cycle != reset_end_cycle + 1)
        fail($sformatf("ARM after reset completed in cycle %0d (first cycle out of reset %0d)", last_arm_cycle,
                       reset_end_cycle));
      else $display("RESET_ARM completed %0d cycles after reset", last_arm_cycle - reset_end_cycle);
    end else if (access_after) begin
      apb(1'b0, TRN_REG_ID, 0, 4'h0, rdata, error, access_cycle);
      if (access_cycle != reset_end_cycle + 1 || error || rdata != TRN_ID_VALUE)
        fail($sformatf("access after reset completed in cycle %0d (first cycle out of reset %0d), data %08h, error %b",
                       access_cycle, reset_end_cycle, rdata, error));
      else $display("RESET_ACCESS completed %0d cycles after reset", access_cycle - reset_end_cycle);
    end
    while (cycle + 1 < reset_end_cycle) @(posedge clk);
  endtask

  // Wait until a transfer started now has its access phase in cycle target
  task automatic align_access(input longint target);
    @(posedge clk);
    if (cycle > target - 2) fail($sformatf("access cycle %0d cannot be reached from cycle %0d", target, cycle));
    while (cycle < target - 2) @(posedge clk);
  endtask

  // Write ABORT with its access phase in the given cycle and measure the cycles to idle
  task automatic abort_in(input longint target, input int limit);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint seen_cycle;
    align_access(target);
    apb(1'b1, TRN_REG_CTRL, ctrl_image | (1 << TRN_CTRL_ABORT), 4'hF, rdata, error, access_cycle);
    if (error) fail("ABORT write got PSLVERR");
    if (access_cycle != target) fail($sformatf("ABORT access phase in cycle %0d, not %0d", access_cycle, target));

    // A negative limit leaves the cycles after the abort to the next step
    if (limit < 0) return;
    wait_state(TRN_ST_IDLE, 64, seen_cycle);
    $display("ABORT_AT %0d cycles after the arm", access_cycle - last_arm_cycle);
    $display("ABORT_IDLE %0d", seen_cycle - access_cycle);
    if (seen_cycle < 0 || seen_cycle - access_cycle > limit)
      fail($sformatf("abort took %0d cycles to idle", seen_cycle - access_cycle));
  endtask

  // Clear IRQ_STATUS.SYNC with a time base sync offset cycles from the
  // access phase of the clear. A sync in or after that cycle leaves the bit set.
  task automatic sync_race(input int offset);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint pulse_cycle;
    bit expected;
    @(posedge clk);
    pulse_cycle = cycle + 3 + offset;
    sync_cycle = pulse_cycle;
    sync_value = tb_time + 40'd192 * 40'(3 + offset);
    @(posedge clk);
    apb(1'b1, TRN_REG_IRQ_STATUS, 1 << TRN_IRQ_SYNC, 4'hF, rdata, error, access_cycle);
    if (access_cycle != pulse_cycle - offset)
      fail($sformatf("IRQ_STATUS clear in cycle %0d, expected %0d", access_cycle, pulse_cycle - offset));
    while (cycle < pulse_cycle + 2) @(posedge clk);
    if (!hist_sync[pulse_cycle[HIST_BITS-1:0]]) fail($sformatf("no sync pulse in cycle %0d", pulse_cycle));
    reg_read(TRN_REG_IRQ_STATUS, rdata, error);
    expected = (pulse_cycle >= access_cycle);
    $display("SYNC_RACE sync %0d cycles after the clear, SYNC bit %b", pulse_cycle - access_cycle,
             rdata[TRN_IRQ_SYNC]);
    if (error || rdata[TRN_IRQ_SYNC] !== expected)
      fail($sformatf("sync %0d cycles after the clear: IRQ_STATUS %08h, SYNC expected %b", pulse_cycle - access_cycle,
                     rdata, expected));
    apb(1'b1, TRN_REG_IRQ_STATUS, 1 << TRN_IRQ_SYNC, 4'hF, rdata, error, access_cycle);
  endtask

  // Read a CIR window in random order with random paddr[1:0], waiting gap
  // cycles between reads, and compare it with the model's window as it stood
  // at the start. For the preamble window, extra reads of taps at or above P
  // must return zero with no error.
  task automatic check_window(input bit sts, input int gap, input int extra);
    int unsigned rdata;
    bit error;
    int words;
    int taps;
    int mismatches = 0;
    int tap;
    int order[$];
    int expected[$];
    int base;
    longint access_cycle;
    longint start_cycle = cycle;
    if (sts ? !model_sts_valid : !model_cir_valid) begin
      fail($sformatf("%s window check requested with no model window", sts ? "STS" : "preamble"));
      return;
    end
    taps = sts ? TRN_MODEL_STS_TAPS : model_cir_taps;
    words = 2 * taps;
    base = sts ? TRN_WIN_STS_BASE : TRN_WIN_PRE_BASE;
    for (int word = 0; word < words; word++) begin
      if (sts) expected.push_back((word % 2 == 0) ? trn_model_sts_cir_i(word / 2) : trn_model_sts_cir_q(word / 2));
      else expected.push_back((word % 2 == 0) ? trn_model_cir_i(word / 2) : trn_model_cir_q(word / 2));
      order.push_back(word);
    end
    order.shuffle();
    foreach (order[n]) begin
      apb(1'b0, base + 4 * order[n] + int'($urandom_range(3, 0)), 0, 4'h0, rdata, error, access_cycle);
      if (error || rdata != expected[order[n]]) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("%s word %0d: RTL %08h error %b, model %08h", sts ? "STS CIR" : "CIR", order[n], rdata,
                         error, expected[order[n]]));
      end
      if (gap > 0) repeat (gap) @(posedge clk);
    end
    for (int n = 0; n < extra && !sts; n++) begin
      tap = (n == 0) ? taps : (n == 1) ? 1023 : int'($urandom_range(1023, taps));
      apb(1'b0, base + 8 * tap + 4 * int'($urandom_range(1, 0)), 0, 4'h0, rdata, error, access_cycle);
      if (error || rdata != 0) begin
        mismatches++;
        fail($sformatf("CIR tap %0d at or above P: %08h error %b, expected zero", tap, rdata, error));
      end
    end
    $display("WINDOW %s %0d words in random order over %0d cycles, %0d reads above P, %0d mismatches",
             sts ? "STS" : "preamble", words, cycle - start_cycle, sts ? 0 : extra, mismatches);
  endtask

  // Compare the counters with the reports seen since reset
  task automatic check_counters();
    int unsigned rdata;
    bit error;
    reg_read(TRN_REG_CNT_REPORTS, rdata, error);
    if (error || rdata != reports_since_reset)
      fail($sformatf("CNT_REPORTS %0d error %b, %0d reports since reset", rdata, error, reports_since_reset));
    reg_read(TRN_REG_CNT_GAIN_STEP, rdata, error);
    if (error || rdata < steps_since_reset)
      fail($sformatf("CNT_GAIN_STEP %0d below the %0d gain steps reported", rdata, steps_since_reset));
    $display("COUNTERS reports %0d, gain steps %0d (%0d in reports)", reports_since_reset, rdata, steps_since_reset);
    reg_read(TRN_REG_CNT_RAM_CORR, rdata, error);
    if (error || rdata < corrections_since_reset)
      fail($sformatf("CNT_RAM_CORR %0d below the %0d corrected words reported", rdata, corrections_since_reset));
    $display("COUNTERS corrected RAM words %0d (%0d in reports)", rdata, corrections_since_reset);
  endtask

  // Reset while a window read waits. The host keeps the transfer up through
  // reset, and it must complete after reset within the window wait bound.
  task automatic reset_mid_read(input int addr, input int delay, input int length);
    int unsigned rdata;
    bit error;
    longint access_cycle;
    longint reset_start;
    fork
      apb(1'b0, addr, 0, 4'h0, rdata, error, access_cycle);
      begin
        repeat (delay) @(posedge clk);
        reset_start = cycle;
        rst_n <= 1'b0;
        in_reset = 1'b1;
        reset_end_cycle = 0;
        repeat (length) @(posedge clk);
        rst_n <= 1'b1;
        reset_end_cycle = cycle + 3;
        forget_attempts();
      end
    join
    $display("RESET_READ %04h completed %0d cycles after reset ended, data %08h error %b", addr,
             access_cycle - reset_end_cycle, rdata, error);
    if (access_cycle < reset_end_cycle || access_cycle > reset_end_cycle + 17)
      fail($sformatf("read of %04h across reset completed in cycle %0d, reset ended in cycle %0d", addr,
                     access_cycle, reset_end_cycle));
    while (cycle + 1 < reset_end_cycle) @(posedge clk);
  endtask

  // Score one report against the model
  task automatic score(input packet_t packet);
    longint start;
    longint expected;
    longint last;
    longint next;
    logic [39:0] arm_time;
    int unsigned model_word;
    int unsigned mask;
    int done;
    int attempt;
    int mismatches = 0;
    int failed;
    int code = int'(packet.words[0][3:0]);
    int state = int'(packet.words[0][7:4]);
    pld_event_t events[$];
    int unsigned arm_index = 0;

    reports++;
    code_count[code]++;
    attempt = reports_since_reset;
    reports_since_reset++;
    steps_since_reset += int'(packet.words[1][15:8]);
    corrections_since_reset += int'(packet.words[1][23:16]);
    arm_time = {packet.words[3][7:0], packet.words[2]};
    $write("REPORT %0d cycle %0d code %0d state %0d words", reports - 1, packet.first_cycle, code, state);
    foreach (packet.words[k]) $write(" %08h", packet.words[k]);
    $write("\n");
    if (int'(packet.words[0][15:8]) != attempt % 256)
      fail($sformatf("attempt number %0d, expected %0d", packet.words[0][15:8], attempt % 256));

    // An abort before the first sample leaves no arm time
    if (code == TRN_ERR_ABORTED && arm_time == 0) begin
      if (expect_first_cycle.size() > 0) void'(expect_first_cycle.pop_front());
      $display("SCORE %0d aborted in state %0d before the first sample", reports - 1, state);
      last_report_error = 1'b0;
      last_timeout_outcome = -1;
      scored++;
      return;
    end

    // Find the attempt's first sample from its arm time
    expected = expect_first_cycle.size() > 0 ? expect_first_cycle[0] : -1;
    start = -1;
    for (longint c = last_attempt_start + 1; c <= hist_last; c++) begin
      if (hist_last - c >= HIST_SIZE - 1) continue;
      if (hist_time[c[HIST_BITS-1:0]] == arm_time) begin
        start = c;
        break;
      end
    end
    if (expected >= 0 && (start == expected || !ctrl_image[TRN_CTRL_AUTO_REARM])) begin
      void'(expect_first_cycle.pop_front());
      if (start != expected && !(code == TRN_ERR_ABORTED && arm_time == 0)) begin
        fail($sformatf("arm time %010h seen in cycle %0d, not at the first-sample cycle %0d", arm_time, start,
                       expected));
        scored++;
        return;
      end
    end else if (start < 0) begin
      fail($sformatf("arm time %010h of report %0d not seen on the pins", arm_time, reports - 1));
      scored++;
      return;
    end else if (last_report_error) begin
      $display("REARM %0d cycles after the error report", start - TRN_ARM_LAT - last_report_first_cycle);
    end
    if (last_report_error && last_decision_cycle >= 0)
      $display("REARM_MODEL %0d cycles after the model's decision", start - TRN_ARM_LAT - last_decision_cycle);
    last_attempt_start = start;
    $display("ARM_CYCLE %0d %0d", reports - 1, start - TRN_ARM_LAT);

    // An acquisition timeout ends in a cycle known from the pins, so the
    // re-arm after it is measured from that outcome cycle
    if (last_timeout_outcome >= 0 && ctrl_image[TRN_CTRL_AUTO_REARM])
      $display("REARM_OUTCOME %0d cycles after the acquisition timeout", start - TRN_ARM_LAT - last_timeout_outcome);
    last_timeout_outcome = -1;
    if (code == TRN_ERR_ACQ_TIMEOUT)
      last_timeout_outcome = start - TRN_ARM_LAT + 1 +
          256 * longint'(image_at(TRN_REG_ACQ_TIMEOUT, start - TRN_ARM_LAT) & 32'hFFFFFF);

    // Skip the model for aborts, planted RAM errors and a held CIR
    if (unscored > 0) begin
      unscored--;
      $display("SCORE %0d not compared, the model sees no planted RAM error, held CIR or forced event", reports - 1);
      last_report_error = (code != TRN_OK);
      last_report_first_cycle = packet.valid_cycle;
      last_decision_cycle = -1;
      if (!unscored_keep_cir) model_cir_valid = 1'b0;
      model_sts_valid = 1'b0;
      scored++;
      return;
    end
    if (code == TRN_ERR_ABORTED) begin
      $display("SCORE %0d aborted in state %0d", reports - 1, state);
      last_report_error = 1'b0;
      model_sts_valid = 1'b0;
      scored++;
      return;
    end

    // Run the model over the attempt
    for (int addr = CFG_FIRST; addr <= CFG_LAST; addr += 4)
      trn_model_set_reg(addr, image_at(addr, start - TRN_ARM_LAT));
    foreach (CFG_EXTRA[k]) trn_model_set_reg(CFG_EXTRA[k], image_at(CFG_EXTRA[k], start - TRN_ARM_LAT));

    // Replay the key commits up to the arm, which only set the fresh flag
    foreach (commit_log[n]) begin
      if (commit_log[n] > commit_replayed && commit_log[n] <= start - TRN_ARM_LAT) begin
        trn_model_set_reg(TRN_REG_STS_COMMIT, 1);
        commit_replayed = commit_log[n];
      end
    end
    trn_model_arm(hist_time[start[HIST_BITS-1:0]]);

    // Tell the model of double-bit words planted in this attempt
    foreach (flip_log[n]) begin
      if (flip_log[n].cycle >= start && flip_log[n].cycle <= packet.first_cycle && $countones(flip_log[n].mask) >= 2)
      begin
        trn_model_ram_flip(flip_log[n].tap, 3 * (flip_log[n].cycle - start));
        $display("MODEL_FLIP tap %0d from sample %0d", flip_log[n].tap, 3 * (flip_log[n].cycle - start));
      end
    end
    next = start;
    done = 0;
    last = cycle + MODEL_GRACE;
    while (done == 0) begin
      while (next > hist_last && cycle < last) @(posedge clk);
      if (next > hist_last) break;
      done = trn_model_push(
          byte'(sext6(hist_i[next[HIST_BITS-1:0]][5:0])), byte'(sext6(hist_q[next[HIST_BITS-1:0]][5:0])),
          byte'(sext6(hist_i[next[HIST_BITS-1:0]][11:6])), byte'(sext6(hist_q[next[HIST_BITS-1:0]][11:6])),
          byte'(sext6(hist_i[next[HIST_BITS-1:0]][17:12])), byte'(sext6(hist_q[next[HIST_BITS-1:0]][17:12])),
          hist_sync[next[HIST_BITS-1:0]], hist_time[next[HIST_BITS-1:0]]);
      if (trn_model_rf_gain() != int'(hist_gain[next[HIST_BITS-1:0]]) && mismatches < 4) begin
        mismatches++;
        fail($sformatf("rf_gain %0d in attempt cycle %0d, model %0d", hist_gain[next[HIST_BITS-1:0]],
                       next - start, trn_model_rf_gain()));
      end
      next++;
    end
    if (done == 0) begin
      fail($sformatf("model did not decide report %0d within %0d cycles", reports - 1, next - start));
      scored++;
      return;
    end
    last_decision_cycle = next - 1;
    $display("MODEL %0d decided %0d cycles after the first sample, report %0d cycles after it", reports - 1,
             next - start, packet.first_cycle - start);
    $display("MODEL_CODE %0d %0d", reports - 1, trn_model_report_word(0) & 32'hF);
    $display("MODEL_DETECT %0d passes %0d peak %0d", reports - 1, trn_model_trace(TRACE_SEARCH_PASSES),
             trn_model_trace(TRACE_PEAK_INDEX));
    failed = 0;
    for (int k = 0; k < trn_model_trace(TRACE_CANDIDATES) && k < 64; k++)
      if (trn_model_acq_candidate(k, CAND_PASSED) == 0) failed++;
    $display("MODEL_COHERENT %0d passes %0d commits %0d candidates %0d failed %0d", reports - 1,
             trn_model_trace(TRACE_PASSES), trn_model_trace(TRACE_COMMITS), trn_model_trace(TRACE_CANDIDATES), failed);

    // Compare the report bit for bit, attempt number aside
    mismatches = 0;
    for (int k = 0; k < TRN_REPORT_WORDS; k++) begin
      model_word = trn_model_report_word(k);
      mask = (k == 0) ? 32'hFFFF00FF : 32'hFFFFFFFF;
      if (((packet.words[k] ^ model_word) & mask) != 0) begin
        mismatches++;
        fail($sformatf("report %0d word %0d: RTL %08h, model %08h", reports - 1, k, packet.words[k],
                       model_word));
      end
    end

    // Compare the payload words and their TKEEP
    if (packet.words.size() != trn_model_packet_words()) begin
      mismatches++;
      fail($sformatf("report %0d: packet of %0d words, model %0d", reports - 1, packet.words.size(),
                     trn_model_packet_words()));
    end
    for (int k = TRN_REPORT_WORDS; k < packet.words.size() && k < trn_model_packet_words(); k++) begin
      model_word = trn_model_packet_word(k);
      if (packet.words[k] != model_word || int'(packet.keeps[k]) != trn_model_packet_keep(k)) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("report %0d payload word %0d: RTL %08h keep %h, model %08h keep %h", reports - 1,
                         k - TRN_REPORT_WORDS, packet.words[k], packet.keeps[k], model_word,
                         trn_model_packet_keep(k)));
      end
    end
    if (packet.words.size() > TRN_REPORT_WORDS)
      $display("PAYLOAD %0d octets %0d words %0d", reports - 1, packet.words[0][23:16],
               packet.words.size() - TRN_REPORT_WORDS);

    // Take the payload tracking events of this attempt by its arm index
    foreach (arm_log[n]) if (arm_log[n].cycle <= start) arm_index = arm_log[n].arm_index;
    foreach (pld_events[n]) if (pld_events[n].arm_index == arm_index) events.push_back(pld_events[n]);
    pld_events = pld_events.find(e) with (e.arm_index != arm_index);

    // Compare the payload tracking events with the model's, index and vector
    if (events.size() != int'(trn_model_pld_query(TRN_MODEL_PLD_TRACKS))) begin
      mismatches++;
      fail($sformatf("report %0d: %0d payload tracking events, model %0d", reports - 1, events.size(),
                     trn_model_pld_query(TRN_MODEL_PLD_TRACKS)));
    end
    foreach (events[k]) begin
      if (k >= int'(trn_model_pld_query(TRN_MODEL_PLD_TRACKS))) break;
      if (longint'(events[k].index) != trn_model_pld_track_event(k, 0) ||
          longint'(events[k].re) != trn_model_pld_track_event(k, 1) ||
          longint'(events[k].im) != trn_model_pld_track_event(k, 2)) begin
        mismatches++;
        fail($sformatf("report %0d payload tracking event %0d: RTL %0d %0d %0d, model %0d %0d %0d", reports - 1, k,
                       events[k].index, events[k].re, events[k].im, trn_model_pld_track_event(k, 0),
                       trn_model_pld_track_event(k, 1), trn_model_pld_track_event(k, 2)));
        break;
      end
    end
    if (events.size() > 0) $display("PLD_TRK %0d events %0d", reports - 1, events.size());
    if (mismatches == 0) $display("SCORE %0d match", reports - 1);
    if (pld_trace) begin
      for (int i = 0; i + 1 < int'(trn_model_pld_query(TRN_MODEL_PLD_CODED)); i += 2)
        $display("PLD_PAIR_MODEL %0d %0d", trn_model_pld_soft(i), trn_model_pld_soft(i + 1));
      for (int k = 0; k < int'(trn_model_pld_query(TRN_MODEL_PLD_TRACKS)); k++)
        $display("PLD_TRK_MODEL %0d %0d %0d", trn_model_pld_track_event(k, 0), trn_model_pld_track_event(k, 1),
                 trn_model_pld_track_event(k, 2));
    end
    model_cir_taps = 2 * int'(image_at('h014, start - TRN_ARM_LAT) & 'h7F) *
        (((image_at('h014, start - TRN_ARM_LAT) >> 8) & 1) ? 16 : 4);
    model_cir_valid = (code == TRN_OK || code == TRN_ERR_STS_QUALITY || code == TRN_ERR_PATH_MISMATCH ||
                       code == TRN_ERR_PRE_QUALITY);

    // The STS window is known when the attempt reached its end or never touched it
    case (trn_model_sts_query(TRN_MODEL_STS_WINDOW))
      TRN_MODEL_STS_FINAL: model_sts_valid = 1'b1;
      TRN_MODEL_STS_PARTIAL: model_sts_valid = 1'b0;
      default: ;
    endcase
    $display("STS %0d window %0d reference %0d done %0d saturated %0d", reports - 1,
             trn_model_sts_query(TRN_MODEL_STS_WINDOW), trn_model_sts_query(TRN_MODEL_STS_REFERENCE),
             trn_model_sts_query(TRN_MODEL_STS_DONE_INDEX), trn_model_sts_query(TRN_MODEL_STS_SATURATED));
    last_report_error = (code != TRN_OK);
    last_report_first_cycle = packet.valid_cycle;
    scored++;
  endtask

  initial begin : scoreboard
    packet_t packet;
    forever begin
      packet_box.get(packet);
      scoring = 1'b1;
      score(packet);
      scoring = 1'b0;
    end
  end

  // Read the preamble CIR window and compare it with the model
  task automatic check_cir();
    int unsigned rdata;
    bit error;
    int mismatches = 0;
    int expected;
    if (!model_cir_valid) begin
      fail("CIR check requested without a successful scored attempt");
      return;
    end
    for (int word = 0; word < 2 * model_cir_taps; word++) begin
      reg_read(TRN_WIN_PRE_BASE + 4 * word, rdata, error);
      expected = (word % 2 == 0) ? trn_model_cir_i(word / 2) : trn_model_cir_q(word / 2);
      if (error || rdata != expected) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("CIR word %0d: RTL %08h error %b, model %08h", word, rdata, error, expected));
      end
    end
    $display("CIR %0d taps, %0d mismatches", model_cir_taps, mismatches);
  endtask

  // Read the STS CIR window and compare it with the model
  task automatic check_sts();
    int unsigned rdata;
    bit error;
    int mismatches = 0;
    int expected;
    int magnitude;
    int peak = 0;
    int peak_tap = 0;
    if (!model_sts_valid) begin
      fail("STS check requested, but the last scored attempt did not complete its STS window in the model");
      return;
    end
    for (int word = 0; word < 2 * TRN_MODEL_STS_TAPS; word++) begin
      reg_read(TRN_WIN_STS_BASE + 4 * word, rdata, error);
      expected = (word % 2 == 0) ? trn_model_sts_cir_i(word / 2) : trn_model_sts_cir_q(word / 2);
      if (error || rdata != expected) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("STS CIR word %0d: RTL %08h error %b, model %08h", word, rdata, error, expected));
      end
    end
    for (int tap = 0; tap < TRN_MODEL_STS_TAPS; tap++) begin
      magnitude = (trn_model_sts_cir_i(tap) < 0 ? -trn_model_sts_cir_i(tap) : trn_model_sts_cir_i(tap)) +
          (trn_model_sts_cir_q(tap) < 0 ? -trn_model_sts_cir_q(tap) : trn_model_sts_cir_q(tap));
      if (magnitude > peak) begin
        peak = magnitude;
        peak_tap = tap;
      end
    end
    $display("STS_CIR %0d taps, %0d mismatches, model peak tap %0d magnitude %0d", TRN_MODEL_STS_TAPS,
             mismatches, peak_tap, peak);
  endtask

  // Read PLD_STATUS and compare it with the model's payload status
  task automatic check_pld_status();
    int unsigned rdata;
    bit error;
    int unsigned expected = int'(trn_model_pld_query(TRN_MODEL_PLD_STATUS));
    reg_read(TRN_REG_PLD_STATUS, rdata, error);
    if (error || rdata != expected)
      fail($sformatf("PLD_STATUS %08h error %b, model %08h", rdata, error, expected));
    else $display("PLD_STATUS %08h", rdata);
  endtask

  // Read FP_DRIFT and compare all its bits with the model's drift correction.
  // A nonzero sign makes the case require a model correction of that sign.
  task automatic check_fp_drift(input int sign);
    int unsigned rdata;
    bit error;
    longint drift = trn_model_fpt_query(TRN_MODEL_FPT_DRIFT);
    int unsigned expected = {16'h0000, 16'(drift)};
    reg_read(TRN_REG_FP_DRIFT, rdata, error);
    $display("FP_DRIFT %08h, model drift %0d", rdata, drift);
    if (error || rdata != expected)
      fail($sformatf("FP_DRIFT %08h error %b, model drift %0d, expected %08h", rdata, error, drift, expected));
    if ((sign < 0 && drift >= 0) || (sign > 0 && drift <= 0))
      fail($sformatf("model drift %0d, the case needs the sign of %0d", drift, sign));
  endtask

  // Read NCO_STATUS and compare it with the model's final frequency word.
  // A nonzero least makes the case require a model tracking correction, the
  // final word less the loaded one, of at least that size.
  task automatic check_nco(input int least);
    int unsigned rdata;
    bit error;
    longint freq = trn_model_trace(TRACE_FREQ);
    longint correction = freq - trn_model_trace(TRACE_CFO_FREQ);
    int unsigned expected = {8'h00, 24'(freq)};
    reg_read(TRN_REG_NCO_STATUS, rdata, error);
    $display("NCO_STATUS %08h, model word %0d, tracking correction %0d", rdata, freq, correction);
    if (error || rdata != expected)
      fail($sformatf("NCO_STATUS %08h error %b, model %08h", rdata, error, expected));
    if (correction < least && correction > -least)
      fail($sformatf("tracking correction %0d of the model, the case needs at least %0d", correction, least));

    // Require the last tracking event more than 21 cycles before seq_stop
`ifndef TRN_GATE
    if (track_last_cycle < 0) begin
      $display("NCO_STATUS no tracking event in the attempt");
    end else begin
      $display("NCO_STATUS last tracking event %0d cycles before seq_stop", track_stop_cycle - track_last_cycle);
      if (track_stop_cycle - track_last_cycle <= 21)
        fail($sformatf("last tracking event %0d cycles before seq_stop, check_nco needs more than 21",
                       track_stop_cycle - track_last_cycle));
    end
`else
    fail("check_nco needs the tracking events, which the gate netlist does not show");
`endif
  endtask

  // Double-bit and single-bit RAM errors through the RAM model backdoor
  `include "trn_tb_inject.svh"

  // Unit events forced into the sequencer
  `include "trn_tb_force.svh"

  task automatic finish_test();
    $display("TB_DONE cycles %0d reports %0d errors %0d", cycle, reports, errors);
    if (stim_fd != 0) $fclose(stim_fd);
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
    int unsigned rdata;
    bit error;
    longint seen_cycle;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "no +script= given");
    if ($value$plusargs("stim=%s", stim_path)) begin
      stim_fd = $fopen(stim_path, "rb");
      if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    end
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($value$plusargs("time0=%d", a)) tb_time = 40'(a);
    else tb_time = 40'hFF_FFF0_0000;
    void'($value$plusargs("verbose=%d", verbose));
    if ($value$plusargs("tready_seed=%d", a)) tready_state = (a == 0) ? 1 : int'(a);
    if (!$value$plusargs("verilator+seed+%d", b)) b = 0;
    $display("TB_SEED random initial state with seed %0d, TREADY seed %0d", b, tready_state);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    #0.5 rst_n = 1'b0;
    reset_block(8, 1'b0, 1'b0);

    while (trn_tb_script_pkg::next_command(fd, line, command, a, b, c, d)) begin
      if (verbose != 0) $display("CMD cycle %0d: %s", cycle, line.substr(0, line.len() - 2));
      case (command)
        "write": reg_write_full(int'(a), int'(b));
        "write_strb": reg_write(int'(a), int'(b), 4'(c), 1'b0);
        "write_err": reg_write(int'(a), int'(b), 4'hF, 1'b1);
        "write_strb_err": reg_write(int'(a), int'(b), 4'(c), 1'b1);
        "read": begin
          reg_read(int'(a), rdata, error);
          if (error || (rdata & int'(c)) != (int'(b) & int'(c)))
            fail($sformatf("read %03h: %08h error %b, expected %08h mask %08h", a, rdata, error, b, c));
        end
        "read_any": reg_read(int'(a), rdata, error);
        "read_err": begin
          reg_read(int'(a), rdata, error);
          if (!error || rdata != 0) fail($sformatf("read %04h: %08h error %b, expected PSLVERR", a, rdata, error));
        end
        "ctrl": begin
          ctrl_image = int'(a);
          reg_write(TRN_REG_CTRL, ctrl_image, 4'hF, 1'b0);
        end
        "arm": arm(a, b);
        "arm_ignored": arm_ignored();
        "wait_read": wait_read(int'(a), int'(b), int'(c), d);
        "play": play(a, b);
        "wait_reports": wait_reports(int'(a), b);
        "wait_code": wait_code(int'(a), b);
        "commit_on_error": commit_on_error = (a != 0);
        "wait_play": wait_play(a);
        "drain": while (scoring || packet_box.num() > 0) @(posedge clk);
        "wait_cycles": repeat (a) @(posedge clk);
        "wait_state": wait_state(int'(a), b, seen_cycle);
        "wait_idle": begin
          wait_state(TRN_ST_IDLE, a, seen_cycle);
        end
        "abort": abort_attempt(int'(a));
        "abort_after": abort_in(last_arm_cycle + a, int'(b));
        "write_at": begin
          align_access(last_arm_cycle + a);
          apb(1'b1, int'(b), int'(c), 4'hF, rdata, error, seen_cycle);
          $display("WRITE_AT %03h = %08h in cycle %0d after the arm", b, c, seen_cycle - last_arm_cycle);
          if (seen_cycle != last_arm_cycle + a || error)
            fail($sformatf("write %03h in cycle %0d after the arm, error %b, expected cycle %0d", b,
                           seen_cycle - last_arm_cycle, error, a));
        end
        "read_at": begin
          align_access(last_arm_cycle + a + 1);
          apb(1'b0, int'(b), 0, 4'h0, rdata, error, seen_cycle);
          $display("READ_AT %03h launched %0d cycles after the arm: %08h", b, seen_cycle - 1 - last_arm_cycle, rdata);
          if (seen_cycle != last_arm_cycle + a + 1 || error || (rdata & int'(d)) != (int'(c) & int'(d)))
            fail($sformatf("read %03h launched %0d cycles after the arm: %08h error %b, expected %08h mask %08h", b,
                           seen_cycle - 1 - last_arm_cycle, rdata, error, c, d));
        end
        "sync_race": sync_race(int'(a));
        "irq": begin
          @(posedge clk);
          if (irq !== a[0]) fail($sformatf("irq %b, expected %0d", irq, a));
        end
        "check_window": check_window(a != 0, int'(b), int'(c));
        "counters": check_counters();
        "reset_read": reset_mid_read(int'(a), int'(b), int'(c));
        "reset_arm": reset_block(int'(a), 1'b0, 1'b1, 1'b1, b, c);
        "abort_reset": begin
          fork
            abort_in(last_arm_cycle + a, -1);
            begin
              while (cycle < last_arm_cycle + b - 2) @(posedge clk);
              $display("RESET_AT reset from %0d cycles after the arm", cycle + 2 - last_arm_cycle);
              reset_block(int'(c), 1'b0, 1'b0);
            end
          join
        end
        "reset_at": begin
          while (cycle < last_arm_cycle + a) @(posedge clk);
          $display("RESET_AT reset from %0d cycles after the arm", cycle + 2 - last_arm_cycle);
          reset_block(int'(b), 1'b0, 1'b0);
        end
        "check_cir": check_cir();
        "check_sts": check_sts();
        "check_pld_status": check_pld_status();
        "check_fp_drift": check_fp_drift(int'(a));
        "check_nco": check_nco(int'(a));
        "inject": inject(int'(a), int'(b), c);
        "inject_at": inject_at(a, int'(b), c);
        "force_at": force_at(a, int'(b), int'(c), int'(d));
        "force_now": force_in(cycle + 3, int'(a), int'(b), int'(c));
        "abort_at": abort_in(last_arm_cycle + a, 16);
        "abort_force": abort_force(int'(a), int'(b), int'(c));
        "reset": reset_block(int'(a), 1'b0, 1'b0);
        "reset_access": reset_block(int'(a), 1'b1, b != 0);
        "sync": begin
          sync_cycle = cycle + a;
          sync_value = 40'(b);
        end
        "reset_value": reset_values[int'(a)] = int'(b);
        "tready": tready_percent = int'(a);
        "unscored": begin
          unscored = int'(a);
          unscored_keep_cir = (b != 0);
        end
        "pstrb_random": pstrb_random = (a != 0);
        "idle_noise": idle_noise = real'(a) / 1000.0;
        "settle": settle = int'(a);
        "note": $display("NOTE %s", line.substr(5, line.len() - 2));
        "end": begin
          while (scoring || packet_box.num() > 0) @(posedge clk);
          break;
        end
        default: fail($sformatf("unknown command %s", command));
      endcase
    end
    finish_test();
  end

endmodule

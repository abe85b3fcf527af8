// Events forced at the sequencer inputs

  localparam int FORCE_PAC_ERROR = 1;
  localparam int FORCE_FPT_ERROR = 2;
  localparam int FORCE_ACQ_DETECT = 4;
  localparam int FORCE_FPT_DONE = 8;
  localparam int FORCE_STS_DONE = 16;
  localparam int FORCE_PAC_DONE = 32;

  logic [3:0] force_pac_code = '0;
  logic [3:0] force_fpt_code = '0;

  // Drive the chosen unit events into the sequencer in exactly one cycle.
  // The forces are applied at the falling edge before that cycle's rising
  // edge and released at the next falling edge, so the sequencer sees them
  // once and the units behind them are left alone.
  task automatic force_in(input longint target, input int mask, input int pac_code, input int fpt_code);
    if (target <= cycle + 1) begin
      fail($sformatf("forced events for cycle %0d requested in cycle %0d", target, cycle));
      return;
    end
    do @(posedge clk); while (cycle < target - 1);
    @(negedge clk);
    force_pac_code = 4'(pac_code);
    force_fpt_code = 4'(fpt_code);
    if ((mask & FORCE_PAC_ERROR) != 0) begin
      force u_dut.u_seq.pac_error = 1'b1;
      force u_dut.u_seq.pac_error_code = force_pac_code;
    end
    if ((mask & FORCE_FPT_ERROR) != 0) begin
      force u_dut.u_seq.fpt_error = 1'b1;
      force u_dut.u_seq.fpt_error_code = force_fpt_code;
    end
    if ((mask & FORCE_ACQ_DETECT) != 0) force u_dut.u_seq.acq_detect = 1'b1;
    if ((mask & FORCE_FPT_DONE) != 0) force u_dut.u_seq.fpt_done = 1'b1;
    if ((mask & FORCE_STS_DONE) != 0) force u_dut.u_seq.sts_done = 1'b1;
    if ((mask & FORCE_PAC_DONE) != 0) force u_dut.u_seq.pac_done = 1'b1;
    @(posedge clk);
    if (cycle != target) fail($sformatf("forced events landed in cycle %0d, not %0d", cycle, target));
    $display("FORCE cycle %0d mask %0d pac code %0d fpt code %0d", cycle, mask, pac_code, fpt_code);
    @(negedge clk);
    release u_dut.u_seq.pac_error;
    release u_dut.u_seq.pac_error_code;
    release u_dut.u_seq.fpt_error;
    release u_dut.u_seq.fpt_error_code;
    release u_dut.u_seq.acq_detect;
    release u_dut.u_seq.fpt_done;
    release u_dut.u_seq.sts_done;
    release u_dut.u_seq.pac_done;
  endtask

  // Force events in the cycle offset after the last arm write, without blocking the script
  task automatic force_at(input longint offset, input int mask, input int pac_code, input int fpt_code);
    longint target = last_arm_cycle + offset;
    fork
      force_in(target, mask, pac_code, fpt_code);
    join_none
  endtask

  // Abort in a cycle where forced events meet it
  task automatic abort_force(input int mask, input int pac_code, input int fpt_code);
    longint target;
    @(posedge clk);
    target = cycle + 3;
    fork
      force_in(target, mask, pac_code, fpt_code);
    join_none
    abort_in(target, 16);
  endtask

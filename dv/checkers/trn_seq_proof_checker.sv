// Sequencer checker for the proved properties

module trn_seq_proof_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [13:0] paddr,
    input logic pready,
    input logic seq_start,
    input logic seq_stop,
    input logic running,
    input logic push,
    input logic push_last,
    input logic writer_done,
    input logic writer_busy,
    input logic writer_wait,
    input logic arm_go,
    input logic rearm_pending,
    input logic apb_waiting,
    input logic apb_data_valid,
    input logic [4:0] apb_wait_count,
    input logic apb_launch,
    input logic pre_window,
    input logic sts_window,
    input logic win_allowed,
    input logic seq_win_req,
    input logic seq_sts_win_req,
    input logic seq_cir_hold,
    input logic pac_done,
    input logic [3:0] fsm_state,
    input logic [23:0] cfg_acq_timeout,
    input logic acq_testing,
    input logic acq_srch_restart,
    input logic req_timeout
);

  localparam int WindowWaits = 7;
  localparam int RearmLimit = 64;
  localparam int RearmTight = 25;
  localparam int WaitLimit = 16;
  localparam logic [13:0] StsBase = 14'h1000;
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StSearch = 4'd1;
  localparam logic [3:0] StReport = 4'd6;

  // Follow each APB transfer from its launch
  logic xfer_open;
  logic xfer_window;
  int unsigned xfer_waits;
  logic launch;
  logic launch_window;

  assign launch = psel && !xfer_open;
  assign launch_window = launch && !pwrite && (paddr[13] || paddr[13:11] == StsBase[13:11]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_open   <= 1'b0;
      xfer_window <= 1'b0;
      xfer_waits  <= 0;
    end else if (launch) begin
      xfer_open   <= 1'b1;
      xfer_window <= launch_window;
      xfer_waits  <= 0;
    end else if (xfer_open && pready) begin
      xfer_open <= 1'b0;
    end else if (xfer_open) begin
      xfer_waits <= xfer_waits + 1;
    end
  end

  // Register transfers have no wait state, window reads at most the unit latency
  a_proof_apb_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch == apb_launch);
  a_proof_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_open && !xfer_window |-> pready);
  a_proof_apb_window_waits :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_open |-> xfer_waits <= WindowWaits);

  // The window time-out and a second launch stay unused
  a_proof_no_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_waiting && !apb_data_valid && apb_wait_count == 5'(WaitLimit)));
  a_proof_no_pre_relaunch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_launch && !pwrite && pre_window && win_allowed && seq_win_req));
  a_proof_no_sts_relaunch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_launch && !pwrite && sts_window && win_allowed && seq_sts_win_req));

  // Balance attempts against reports
  logic attempt_open;
  logic report_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_open <= 1'b0;
      report_due   <= 1'b0;
    end else begin
      if (seq_start) begin
        attempt_open <= 1'b1;
      end else if (seq_stop) begin
        attempt_open <= 1'b0;
      end
      if (seq_stop) begin
        report_due <= 1'b1;
      end else if (writer_done) begin
        report_due <= 1'b0;
      end
    end
  end

  a_proof_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> !attempt_open && !report_due);
  a_proof_stop_open :
  assert property (@(posedge clk) disable iff (!rst_n) seq_stop |-> attempt_open && !report_due && !seq_start);
  a_proof_push_due :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> report_due);
  a_proof_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) writer_done == (push && push_last));
  a_proof_running_open :
  assert property (@(posedge clk) disable iff (!rst_n) running == ((attempt_open && !seq_stop) || seq_start));

  // Time the re-arm from the later of the outcome and the room for its report
  int unsigned rearm_age;
  int unsigned done_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_age <= 0;
      done_age  <= 0;
    end else begin
      rearm_age <= (rearm_pending && !arm_go && !writer_wait) ? rearm_age + 1 : 0;
      done_age  <= (rearm_pending && !arm_go && !writer_busy) ? done_age + 1 : 0;
    end
  end

  a_proof_rearm_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_age <= RearmLimit);
  a_proof_rearm_tight :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_age <= RearmTight);
  a_proof_rearm_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_age <= WindowWaits + 1);

  // Windows and the held CIR keep to their owners
  logic done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
    end else if (running && pac_done) begin
      done_seen <= 1'b1;
    end else if (seq_start) begin
      done_seen <= 1'b0;
    end
  end

  a_proof_own_pre_window :
  assert property (@(posedge clk) disable iff (!rst_n) seq_win_req && !$past(
      seq_win_req
  ) |-> $past(
      !running || seq_cir_hold
  ));
  a_proof_own_sts_window :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sts_win_req && !$past(
      seq_sts_win_req
  ) |-> $past(
      !running || seq_cir_hold
  ));
  a_proof_own_hold_rise :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cir_hold && !$past(
      seq_cir_hold
  ) |-> seq_stop && done_seen);
  a_proof_own_hold_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cir_hold |-> fsm_state inside {StIdle, StSearch, StReport});

  // The acquisition timeout is requested from the cycle it falls due, in search, with no
  // candidate under test or with a new candidate
  logic [31:0] attempt_cycles;
  logic [31:0] cycles_now;

  assign cycles_now = seq_start ? 32'd0 : attempt_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_cycles <= '0;
    end else if (seq_start) begin
      attempt_cycles <= 32'd1;
    end else if (attempt_cycles != '1) begin
      attempt_cycles <= attempt_cycles + 32'd1;
    end
  end

  a_proof_acq_timeout_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_timeout == (cfg_acq_timeout != '0 &&
      cycles_now >= {cfg_acq_timeout, 8'd0} && fsm_state == StSearch &&
      (!acq_testing || acq_srch_restart)));

endmodule

bind trn_seq trn_seq_proof_checker u_trn_seq_proof_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pready(pready),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .running(running),
    .push(push),
    .push_last(push_last),
    .writer_done(writer_done),
    .writer_busy(writer_busy),
    .writer_wait(writer_wait),
    .arm_go(arm_go),
    .rearm_pending(u_fsm.fsm_rearm_pending && ctrl_auto_rearm),
    .apb_waiting(u_apb.apb_waiting),
    .apb_data_valid(u_apb.data_valid),
    .apb_wait_count(u_apb.apb_wait_count),
    .apb_launch(u_apb.launch),
    .pre_window(u_apb.in_pre_window),
    .sts_window(u_apb.in_sts_window),
    .win_allowed(win_allowed),
    .seq_win_req(seq_win_req),
    .seq_sts_win_req(seq_sts_win_req),
    .seq_cir_hold(seq_cir_hold),
    .pac_done(pac_done),
    .fsm_state(u_fsm.fsm_state),
    .cfg_acq_timeout(cfg_acq_timeout),
    .acq_testing(acq_testing),
    .acq_srch_restart(acq_srch_restart),
    .req_timeout(u_fsm.req_timeout)
);

// Sequencer checker

module trn_seq_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [31:0] m_axis_tdata,
    input logic [3:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic irq,
    input logic [5:0] irq_bits,
    input logic seq_start,
    input logic seq_stop,
    input logic seq_win_req,
    input logic [9:0] seq_win_tap,
    input logic pac_win_valid,
    input logic [31:0] seq_arm_index,
    input logic [31:0] fe_pin_index,
    input logic first_now,
    input logic cmd_abort,
    input logic running,
    input logic outcome,
    input logic [3:0] fsm_state,
    input logic writer_busy,
    input logic writer_done,
    input logic push,
    input logic [31:0] push_data,
    input logic [3:0] push_keep,
    input logic push_last,
    input logic [7:0] fifo_words,
  input logic report_start,
  input logic writer_wait,
  input logic [7:0] writer_size,
  input logic [7:0] writer_start_size,
  input logic [4:0] seq_pld_rd_addr,
  input logic cfg_frame_pld_en,
  input logic [3:0] outcome_code,
  input logic [7:0] length_now,
  input logic [6:0] report_octets,
  input logic [3:0] report_code,
  input logic pwrite,
  input logic [13:0] paddr,
  input logic [31:0] pwdata,
  input logic rearm_pending,
  input logic win_busy,
    input logic [6:0] cfg_frame_l,
    input logic [23:0] cfg_acq_timeout,
    input logic [253:0] cfg_code,
    input logic acq_testing,
    input logic acq_srch_restart
);

  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StSearch = 4'd1;
  localparam logic [3:0] CodeAcqTimeout = 4'd1;
  localparam logic [3:0] CodeRam = 4'd4;
  localparam logic [3:0] CodeCirHeld = 4'd9;
  localparam logic [3:0] CodeAborted = 4'd10;
  localparam logic [3:0] StReport = 4'd6;
  localparam logic [3:0] StPayload = 4'd5;
  localparam logic [3:0] CodeOk = 4'd0;
  localparam int PacketMax = 48;
  localparam int FifoDepth = 96;
  localparam int WindowWait = 16;
  localparam int AbortLimit = 16;
  localparam int StopGap = 8;

  int unsigned window_wait;
  int unsigned abort_age;
  int unsigned stop_age;
  int attempts_open;
  int fifo_model;
  logic [36:0] fifo_queue[$];
  logic [36:0] fifo_head;
  int fifo_queued;
  int unsigned rearm_age;
  logic rearm_exempt;
  localparam int RearmLimit = 64;
  logic attempt_active;

  // Count wait states of a transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_wait <= 0;
    end else if (psel && penable && !pready) begin
      window_wait <= window_wait + 1;
    end else begin
      window_wait <= 0;
    end
  end

  // Track the time since an abort and since the last stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age <= 0;
      stop_age <= StopGap;
    end else begin
      if (cmd_abort && running) begin
        abort_age <= 1;
      end else if (abort_age != 0 && fsm_state != StIdle) begin
        abort_age <= abort_age + 1;
      end else begin
        abort_age <= 0;
      end
      if (seq_stop) begin
        stop_age <= 1;
      end else if (stop_age < StopGap) begin
        stop_age <= stop_age + 1;
      end
    end
  end

  // Balance starts against reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempts_open <= 0;
      attempt_active <= 1'b0;
    end else begin
      attempts_open <= attempts_open + int'(seq_start) - int'(writer_done);
      if (seq_start) begin
        attempt_active <= 1'b1;
      end else if (seq_stop) begin
        attempt_active <= 1'b0;
      end
    end
  end

  // Count FIFO words from pushes and stream handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_model <= 0;
    end else begin
      fifo_model <= fifo_model + int'(push) - int'(m_axis_tvalid && m_axis_tready);
    end
  end

  // Queue the words written and drop each one accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_queue.delete();
    end else begin
      if (m_axis_tvalid && m_axis_tready && fifo_queue.size() != 0) begin
        void'(fifo_queue.pop_front());
      end
      if (push) begin
        fifo_queue.push_back({push_last, push_keep, push_data});
      end
    end
  end

  always_comb begin
    fifo_queued = fifo_queue.size();
    fifo_head = (fifo_queued != 0) ? fifo_queue[0] : '0;
  end

  // Time the re-arm after an error, unless the writer or a window read held it back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_age <= 0;
      rearm_exempt <= 1'b0;
    end else if (seq_start || (rearm_age != 0 && !rearm_pending && fsm_state != StReport)) begin
      rearm_age <= 0;
      rearm_exempt <= 1'b0;
    end else if (outcome) begin
      rearm_age <= 1;
      rearm_exempt <= 1'b0;
    end else if (rearm_age != 0) begin
      rearm_age <= rearm_age + 1;
      if (writer_wait || win_busy) begin
        rearm_exempt <= 1'b1;
      end
    end
  end

  // Reset keeps the ports quiet, from the first edge on, because flops that start in reset take it at that edge
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) clocked && !rst_n |-> !pready && !m_axis_tvalid && !irq && !seq_start);

  // APB
  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_apb_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> prdata == 32'd0);
  a_apb_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  a_apb_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));
  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_wait <= WindowWait);

  // AXI4-Stream holds a word until it is taken
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));
  a_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 4'hF);
  a_axis_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> m_axis_tkeep inside {4'h1, 4'h3, 4'h7, 4'hF});

  // FIFO never overflows
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_words <= FifoDepth);
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_words) == fifo_model);
  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_words < FifoDepth);
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready |-> fifo_queued != 0 && {m_axis_tlast, m_axis_tkeep, m_axis_tdata} == fifo_head);

  // Room is checked for the packet that is due, and the writer waits only without it
  a_room_at_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_start && !writer_busy && (int'(fifo_words) + int'(writer_start_size) <= FifoDepth) |=> !writer_wait);
  a_wait_ends_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_wait && (int'(fifo_words) + int'(writer_size) <= FifoDepth) |=> push);
  a_packet_size :
  assert property (@(posedge clk) disable iff (!rst_n) writer_size <= PacketMax);

  // Payload state and octets
  a_payload_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_state == StPayload |-> cfg_frame_pld_en);
  a_ok_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome && outcome_code == CodeOk && cfg_frame_pld_en |->
      length_now <= 8'd127);
  a_octets_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_start && report_octets != 7'd0 |-> report_code == CodeOk && cfg_frame_pld_en);
  a_pld_addr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !writer_busy |-> seq_pld_rd_addr == 5'd0);

  // Interrupt follows its enabled bits
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (|irq_bits));

  // Attempt control
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |=> !seq_start);
  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_stop |=> !seq_stop);
  a_start_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> $past(
      fsm_state == StIdle && !writer_busy && !seq_win_req
  ));
  a_start_after_stop_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> stop_age >= StopGap);
  a_stop_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_stop |-> $past(outcome));
  a_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n) outcome |=> fsm_state == StReport);
  a_report_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_state == StReport |=> fsm_state == StIdle);
  a_one_report_open :
  assert property (@(posedge clk) disable iff (!rst_n) attempts_open >= 0 && attempts_open <= 1);
  a_report_handoff_free :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_state == StReport |-> !writer_busy);

  // Configuration holds through the attempt
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_active && !seq_start |-> $stable(
      cfg_frame_l
  ) && $stable(
      cfg_acq_timeout
  ) && $stable(
      cfg_code
  ) && $stable(
      seq_arm_index
  ));

  // The first-sample cycle sees the armed index on the pins
  a_arm_index :
  assert property (@(posedge clk) disable iff (!rst_n) first_now |-> fe_pin_index == seq_arm_index);

  // Every error re-arms in time when nothing holds it back
  a_rearm_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_exempt || rearm_age <= RearmLimit);

  // Abort reaches idle in time
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_age <= AbortLimit);

  // Count the cycles of the attempt, zero in the seq_start cycle
  logic [31:0] attempt_cycles;
  logic [31:0] cycles_now;
  logic timeout_due;
  logic timeout_expected;

  assign cycles_now = seq_start ? 32'd0 : attempt_cycles;
  assign timeout_due = cfg_acq_timeout != 24'd0 && cycles_now >= {cfg_acq_timeout, 8'd0};
  assign timeout_expected = timeout_due && fsm_state == StSearch &&
      (!acq_testing || acq_srch_restart);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_cycles <= '0;
    end else if (seq_start) begin
      attempt_cycles <= 32'd1;
    end else if (attempt_cycles != '1) begin
      attempt_cycles <= attempt_cycles + 32'd1;
    end
  end

  // The acquisition timeout waits for a candidate under test, and only an abort, a RAM error
  // or a detection under a held CIR comes before it
  a_acq_timeout_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_expected |-> outcome && outcome_code inside {CodeAborted, CodeRam, CodeCirHeld,
                                                           CodeAcqTimeout});
  a_acq_timeout_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome && outcome_code == CodeAcqTimeout |-> timeout_expected);

  // Window request holds until served
  a_win_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_win_req && !pac_win_valid |=> seq_win_req && $stable(
      seq_win_tap
  ));

endmodule

bind trn_seq trn_seq_checker u_trn_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .irq(irq),
    .irq_bits(u_regs.reg_irq_status[5:0] & u_regs.reg_irq_enable[5:0]),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .seq_win_req(seq_win_req),
    .seq_win_tap(seq_win_tap),
    .pac_win_valid(pac_win_valid),
    .seq_arm_index(seq_arm_index),
    .fe_pin_index(fe_pin_index),
    .first_now(u_fsm.first_now),
    .cmd_abort(cmd_abort),
    .running(running),
    .outcome(u_fsm.outcome),
    .fsm_state(u_fsm.fsm_state),
    .writer_busy(writer_busy),
    .writer_done(writer_done),
    .push(push),
    .push_data(push_data),
    .push_keep(push_keep),
    .push_last(push_last),
    .fifo_words(fifo_words),
    .report_start(u_fsm.report_start),
    .writer_wait(u_writer.writer_wait),
    .writer_size(u_writer.wr_size),
    .writer_start_size(u_writer.start_size),
    .seq_pld_rd_addr(seq_pld_rd_addr),
    .cfg_frame_pld_en(cfg_frame_pld_en),
    .outcome_code(u_fsm.outcome_code),
    .length_now(u_fsm.length_now),
    .report_octets(u_fsm.report_octets),
    .report_code(u_fsm.report_code),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .rearm_pending(u_fsm.fsm_rearm_pending),
    .win_busy(win_busy),
    .cfg_frame_l(cfg_frame_l),
    .cfg_acq_timeout(cfg_acq_timeout),
    .cfg_code(cfg_code),
    .acq_testing(acq_testing),
    .acq_srch_restart(acq_srch_restart)
);

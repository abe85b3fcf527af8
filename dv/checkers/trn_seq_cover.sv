// Sequencer cover points

module trn_seq_cover (
    input logic clk,
    input logic rst_n,
    input logic [3:0] fsm_state,
    input logic seq_cir_hold,
    input logic outcome,
    input logic [3:0] outcome_code,
    input logic cmd_abort,
    input logic running,
    input logic fe_gain_step,
    input logic [15:0] pac_symbols,
    input logic acq_detect,
    input logic pac_error,
    input logic fpt_error,
    input logic pld_error,
    input logic writer_wait,
    input logic [7:0] fifo_words,
    input logic seq_start,
    input logic [23:0] cfg_acq_timeout,
    input logic acq_testing,
    input logic acq_srch_restart,
    input logic cfg_sts_fresh,
    input logic pac_sfd,
    input logic sts_key_used
);

  `include "trn_defs.vh"

  localparam int FifoDepth = 96;

  // Name the states, with HOLD as the host sees it
  logic [3:0] shown_state;
  assign shown_state = (fsm_state == TRN_ST_IDLE && seq_cir_hold) ? TRN_ST_HOLD : fsm_state;

  // Keep the state and the reset of the last edge in flops of their own, so
  // that the first edge in reset still sees the state of the cycle before it
  bit was_out_of_reset = 1'b0;
  logic [3:0] last_state = '0;
  always @(posedge clk) begin
    was_out_of_reset <= rst_n;
    last_state <= shown_state;
  end

  // Count the outcome requests of one cycle
  int requests;
  assign requests = int'(cmd_abort && running) + int'(pac_error) + int'(fpt_error) + int'(pld_error) +
      int'(acq_detect && seq_cir_hold && fsm_state == TRN_ST_SEARCH);

  // Note a timeout that fell due while a candidate was under test
  int unsigned attempt_cycles;
  logic timeout_deferred;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_cycles   <= 0;
      timeout_deferred <= 1'b0;
    end else if (seq_start) begin
      attempt_cycles   <= 1;
      timeout_deferred <= 1'b0;
    end else begin
      if (attempt_cycles != '1) attempt_cycles <= attempt_cycles + 1;
      if (fsm_state == TRN_ST_SEARCH && cfg_acq_timeout != 24'd0 &&
          attempt_cycles >= {cfg_acq_timeout, 8'd0} && acq_testing && !acq_srch_restart) begin
        timeout_deferred <= 1'b1;
      end
    end
  end

  // Note whether the fresh key of the attempt was spent
  logic key_fresh;
  logic key_spent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_fresh <= 1'b0;
      key_spent <= 1'b0;
    end else if (seq_start) begin
      key_fresh <= cfg_sts_fresh;
      key_spent <= 1'b0;
    end else if (sts_key_used || pac_sfd) begin
      key_spent <= 1'b1;
    end
  end

  // Outcome codes
  c_outcome_ok :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_OK);
  c_outcome_acq_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_ACQ_TIMEOUT);
  c_outcome_sfd_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_SFD_TIMEOUT);
  c_outcome_false_sfd :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_FALSE_SFD);
  c_outcome_ram :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_RAM);
  c_outcome_sts_quality :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_STS_QUALITY);
  c_outcome_path_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_PATH_MISMATCH);
  c_outcome_length :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_LENGTH);
  c_outcome_crc :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_CRC);
  c_outcome_cir_held :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_CIR_HELD);
  c_outcome_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_ABORTED);
  c_outcome_pre_quality :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && outcome_code == TRN_ERR_PRE_QUALITY);

  // Requests that meet in the outcome cycle
  c_outcome_two_units :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome && int'(pac_error) + int'(fpt_error) + int'(pld_error) >= 2);
  c_outcome_abort_meets_unit :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && cmd_abort && running && requests >= 2);

  // Abort in every state
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_IDLE);
  c_abort_search :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_SEARCH);
  c_abort_cfo :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_CFO);
  c_abort_accum :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_ACCUM);
  c_abort_sts :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_STS);
  c_abort_payload :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_PAYLOAD);
  c_abort_report :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_REPORT);
  c_abort_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_abort && shown_state == TRN_ST_HOLD);

  // Reset in every state, power-up aside
  c_reset_idle :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_IDLE);
  c_reset_search :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_SEARCH);
  c_reset_cfo :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_CFO);
  c_reset_accum :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_ACCUM);
  c_reset_sts :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_STS);
  c_reset_payload :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_PAYLOAD);
  c_reset_report :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_REPORT);
  c_reset_hold :
  cover property (@(posedge clk) !rst_n && was_out_of_reset && last_state == TRN_ST_HOLD);

  // Gain steps in the states of accumulation
  c_gain_step_search :
  cover property (@(posedge clk) disable iff (!rst_n) fe_gain_step && fsm_state == TRN_ST_SEARCH);
  c_gain_step_cfo :
  cover property (@(posedge clk) disable iff (!rst_n) fe_gain_step && fsm_state == TRN_ST_CFO);
  c_gain_step_accum_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      fe_gain_step && fsm_state == TRN_ST_ACCUM && pac_symbols == 16'd0);
  c_gain_step_accum_committed :
  cover property (@(posedge clk) disable iff (!rst_n)
      fe_gain_step && fsm_state == TRN_ST_ACCUM && pac_symbols != 16'd0);

  // A timeout deferred by a candidate under test and ended when the test failed
  c_acq_timeout_deferred :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome && outcome_code == TRN_ERR_ACQ_TIMEOUT && timeout_deferred && !acq_srch_restart);

  // A fresh key left unspent by an attempt that reached coherent start but no SFD
  c_sts_key_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome && fsm_state == TRN_ST_ACCUM && key_fresh && !key_spent && !pac_sfd);

  // Output FIFO and CIR hold
  c_fifo_full_report_due :
  cover property (@(posedge clk) disable iff (!rst_n) writer_wait && int'(fifo_words) == FifoDepth);
  c_hold_detect :
  cover property (@(posedge clk) disable iff (!rst_n)
      acq_detect && seq_cir_hold && fsm_state == TRN_ST_SEARCH);

endmodule

bind trn_seq trn_seq_cover u_trn_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fsm_state(u_fsm.fsm_state),
    .seq_cir_hold(seq_cir_hold),
    .outcome(u_fsm.outcome),
    .outcome_code(u_fsm.outcome_code),
    .cmd_abort(cmd_abort),
    .running(running),
    .fe_gain_step(fe_gain_step),
    .pac_symbols(pac_symbols),
    .acq_detect(acq_detect),
    .pac_error(pac_error),
    .fpt_error(fpt_error),
    .pld_error(pld_error),
    .writer_wait(u_writer.writer_wait),
    .fifo_words(fifo_words),
    .seq_start(seq_start),
    .cfg_acq_timeout(cfg_acq_timeout),
    .acq_testing(acq_testing),
    .acq_srch_restart(acq_srch_restart),
    .cfg_sts_fresh(cfg_sts_fresh),
    .pac_sfd(pac_sfd),
    .sts_key_used(sts_key_used)
);

// Frame state machine

module trn_seq_fsm (
    clk,
    rst_n,
    cmd_arm,
    cmd_abort,
    cmd_release,
    ctrl_auto_rearm,
    ctrl_cir_hold,
    writer_busy,
    writer_done,
    win_busy,
    cfg_acq_timeout,
    tb_time,
    tb_sync,
    fe_pin_index,
    fe_gain_step,
    acq_detect,
    acq_cfo_done,
    acq_cfo_freq,
    acq_testing,
    acq_srch_restart,
    pac_sfd,
    pac_done,
    pac_error,
    pac_error_code,
    pac_peak_tap,
    pac_symbols,
    pac_saturated,
    pac_slips,
    pac_corrected,
    fpt_done,
    fpt_error,
    fpt_error_code,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    sts_done,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp,
    fpt_mid_phase,
    cfg_frame_pld_en,
    pld_length_valid,
    pld_length,
    pld_done,
    pld_error,
    pld_error_code,
    seq_start,
    seq_arm_index,
    seq_stop,
    seq_cir_hold,
    arm_go,
    state_view,
    busy,
    running,
    cir_held,
    report_start,
    report_code,
    report_octets,
    word_index,
    word_data
);

  `include "trn_defs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cmd_arm;
  input wire cmd_abort;
  input wire cmd_release;
  input wire ctrl_auto_rearm;
  input wire ctrl_cir_hold;
  input wire writer_busy;
  input wire writer_done;
  input wire win_busy;
  input wire [TRN_SEQ_TIMEOUT_W-1:0] cfg_acq_timeout;
  input wire [TRN_TIME_W-1:0] tb_time;
  input wire tb_sync;
  input wire [TRN_INDEX_W-1:0] fe_pin_index;
  input wire fe_gain_step;
  input wire acq_detect;
  input wire acq_cfo_done;
  input wire [TRN_FREQ_W-1:0] acq_cfo_freq;
  input wire acq_testing;
  input wire acq_srch_restart;
  input wire pac_sfd;
  input wire pac_done;
  input wire pac_error;
  input wire [TRN_CODE_W-1:0] pac_error_code;
  input wire [TRN_POS_W-1:0] pac_peak_tap;
  input wire [15:0] pac_symbols;
  input wire pac_saturated;
  input wire [7:0] pac_slips;
  input wire pac_corrected;
  input wire fpt_done;
  input wire fpt_error;
  input wire [TRN_CODE_W-1:0] fpt_error_code;
  input wire [TRN_TIME_W-1:0] fpt_ts;
  input wire [15:0] fpt_fp;
  input wire [15:0] fpt_pnr;
  input wire [TRN_CIR_W-1:0] fpt_tap_i;
  input wire [TRN_CIR_W-1:0] fpt_tap_q;
  input wire [15:0] fpt_amp;
  input wire sts_done;
  input wire [TRN_TIME_W-1:0] fpt_sts_ts;
  input wire [15:0] fpt_sts_fp;
  input wire [15:0] fpt_sts_pnr;
  input wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  input wire [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  input wire [15:0] fpt_sts_amp;
  input wire [15:0] fpt_mid_phase;
  input wire cfg_frame_pld_en;
  input wire pld_length_valid;
  input wire [TRN_PLD_LEN_W-1:0] pld_length;
  input wire pld_done;
  input wire pld_error;
  input wire [TRN_CODE_W-1:0] pld_error_code;
  output reg seq_start;
  output reg [TRN_INDEX_W-1:0] seq_arm_index;
  output reg seq_stop;
  output wire seq_cir_hold;
  output wire arm_go;
  output wire [TRN_STATE_W-1:0] state_view;
  output wire busy;
  output wire running;
  output wire cir_held;
  output wire report_start;
  output wire [TRN_CODE_W-1:0] report_code;
  output wire [TRN_PLD_LEN_W-2:0] report_octets;
  input wire [TRN_SEQ_WORD_IDX_W-1:0] word_index;
  output reg [31:0] word_data;

  localparam [TRN_INDEX_W-1:0] ArmLead = 3 * TRN_ARM_LAT;
  localparam integer TapPad = 32 - TRN_CIR_W;
  localparam integer StsPad = 32 - TRN_STS_ACC_W;

  reg [TRN_STATE_W-1:0] fsm_state;
  reg [TRN_CODE_W-1:0] fsm_code;
  reg [TRN_STATE_W-1:0] fsm_end_state;
  reg fsm_rearm_pending;
  reg fsm_cir_held;
  reg [TRN_SEQ_CYCLE_W-1:0] fsm_cycles;
  reg fsm_timeout_due;
  reg fsm_first_pending;
  reg [TRN_SEQ_FIRST_W-1:0] fsm_first_count;
  reg fsm_first_reached;
  reg fsm_sync_seen;
  reg [TRN_SEQ_ATTEMPT_W-1:0] fsm_attempt;
  reg [TRN_PLD_LEN_W-2:0] fsm_octets;

  // Report fields of the attempt
  reg [TRN_TIME_W-1:0] rep_arm_time;
  reg [TRN_SEQ_EVENT_W-1:0] rep_gain_steps;
  reg [TRN_SEQ_EVENT_W-1:0] rep_corrected;
  reg rep_saturated;
  reg [7:0] rep_slips;
  reg rep_ts_valid;
  reg rep_done_seen;
  reg [TRN_FREQ_W-1:0] rep_nco_freq;
  reg [TRN_POS_W-1:0] rep_peak_tap;
  reg [15:0] rep_symbols;
  reg [TRN_TIME_W-1:0] rep_ts;
  reg [TRN_TIME_W-1:0] rep_sts_ts;
  reg [15:0] rep_sts_fp;
  reg [15:0] rep_sts_pnr;
  reg [TRN_STS_ACC_W-1:0] rep_sts_tap_i;
  reg [TRN_STS_ACC_W-1:0] rep_sts_tap_q;
  reg [15:0] rep_sts_amp;
  reg [15:0] rep_mid_phase;
  reg [15:0] rep_fp;
  reg [15:0] rep_pnr;
  reg [TRN_CIR_W-1:0] rep_tap_i;
  reg [TRN_CIR_W-1:0] rep_tap_q;
  reg [15:0] rep_amp;
  reg [TRN_PLD_LEN_W-1:0] fsm_length;
  reg [TRN_PLD_LEN_W-1:0] rep_pld_length;

  wire fsm_idle;
  wire in_search;
  wire req_abort;
  wire req_ram;
  wire req_held;
  wire req_timeout;
  wire req_sfd_timeout;
  wire req_false_sfd;
  wire req_sts_quality;
  wire req_path;
  wire req_length;
  wire req_crc;
  wire keep_results;
  wire keep_length;
  wire req_pre_quality;
  wire req_ok;
  wire fpt_in;
  wire sts_in;
  wire pld_in;
  wire after_sfd;
  wire in_payload;
  reg fsm_fpt_seen;
  reg fsm_sts_seen;
  reg fsm_pld_seen;
  wire outcome;
  reg [TRN_CODE_W-1:0] outcome_code;
  wire timeout_hit;
  wire timeout_due;
  wire first_now;
  wire sync_now;
  wire rearm_go;
  wire host_go;
  wire [TRN_PLD_LEN_W-1:0] length_now;

  assign fsm_idle = (fsm_state == TRN_ST_IDLE);
  assign running = (fsm_state == TRN_ST_SEARCH) || (fsm_state == TRN_ST_CFO) ||
      (fsm_state == TRN_ST_ACCUM) || (fsm_state == TRN_ST_STS) || (fsm_state == TRN_ST_PAYLOAD);
  assign in_search = (fsm_state == TRN_ST_SEARCH);
  assign in_payload = (fsm_state == TRN_ST_PAYLOAD);
  assign after_sfd = (fsm_state == TRN_ST_STS) || in_payload;

  // Acquisition timeout
  assign timeout_hit = (cfg_acq_timeout != {TRN_SEQ_TIMEOUT_W{1'b0}}) &&
      (fsm_cycles == {cfg_acq_timeout, {TRN_SEQ_TIMEOUT_SHIFT{1'b0}}});
  assign timeout_due = timeout_hit || fsm_timeout_due;

  // Collect outcome requests
  assign req_abort = cmd_abort;
  assign req_ram = pac_error && (pac_error_code != TRN_ERR_SFD_TIMEOUT) &&
      (pac_error_code != TRN_ERR_FALSE_SFD);
  assign req_held = acq_detect && in_search && fsm_cir_held;
  // A candidate under test defers the timeout until it ends or a new candidate restarts the search
  assign req_timeout = timeout_due && in_search && (!acq_testing || acq_srch_restart);
  assign req_sfd_timeout = pac_error && (pac_error_code == TRN_ERR_SFD_TIMEOUT);
  assign req_false_sfd = pac_error && (pac_error_code == TRN_ERR_FALSE_SFD);
  assign req_sts_quality = fpt_error && (fpt_error_code == TRN_ERR_STS_QUALITY) && after_sfd;
  assign req_path = fpt_error && (fpt_error_code == TRN_ERR_PATH_MISMATCH) && after_sfd;
  assign req_length = pld_error && (pld_error_code == TRN_ERR_LENGTH);
  assign req_crc = pld_error && (pld_error_code != TRN_ERR_LENGTH);
  assign req_pre_quality = fpt_error && (fpt_error_code != TRN_ERR_STS_QUALITY) &&
      (fpt_error_code != TRN_ERR_PATH_MISMATCH);
  assign fpt_in = fpt_done || fsm_fpt_seen;
  assign sts_in = sts_done || fsm_sts_seen;
  assign pld_in = pld_done || fsm_pld_seen;

  // Without a payload the STS state ends the attempt, with one the payload state does
  assign req_ok = cfg_frame_pld_en ? (fpt_in && pld_in && in_payload) :
      (fpt_in && sts_in && (fsm_state == TRN_ST_STS));
  assign outcome = running && (req_abort || req_ram || req_held || req_timeout ||
      req_sfd_timeout || req_false_sfd || req_pre_quality || req_sts_quality || req_path ||
      req_length || req_crc || req_ok);

  // Pick the code by priority
  always @(*) begin
    if (req_abort) begin
      outcome_code = TRN_ERR_ABORTED;
    end else if (req_ram) begin
      outcome_code = TRN_ERR_RAM;
    end else if (req_held) begin
      outcome_code = TRN_ERR_CIR_HELD;
    end else if (req_timeout) begin
      outcome_code = TRN_ERR_ACQ_TIMEOUT;
    end else if (req_sfd_timeout) begin
      outcome_code = TRN_ERR_SFD_TIMEOUT;
    end else if (req_false_sfd) begin
      outcome_code = TRN_ERR_FALSE_SFD;
    end else if (req_pre_quality) begin
      outcome_code = TRN_ERR_PRE_QUALITY;
    end else if (req_sts_quality) begin
      outcome_code = TRN_ERR_STS_QUALITY;
    end else if (req_path) begin
      outcome_code = TRN_ERR_PATH_MISMATCH;
    end else if (req_length) begin
      outcome_code = TRN_ERR_LENGTH;
    end else if (req_crc) begin
      outcome_code = TRN_ERR_CRC;
    end else begin
      outcome_code = TRN_OK;
    end
  end

  // Arm from the host or a pending re-arm
  assign busy = !fsm_idle || writer_busy || win_busy;
  assign host_go = cmd_arm;
  assign rearm_go = fsm_rearm_pending && ctrl_auto_rearm;
  assign arm_go = !busy && !cmd_abort && (host_go || rearm_go);

  // Track the first-sample cycle
  assign first_now = running && fsm_first_pending && (fsm_first_count == {TRN_SEQ_FIRST_W{1'b0}});
  assign sync_now = running && tb_sync && (fsm_first_reached || first_now);

  // Wait for the first path, the STS window and the payload in any order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_fpt_seen <= 1'b0;
      fsm_sts_seen <= 1'b0;
      fsm_pld_seen <= 1'b0;
    end else if (arm_go || outcome) begin
      fsm_fpt_seen <= 1'b0;
      fsm_sts_seen <= 1'b0;
      fsm_pld_seen <= 1'b0;
    end else if (running) begin
      fsm_fpt_seen <= fpt_in;
      fsm_sts_seen <= sts_in;
      fsm_pld_seen <= pld_in && after_sfd;
    end
  end

  // Step the state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_state <= TRN_ST_IDLE;
      fsm_code <= TRN_OK;
      fsm_end_state <= TRN_ST_IDLE;
      fsm_octets <= {(TRN_PLD_LEN_W - 1) {1'b0}};
    end else if (arm_go) begin
      fsm_state <= TRN_ST_SEARCH;
      fsm_code <= TRN_OK;
      fsm_end_state <= TRN_ST_IDLE;
      fsm_octets <= {(TRN_PLD_LEN_W - 1) {1'b0}};
    end else if (outcome) begin
      fsm_state <= TRN_ST_REPORT;
      fsm_code <= outcome_code;
      fsm_end_state <= fsm_state;
      fsm_octets <= (cfg_frame_pld_en && (outcome_code == TRN_OK)) ?
          length_now[TRN_PLD_LEN_W-2:0] : {(TRN_PLD_LEN_W - 1) {1'b0}};
    end else begin
      case (fsm_state)
        TRN_ST_SEARCH: begin
          if (acq_detect) begin
            fsm_state <= TRN_ST_CFO;
          end
        end
        TRN_ST_CFO: begin
          if (acq_cfo_done) begin
            fsm_state <= TRN_ST_ACCUM;
          end
        end
        TRN_ST_ACCUM: begin
          if (pac_sfd) begin
            fsm_state <= TRN_ST_STS;
          end
        end
        TRN_ST_STS: begin
          if (sts_in && cfg_frame_pld_en) begin
            fsm_state <= TRN_ST_PAYLOAD;
          end
        end
        TRN_ST_REPORT: begin
          fsm_state <= TRN_ST_IDLE;
        end
        default: begin
          fsm_state <= fsm_state;
        end
      endcase
    end
  end

  // Drive attempt control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_start <= 1'b0;
      seq_stop <= 1'b0;
      seq_arm_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      seq_start <= arm_go;
      seq_stop  <= outcome;
      if (arm_go) begin
        seq_arm_index <= fe_pin_index + ArmLead;
      end
    end
  end

  // Keep re-arm and hold flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_rearm_pending <= 1'b0;
      fsm_cir_held <= 1'b0;
    end else begin
      if (outcome) begin
        fsm_rearm_pending <= ctrl_auto_rearm && (outcome_code != TRN_ERR_ABORTED) &&
            (outcome_code != TRN_OK);
      end else if (arm_go || cmd_abort || !ctrl_auto_rearm) begin
        fsm_rearm_pending <= 1'b0;
      end
      if (outcome && ctrl_cir_hold && (rep_done_seen || pac_done)) begin
        fsm_cir_held <= 1'b1;
      end else if (cmd_release) begin
        fsm_cir_held <= 1'b0;
      end
    end
  end

  // Hold the timeout from the cycle it falls due
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_timeout_due <= 1'b0;
    end else if (arm_go) begin
      fsm_timeout_due <= 1'b0;
    end else if (timeout_hit) begin
      fsm_timeout_due <= 1'b1;
    end
  end

  // Count cycles and find the first sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_cycles <= {TRN_SEQ_CYCLE_W{1'b0}};
      fsm_first_pending <= 1'b0;
      fsm_first_count <= {TRN_SEQ_FIRST_W{1'b0}};
      fsm_first_reached <= 1'b0;
      fsm_sync_seen <= 1'b0;
    end else if (arm_go) begin
      fsm_cycles <= {TRN_SEQ_CYCLE_W{1'b0}};
      fsm_first_pending <= 1'b1;
      fsm_first_count <= TRN_SEQ_FIRST_DELAY;
      fsm_first_reached <= 1'b0;
      fsm_sync_seen <= 1'b0;
    end else if (running) begin
      if (fsm_cycles != {TRN_SEQ_CYCLE_W{1'b1}}) begin
        fsm_cycles <= fsm_cycles + 1'b1;
      end
      if (first_now) begin
        fsm_first_pending <= 1'b0;
        fsm_first_reached <= 1'b1;
      end else if (fsm_first_pending) begin
        fsm_first_count <= fsm_first_count - 1'b1;
      end
      if (sync_now) begin
        fsm_sync_seen <= 1'b1;
      end
    end
  end

  // Count packets for the attempt number
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_attempt <= {TRN_SEQ_ATTEMPT_W{1'b0}};
    end else if (writer_done) begin
      fsm_attempt <= fsm_attempt + 1'b1;
    end
  end

  // Capture attempt-wide fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_arm_time <= {TRN_TIME_W{1'b0}};
      rep_gain_steps <= {TRN_SEQ_EVENT_W{1'b0}};
      rep_corrected <= {TRN_SEQ_EVENT_W{1'b0}};
      rep_saturated <= 1'b0;
      rep_slips <= 8'd0;
      rep_ts_valid <= 1'b0;
    end else if (arm_go) begin
      rep_arm_time <= {TRN_TIME_W{1'b0}};
      rep_gain_steps <= {TRN_SEQ_EVENT_W{1'b0}};
      rep_corrected <= {TRN_SEQ_EVENT_W{1'b0}};
      rep_saturated <= 1'b0;
      rep_slips <= 8'd0;
      rep_ts_valid <= 1'b0;
    end else if (running) begin
      if (first_now) begin
        rep_arm_time <= tb_time;
      end
      if (fe_gain_step && (rep_gain_steps != {TRN_SEQ_EVENT_W{1'b1}})) begin
        rep_gain_steps <= rep_gain_steps + 1'b1;
      end
      if (pac_corrected && (rep_corrected != {TRN_SEQ_EVENT_W{1'b1}})) begin
        rep_corrected <= rep_corrected + 1'b1;
      end
      if (outcome) begin
        rep_saturated <= pac_saturated;
        rep_slips <= pac_slips;
        rep_ts_valid <= (outcome_code == TRN_OK) && !fsm_sync_seen && !sync_now;
      end
    end
  end

  // Capture the loaded carrier estimate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_nco_freq <= {TRN_FREQ_W{1'b0}};
    end else if (arm_go) begin
      rep_nco_freq <= {TRN_FREQ_W{1'b0}};
    end else if (running && acq_cfo_done) begin
      rep_nco_freq <= acq_cfo_freq;
    end
  end

  // Capture the accumulator results at pac_done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_done_seen <= 1'b0;
      rep_peak_tap  <= {TRN_POS_W{1'b0}};
      rep_symbols   <= 16'd0;
    end else if (arm_go) begin
      rep_done_seen <= 1'b0;
      rep_peak_tap  <= {TRN_POS_W{1'b0}};
      rep_symbols   <= 16'd0;
    end else if (running && pac_done) begin
      rep_done_seen <= 1'b1;
      rep_peak_tap  <= pac_peak_tap;
      rep_symbols   <= pac_symbols;
    end
  end

  // Capture the payload length octet, reported with the outcomes that reach the payload
  assign length_now = pld_length_valid ? pld_length : fsm_length;
  assign keep_length = (outcome_code == TRN_OK) || (outcome_code == TRN_ERR_LENGTH) ||
      (outcome_code == TRN_ERR_CRC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_length <= {TRN_PLD_LEN_W{1'b0}};
      rep_pld_length <= {TRN_PLD_LEN_W{1'b0}};
    end else if (arm_go) begin
      fsm_length <= {TRN_PLD_LEN_W{1'b0}};
      rep_pld_length <= {TRN_PLD_LEN_W{1'b0}};
    end else if (running) begin
      if (pld_length_valid) begin
        fsm_length <= pld_length;
      end
      if (outcome && keep_length) begin
        rep_pld_length <= length_now;
      end
    end
  end

  // Capture the first-path results on success
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_ts <= {TRN_TIME_W{1'b0}};
      rep_fp <= 16'd0;
      rep_pnr <= 16'd0;
      rep_tap_i <= {TRN_CIR_W{1'b0}};
      rep_tap_q <= {TRN_CIR_W{1'b0}};
      rep_amp <= 16'd0;
    end else if (arm_go) begin
      rep_ts <= {TRN_TIME_W{1'b0}};
      rep_fp <= 16'd0;
      rep_pnr <= 16'd0;
      rep_tap_i <= {TRN_CIR_W{1'b0}};
      rep_tap_q <= {TRN_CIR_W{1'b0}};
      rep_amp <= 16'd0;
    end else if (outcome && keep_results) begin
      rep_ts <= fpt_ts;
      rep_fp <= fpt_fp;
      rep_pnr <= fpt_pnr;
      rep_tap_i <= fpt_tap_i;
      rep_tap_q <= fpt_tap_q;
      rep_amp <= fpt_amp;
    end else if (outcome && (outcome_code == TRN_ERR_PRE_QUALITY)) begin
      rep_pnr <= fpt_pnr;
    end
  end

  // Keep both first paths when the attempt reached the cross-check or the payload
  assign keep_results = (outcome_code == TRN_OK) || (outcome_code == TRN_ERR_STS_QUALITY) ||
      (outcome_code == TRN_ERR_PATH_MISMATCH) || (outcome_code == TRN_ERR_LENGTH) ||
      (outcome_code == TRN_ERR_CRC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_sts_ts <= {TRN_TIME_W{1'b0}};
      rep_sts_fp <= 16'd0;
      rep_sts_pnr <= 16'd0;
      rep_sts_tap_i <= {TRN_STS_ACC_W{1'b0}};
      rep_sts_tap_q <= {TRN_STS_ACC_W{1'b0}};
      rep_sts_amp <= 16'd0;
      rep_mid_phase <= 16'd0;
    end else if (arm_go) begin
      rep_sts_ts <= {TRN_TIME_W{1'b0}};
      rep_sts_fp <= 16'd0;
      rep_sts_pnr <= 16'd0;
      rep_sts_tap_i <= {TRN_STS_ACC_W{1'b0}};
      rep_sts_tap_q <= {TRN_STS_ACC_W{1'b0}};
      rep_sts_amp <= 16'd0;
      rep_mid_phase <= 16'd0;
    end else if (outcome && keep_results) begin
      rep_sts_ts <= fpt_sts_ts;
      rep_sts_fp <= fpt_sts_fp;
      rep_sts_pnr <= fpt_sts_pnr;
      rep_sts_tap_i <= fpt_sts_tap_i;
      rep_sts_tap_q <= fpt_sts_tap_q;
      rep_sts_amp <= fpt_sts_amp;
      rep_mid_phase <= fpt_mid_phase;
    end
  end

  // Select a report word for the writer
  always @(*) begin
    case (word_index)
      4'd0: word_data = {TRN_REPORT_MAGIC, 1'b0, fsm_octets, fsm_attempt, fsm_end_state, fsm_code};
      4'd1:
      word_data = {
        rep_slips,
        rep_corrected,
        rep_gain_steps,
        4'd0,
        fsm_sync_seen,
        rep_ts_valid,
        rep_saturated,
        rep_ts_valid
      };
      4'd2: word_data = rep_arm_time[31:0];
      4'd3: word_data = {rep_nco_freq, rep_arm_time[TRN_TIME_W-1:32]};
      4'd4: word_data = rep_ts[31:0];
      4'd5: word_data = {6'd0, rep_peak_tap, 8'd0, rep_ts[TRN_TIME_W-1:32]};
      4'd6: word_data = {rep_pnr, rep_fp};
      4'd7: word_data = {{TapPad{rep_tap_i[TRN_CIR_W-1]}}, rep_tap_i};
      4'd8: word_data = {{TapPad{rep_tap_q[TRN_CIR_W-1]}}, rep_tap_q};
      4'd9: word_data = {rep_symbols, rep_amp};
      4'd10: word_data = rep_sts_ts[31:0];
      4'd11: word_data = {rep_sts_fp, 8'd0, rep_sts_ts[TRN_TIME_W-1:32]};
      4'd12: word_data = {{StsPad{rep_sts_tap_i[TRN_STS_ACC_W-1]}}, rep_sts_tap_i};
      4'd13: word_data = {{StsPad{rep_sts_tap_q[TRN_STS_ACC_W-1]}}, rep_sts_tap_q};
      4'd14: word_data = {rep_sts_pnr, rep_mid_phase};
      4'd15: word_data = {8'd0, rep_pld_length, rep_sts_amp};
      default: word_data = 32'd0;
    endcase
  end

  assign seq_cir_hold = fsm_cir_held;
  assign cir_held = fsm_cir_held;
  assign state_view = (fsm_idle && fsm_cir_held) ? TRN_ST_HOLD : fsm_state;
  assign report_start = (fsm_state == TRN_ST_REPORT);
  assign report_code = fsm_code;
  assign report_octets = fsm_octets;

endmodule

// Sequencer register file

module trn_seq_regs (
    clk,
    rst_n,
    rd_addr,
    rd_data,
    rd_hit,
    rd_readonly,
    wr_en,
    wr_addr,
    wr_data,
    wr_strb,
    cmd_arm,
    cmd_abort,
    cmd_release,
    ctrl_auto_rearm,
    ctrl_cir_hold,
    arm_go,
    state_view,
    busy,
    cir_held,
    writer_busy,
    writer_wait,
    writer_wait_event,
    writer_done,
    report_code,
    fifo_words,
    rf_gain,
    fe_freq,
    fpt_drift,
    fe_gain_step,
    fe_sat_window,
    pac_corrected,
    pac_reject,
    tb_sync,
    irq,
    pac_sfd,
    sts_key_used,
    sts_done,
    sts_saturated,
    sts_stale,
    reg_frame,
    reg_sfd_pattern,
    code_image,
    reg_fe_dc,
    reg_fe_gain,
    reg_agc_cfg,
    reg_agc_target,
    reg_agc_timing,
    reg_nco_freq,
    reg_trk_cfg,
    reg_trk_step,
    reg_trk_limit,
    reg_drift_ratio,
    reg_acq_cfg,
    reg_acq_thresh,
    reg_acq_timeout,
    reg_recip_p,
    reg_sfd_cfg,
    reg_sfd_thresh,
    reg_fp_cfg,
    reg_fp_noise,
    reg_ant_delay,
    reg_fp_quality,
    reg_sts_limits,
    reg_path_limit,
    reg_sts_cfg,
    reg_pld_cfg,
    sts_key,
    sts_counter,
    sts_fresh,
    pld_status
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRN_APB_AW-1:2] rd_addr;
  output reg [TRN_APB_DW-1:0] rd_data;
  output reg rd_hit;
  output reg rd_readonly;
  input wire wr_en;
  input wire [TRN_APB_AW-1:2] wr_addr;
  input wire [TRN_APB_DW-1:0] wr_data;
  input wire [3:0] wr_strb;
  output wire cmd_arm;
  output wire cmd_abort;
  output wire cmd_release;
  output wire ctrl_auto_rearm;
  output wire ctrl_cir_hold;
  input wire arm_go;
  input wire [TRN_STATE_W-1:0] state_view;
  input wire busy;
  input wire cir_held;
  input wire writer_busy;
  input wire writer_wait;
  input wire writer_wait_event;
  input wire writer_done;
  input wire [TRN_CODE_W-1:0] report_code;
  input wire [TRN_SEQ_WORDS_W-1:0] fifo_words;
  input wire [TRN_GAIN_W-1:0] rf_gain;
  input wire [TRN_FREQ_W-1:0] fe_freq;
  input wire [TRN_FP_DRIFT_W-1:0] fpt_drift;
  input wire fe_gain_step;
  input wire fe_sat_window;
  input wire pac_corrected;
  input wire pac_reject;
  input wire tb_sync;
  output wire irq;
  input wire pac_sfd;
  input wire sts_key_used;
  input wire sts_done;
  input wire sts_saturated;
  input wire sts_stale;
  input wire [31:0] pld_status;
  output reg [31:0] reg_frame;
  output reg [31:0] reg_sfd_pattern;
  output reg [31:0] reg_fe_dc;
  output reg [31:0] reg_fe_gain;
  output reg [31:0] reg_agc_cfg;
  output reg [31:0] reg_agc_target;
  output reg [31:0] reg_agc_timing;
  output reg [31:0] reg_nco_freq;
  output reg [31:0] reg_trk_cfg;
  output reg [31:0] reg_trk_step;
  output reg [31:0] reg_trk_limit;
  output reg [31:0] reg_drift_ratio;
  output reg [31:0] reg_acq_cfg;
  output reg [31:0] reg_acq_thresh;
  output reg [31:0] reg_acq_timeout;
  output reg [31:0] reg_recip_p;
  output reg [31:0] reg_sfd_cfg;
  output reg [31:0] reg_sfd_thresh;
  output reg [31:0] reg_fp_cfg;
  output reg [31:0] reg_fp_noise;
  output reg [31:0] reg_ant_delay;
  output reg [31:0] reg_fp_quality;
  output reg [31:0] reg_sts_limits;
  output reg [31:0] reg_path_limit;
  output reg [31:0] reg_sts_cfg;
  output reg [31:0] reg_pld_cfg;
  output reg [2*TRN_L_MAX-1:0] code_image;
  output wire [TRN_AES_W-1:0] sts_key;
  output wire [TRN_AES_W-1:0] sts_counter;
  output reg sts_fresh;

  // Live registers
  reg [31:0] reg_ctrl;
  reg [31:0] reg_irq_status;
  reg [31:0] reg_irq_enable;
  reg [31:0] reg_code[0:TRN_CODE_REGS-1];
  reg [31:0] reg_sts_key[0:TRN_KEY_REGS-1];
  reg [31:0] reg_sts_counter[0:TRN_KEY_REGS-1];
  reg [TRN_CODE_W-1:0] reg_last_code;
  reg sts_committed;
  reg sts_final;

  // Event counters
  reg [TRN_SEQ_COUNT_W-1:0] cnt_ram_corr;
  reg [TRN_SEQ_COUNT_W-1:0] cnt_sfd_reject;
  reg [TRN_SEQ_COUNT_W-1:0] cnt_gain_step;
  reg [TRN_SEQ_COUNT_W-1:0] cnt_sat;
  reg [TRN_SEQ_COUNT_W-1:0] cnt_reports;

  wire [31:0] wr_bytes;
  wire [TRN_APB_AW-1:0] rd_word;
  wire [TRN_APB_AW-1:0] wr_word;
  wire wr_ctrl;
  wire wr_irq_status;
  wire [31:0] irq_set;
  wire [31:0] irq_clear;
  wire [31:0] status_value;
  wire [31:0] sts_status_value;
  wire sts_commit;
  integer index;

  // Merge written bytes under a field mask
  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] bytes;
    input [31:0] mask;
    begin
      merge = ((old_value & ~bytes) | (new_value & bytes)) & mask;
    end
  endfunction

  // Count up to all ones
  function automatic [TRN_SEQ_COUNT_W-1:0] saturate_inc;
    input [TRN_SEQ_COUNT_W-1:0] value;
    begin
      saturate_inc = (value == {TRN_SEQ_COUNT_W{1'b1}}) ? value : value + 1'b1;
    end
  endfunction

  assign wr_bytes = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign rd_word = {rd_addr, 2'b00};
  assign wr_word = {wr_addr, 2'b00};

  // Decode commands
  assign wr_ctrl = wr_en && (wr_word == TRN_REG_CTRL);
  assign cmd_arm = wr_ctrl && wr_strb[0] && wr_data[TRN_CTRL_ARM];
  assign cmd_abort = wr_ctrl && wr_strb[0] && wr_data[TRN_CTRL_ABORT];
  assign cmd_release = wr_ctrl && wr_strb[0] && wr_data[TRN_CTRL_RELEASE];
  assign ctrl_auto_rearm = reg_ctrl[TRN_CTRL_AUTO_REARM];
  assign ctrl_cir_hold = reg_ctrl[TRN_CTRL_CIR_HOLD];

  // Write configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl <= 32'd0;
      reg_irq_enable <= 32'd0;
      reg_frame <= TRN_SEQ_RESET_FRAME;
      reg_sfd_pattern <= 32'd0;
      for (index = 0; index < TRN_CODE_REGS; index = index + 1) begin
        reg_code[index] <= 32'd0;
      end
      reg_fe_dc <= TRN_SEQ_RESET_FE_DC;
      reg_fe_gain <= TRN_SEQ_RESET_FE_GAIN;
      reg_agc_cfg <= TRN_SEQ_RESET_AGC_CFG;
      reg_agc_target <= TRN_SEQ_RESET_AGC_TARGET;
      reg_agc_timing <= TRN_SEQ_RESET_AGC_TIMING;
      reg_nco_freq <= 32'd0;
      reg_trk_cfg <= TRN_SEQ_RESET_TRK_CFG;
      reg_drift_ratio <= TRN_SEQ_RESET_DRIFT;
      reg_acq_cfg <= TRN_SEQ_RESET_ACQ_CFG;
      reg_acq_thresh <= TRN_SEQ_RESET_ACQ_THRESH;
      reg_acq_timeout <= 32'd0;
      reg_recip_p <= TRN_SEQ_RESET_RECIP_P;
      reg_sfd_cfg <= TRN_SEQ_RESET_SFD_CFG;
      reg_sfd_thresh <= TRN_SEQ_RESET_SFD_THRESH;
      reg_fp_cfg <= TRN_SEQ_RESET_FP_CFG;
      reg_fp_noise <= TRN_SEQ_RESET_FP_NOISE;
      reg_ant_delay <= 32'd0;
      reg_sts_limits <= TRN_STS_LIMITS_RESET;
      reg_path_limit <= TRN_PATH_LIMIT_RESET;
      reg_fp_quality <= TRN_SEQ_RESET_FP_QUALITY;
      reg_trk_step <= TRN_SEQ_RESET_TRK_STEP;
      reg_trk_limit <= TRN_SEQ_RESET_TRK_LIMIT;
      reg_sts_cfg <= TRN_STS_CFG_RESET;
      reg_pld_cfg <= TRN_PLD_CFG_RESET;
      for (index = 0; index < TRN_KEY_REGS; index = index + 1) begin
        reg_sts_key[index] <= 32'd0;
        reg_sts_counter[index] <= 32'd0;
      end
    end else if (wr_en) begin
      case (wr_word)
        TRN_REG_CTRL: reg_ctrl <= merge(reg_ctrl, wr_data, wr_bytes, TRN_SEQ_MASK_CTRL);
        TRN_REG_IRQ_ENABLE:
        reg_irq_enable <= merge(reg_irq_enable, wr_data, wr_bytes, TRN_SEQ_MASK_IRQ);
        TRN_REG_FRAME: reg_frame <= merge(reg_frame, wr_data, wr_bytes, TRN_SEQ_MASK_FRAME);
        TRN_REG_SFD_PATTERN:
        reg_sfd_pattern <= merge(reg_sfd_pattern, wr_data, wr_bytes, TRN_SEQ_MASK_FULL);
        TRN_REG_FE_DC: reg_fe_dc <= merge(reg_fe_dc, wr_data, wr_bytes, TRN_SEQ_MASK_FE_DC);
        TRN_REG_FE_GAIN: reg_fe_gain <= merge(reg_fe_gain, wr_data, wr_bytes, TRN_SEQ_MASK_FE_GAIN);
        TRN_REG_AGC_CFG: reg_agc_cfg <= merge(reg_agc_cfg, wr_data, wr_bytes, TRN_SEQ_MASK_AGC_CFG);
        TRN_REG_AGC_TARGET:
        reg_agc_target <= merge(reg_agc_target, wr_data, wr_bytes, TRN_SEQ_MASK_AGC_TARGET);
        TRN_REG_AGC_TIMING:
        reg_agc_timing <= merge(reg_agc_timing, wr_data, wr_bytes, TRN_SEQ_MASK_AGC_TIMING);
        TRN_REG_NCO_FREQ:
        reg_nco_freq <= merge(reg_nco_freq, wr_data, wr_bytes, TRN_SEQ_MASK_NCO_FREQ);
        TRN_REG_TRK_CFG: reg_trk_cfg <= merge(reg_trk_cfg, wr_data, wr_bytes, TRN_SEQ_MASK_TRK_CFG);
        TRN_REG_DRIFT_RATIO:
        reg_drift_ratio <= merge(reg_drift_ratio, wr_data, wr_bytes, TRN_SEQ_MASK_DRIFT);
        TRN_REG_ACQ_CFG: reg_acq_cfg <= merge(reg_acq_cfg, wr_data, wr_bytes, TRN_SEQ_MASK_ACQ_CFG);
        TRN_REG_ACQ_THRESH:
        reg_acq_thresh <= merge(reg_acq_thresh, wr_data, wr_bytes, TRN_SEQ_MASK_ACQ_THRESH);
        TRN_REG_ACQ_TIMEOUT:
        reg_acq_timeout <= merge(reg_acq_timeout, wr_data, wr_bytes, TRN_SEQ_MASK_ACQ_TIMEOUT);
        TRN_REG_RECIP_P: reg_recip_p <= merge(reg_recip_p, wr_data, wr_bytes, TRN_SEQ_MASK_RECIP_P);
        TRN_REG_SFD_CFG: reg_sfd_cfg <= merge(reg_sfd_cfg, wr_data, wr_bytes, TRN_SEQ_MASK_SFD_CFG);
        TRN_REG_SFD_THRESH:
        reg_sfd_thresh <= merge(reg_sfd_thresh, wr_data, wr_bytes, TRN_SEQ_MASK_SFD_THRESH);
        TRN_REG_FP_CFG: reg_fp_cfg <= merge(reg_fp_cfg, wr_data, wr_bytes, TRN_SEQ_MASK_FP_CFG);
        TRN_REG_FP_NOISE:
        reg_fp_noise <= merge(reg_fp_noise, wr_data, wr_bytes, TRN_SEQ_MASK_FP_NOISE);
        TRN_REG_ANT_DELAY:
        reg_ant_delay <= merge(reg_ant_delay, wr_data, wr_bytes, TRN_SEQ_MASK_ANT_DELAY);
        TRN_REG_STS_LIMITS:
        reg_sts_limits <= merge(reg_sts_limits, wr_data, wr_bytes, TRN_SEQ_MASK_FULL);
        TRN_REG_PATH_LIMIT:
        reg_path_limit <= merge(reg_path_limit, wr_data, wr_bytes, TRN_PATH_LIMIT_MASK);
        TRN_REG_FP_QUALITY:
        reg_fp_quality <= merge(reg_fp_quality, wr_data, wr_bytes, TRN_SEQ_MASK_FP_QUALITY);
        TRN_REG_TRK_STEP:
        reg_trk_step <= merge(reg_trk_step, wr_data, wr_bytes, TRN_SEQ_MASK_TRK_STEP);
        TRN_REG_TRK_LIMIT:
        reg_trk_limit <= merge(reg_trk_limit, wr_data, wr_bytes, TRN_SEQ_MASK_TRK_LIMIT);
        TRN_REG_STS_CFG: reg_sts_cfg <= merge(reg_sts_cfg, wr_data, wr_bytes, TRN_STS_CFG_MASK);
        TRN_REG_PLD_CFG: reg_pld_cfg <= merge(reg_pld_cfg, wr_data, wr_bytes, TRN_PLD_CFG_MASK);
        default: begin
          if (wr_word[TRN_APB_AW-1:5] == TRN_REG_CODE0[TRN_APB_AW-1:5]) begin
            reg_code[wr_word[4:2]] <= merge(
                reg_code[wr_word[4:2]],
                wr_data,
                wr_bytes,
                (wr_word[4:2] == 3'd7) ? TRN_SEQ_MASK_CODE7 : TRN_SEQ_MASK_FULL
            );
          end
          if (wr_word[TRN_APB_AW-1:4] == TRN_REG_STS_KEY0[TRN_APB_AW-1:4]) begin
            reg_sts_key[wr_word[3:2]] <=
                merge(reg_sts_key[wr_word[3:2]], wr_data, wr_bytes, TRN_SEQ_MASK_FULL);
          end
          if (wr_word[TRN_APB_AW-1:4] == TRN_REG_STS_COUNTER0[TRN_APB_AW-1:4]) begin
            reg_sts_counter[wr_word[3:2]] <=
                merge(reg_sts_counter[wr_word[3:2]], wr_data, wr_bytes, TRN_SEQ_MASK_FULL);
          end
        end
      endcase
    end
  end

  // Mark the key and counter fresh on commit, used at the SFD unless committed since the arm
  assign sts_commit = wr_en && (wr_word == TRN_REG_STS_COMMIT) && wr_strb[0] &&
      wr_data[TRN_STS_COMMIT_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_fresh <= 1'b0;
      sts_committed <= 1'b0;
    end else begin
      if (sts_commit) begin
        sts_fresh <= 1'b1;
      end else if (sts_key_used && !sts_committed) begin
        sts_fresh <= 1'b0;
      end
      if (sts_commit) begin
        sts_committed <= 1'b1;
      end else if (arm_go) begin
        sts_committed <= 1'b0;
      end
    end
  end

  // Track whether the STS CIR is final
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_final <= 1'b0;
    end else if (pac_sfd) begin
      sts_final <= 1'b0;
    end else if (sts_done) begin
      sts_final <= 1'b1;
    end
  end

  // Hand the key and counter set to the shadow, byte 0 first
  assign sts_key = {reg_sts_key[0], reg_sts_key[1], reg_sts_key[2], reg_sts_key[3]};
  assign sts_counter = {
    reg_sts_counter[0], reg_sts_counter[1], reg_sts_counter[2], reg_sts_counter[3]
  };

  assign sts_status_value = {28'd0, sts_stale, sts_saturated, sts_final, sts_fresh};

  // Set and clear interrupt bits, a set wins
  assign wr_irq_status = wr_en && (wr_word == TRN_REG_IRQ_STATUS);
  assign irq_clear = wr_irq_status ? (wr_data & wr_bytes & TRN_SEQ_MASK_IRQ) : 32'd0;
  assign irq_set[TRN_IRQ_REPORT] = writer_done;
  assign irq_set[TRN_IRQ_ERROR] = writer_done && (report_code != TRN_OK);
  assign irq_set[TRN_IRQ_FIFO_WAIT] = writer_wait_event;
  assign irq_set[TRN_IRQ_RAM_CORR] = pac_corrected;
  assign irq_set[TRN_IRQ_GAIN_STEP] = fe_gain_step;
  assign irq_set[TRN_IRQ_SYNC] = tb_sync;
  assign irq_set[31:TRN_IRQ_W] = {(32 - TRN_IRQ_W) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status <= 32'd0;
    end else begin
      reg_irq_status <= (reg_irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(reg_irq_status & reg_irq_enable);

  // Count events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_ram_corr <= {TRN_SEQ_COUNT_W{1'b0}};
      cnt_sfd_reject <= {TRN_SEQ_COUNT_W{1'b0}};
      cnt_gain_step <= {TRN_SEQ_COUNT_W{1'b0}};
      cnt_sat <= {TRN_SEQ_COUNT_W{1'b0}};
      cnt_reports <= {TRN_SEQ_COUNT_W{1'b0}};
      reg_last_code <= TRN_OK;
    end else begin
      if (pac_corrected) begin
        cnt_ram_corr <= saturate_inc(cnt_ram_corr);
      end
      if (pac_reject) begin
        cnt_sfd_reject <= saturate_inc(cnt_sfd_reject);
      end
      if (fe_gain_step) begin
        cnt_gain_step <= saturate_inc(cnt_gain_step);
      end
      if (fe_sat_window) begin
        cnt_sat <= saturate_inc(cnt_sat);
      end
      if (writer_done) begin
        cnt_reports   <= cnt_reports + 1'b1;
        reg_last_code <= report_code;
      end
    end
  end

  // Collect the code registers into one image
  always @(*) begin
    for (index = 0; index < TRN_CODE_REGS - 1; index = index + 1) begin
      code_image[32*index+:32] = reg_code[index];
    end
    code_image[2*TRN_L_MAX-1:32*(TRN_CODE_REGS-1)] = reg_code[TRN_CODE_REGS-1][29:0];
  end

  assign status_value = {
    8'd0, fifo_words, 4'd0, reg_last_code, writer_busy, writer_wait, cir_held, busy, state_view
  };

  // Read mux
  always @(*) begin
    rd_data = 32'd0;
    rd_hit = 1'b1;
    rd_readonly = 1'b0;
    case (rd_word)
      TRN_REG_ID: begin
        rd_data = TRN_ID_VALUE;
        rd_readonly = 1'b1;
      end
      TRN_REG_CTRL: rd_data = reg_ctrl;
      TRN_REG_STATUS: begin
        rd_data = status_value;
        rd_readonly = 1'b1;
      end
      TRN_REG_IRQ_STATUS: rd_data = reg_irq_status;
      TRN_REG_IRQ_ENABLE: rd_data = reg_irq_enable;
      TRN_REG_FRAME: rd_data = reg_frame;
      TRN_REG_SFD_PATTERN: rd_data = reg_sfd_pattern;
      TRN_REG_FE_DC: rd_data = reg_fe_dc;
      TRN_REG_FE_GAIN: rd_data = reg_fe_gain;
      TRN_REG_AGC_CFG: rd_data = reg_agc_cfg;
      TRN_REG_AGC_TARGET: rd_data = reg_agc_target;
      TRN_REG_AGC_TIMING: rd_data = reg_agc_timing;
      TRN_REG_NCO_FREQ: rd_data = reg_nco_freq;
      TRN_REG_TRK_CFG: rd_data = reg_trk_cfg;
      TRN_REG_DRIFT_RATIO: rd_data = reg_drift_ratio;
      TRN_REG_ACQ_CFG: rd_data = reg_acq_cfg;
      TRN_REG_ACQ_THRESH: rd_data = reg_acq_thresh;
      TRN_REG_ACQ_TIMEOUT: rd_data = reg_acq_timeout;
      TRN_REG_RECIP_P: rd_data = reg_recip_p;
      TRN_REG_SFD_CFG: rd_data = reg_sfd_cfg;
      TRN_REG_SFD_THRESH: rd_data = reg_sfd_thresh;
      TRN_REG_FP_CFG: rd_data = reg_fp_cfg;
      TRN_REG_FP_NOISE: rd_data = reg_fp_noise;
      TRN_REG_ANT_DELAY: rd_data = reg_ant_delay;
      TRN_REG_STS_LIMITS: rd_data = reg_sts_limits;
      TRN_REG_PATH_LIMIT: rd_data = reg_path_limit;
      TRN_REG_FP_QUALITY: rd_data = reg_fp_quality;
      TRN_REG_TRK_STEP: rd_data = reg_trk_step;
      TRN_REG_TRK_LIMIT: rd_data = reg_trk_limit;
      TRN_REG_STS_COMMIT: rd_data = 32'd0;
      TRN_REG_STS_CFG: rd_data = reg_sts_cfg;
      TRN_REG_PLD_CFG: rd_data = reg_pld_cfg;
      TRN_REG_PLD_STATUS: begin
        rd_data = pld_status;
        rd_readonly = 1'b1;
      end
      TRN_REG_STS_STATUS: begin
        rd_data = sts_status_value;
        rd_readonly = 1'b1;
      end
      TRN_REG_CNT_RAM_CORR: begin
        rd_data = cnt_ram_corr;
        rd_readonly = 1'b1;
      end
      TRN_REG_CNT_SFD_REJECT: begin
        rd_data = cnt_sfd_reject;
        rd_readonly = 1'b1;
      end
      TRN_REG_CNT_GAIN_STEP: begin
        rd_data = cnt_gain_step;
        rd_readonly = 1'b1;
      end
      TRN_REG_CNT_SAT: begin
        rd_data = cnt_sat;
        rd_readonly = 1'b1;
      end
      TRN_REG_CNT_REPORTS: begin
        rd_data = cnt_reports;
        rd_readonly = 1'b1;
      end
      TRN_REG_RF_GAIN: begin
        rd_data = {{(32 - TRN_GAIN_W) {1'b0}}, rf_gain};
        rd_readonly = 1'b1;
      end
      TRN_REG_NCO_STATUS: begin
        rd_data = {{(32 - TRN_FREQ_W) {1'b0}}, fe_freq};
        rd_readonly = 1'b1;
      end
      TRN_REG_FP_DRIFT: begin
        rd_data = {{(32 - TRN_FP_DRIFT_W) {1'b0}}, fpt_drift};
        rd_readonly = 1'b1;
      end
      default: begin
        if (rd_word[TRN_APB_AW-1:5] == TRN_REG_CODE0[TRN_APB_AW-1:5]) begin
          rd_data = reg_code[rd_word[4:2]];
        end else if (rd_word[TRN_APB_AW-1:4] == TRN_REG_STS_KEY0[TRN_APB_AW-1:4]) begin
          rd_data = reg_sts_key[rd_word[3:2]];
        end else if (rd_word[TRN_APB_AW-1:4] == TRN_REG_STS_COUNTER0[TRN_APB_AW-1:4]) begin
          rd_data = reg_sts_counter[rd_word[3:2]];
        end else begin
          rd_hit = 1'b0;
        end
      end
    endcase
  end

endmodule

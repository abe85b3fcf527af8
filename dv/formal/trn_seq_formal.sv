// Sequencer formal wrapper

module trn_seq_formal (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    m_axis_tready,
    tb_time,
    tb_sync,
    rf_gain,
    fe_pin_index,
    fe_freq,
    fe_gain_step,
    fe_sat_window,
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
    pac_reject,
    pac_win_valid,
    pac_win_data,
    pac_win_error,
    fpt_done,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    fpt_error,
    fpt_error_code,
    fpt_drift,
    sts_key_used,
    sts_done,
    sts_saturated,
    sts_stale,
    sts_win_valid,
    sts_win_data,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp,
    fpt_mid_phase,
    pld_length_valid,
    pld_length,
    pld_done,
    pld_error,
    pld_error_code,
    pld_rd_data,
    pld_status
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [TRN_APB_AW-1:0] paddr;
  input logic [TRN_APB_DW-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic m_axis_tready;
  input logic [TRN_TIME_W-1:0] tb_time;
  input logic tb_sync;
  input logic [TRN_GAIN_W-1:0] rf_gain;
  input logic [TRN_INDEX_W-1:0] fe_pin_index;
  input logic [TRN_FREQ_W-1:0] fe_freq;
  input logic fe_gain_step;
  input logic fe_sat_window;
  input logic acq_detect;
  input logic acq_cfo_done;
  input logic [TRN_FREQ_W-1:0] acq_cfo_freq;
  input logic acq_testing;
  input logic acq_srch_restart;
  input logic pac_sfd;
  input logic pac_done;
  input logic pac_error;
  input logic [TRN_CODE_W-1:0] pac_error_code;
  input logic [TRN_POS_W-1:0] pac_peak_tap;
  input logic [15:0] pac_symbols;
  input logic pac_saturated;
  input logic [7:0] pac_slips;
  input logic pac_corrected;
  input logic pac_reject;
  input logic pac_win_valid;
  input logic [TRN_CIR_DATA_W-1:0] pac_win_data;
  input logic pac_win_error;
  input logic fpt_done;
  input logic [TRN_TIME_W-1:0] fpt_ts;
  input logic [15:0] fpt_fp;
  input logic [15:0] fpt_pnr;
  input logic [TRN_CIR_W-1:0] fpt_tap_i;
  input logic [TRN_CIR_W-1:0] fpt_tap_q;
  input logic [15:0] fpt_amp;
  input logic fpt_error;
  input logic [TRN_CODE_W-1:0] fpt_error_code;
  input logic [TRN_FP_DRIFT_W-1:0] fpt_drift;
  input logic sts_key_used;
  input logic sts_done;
  input logic sts_saturated;
  input logic sts_stale;
  input logic sts_win_valid;
  input logic [TRN_STS_TAP_W-1:0] sts_win_data;
  input logic [TRN_TIME_W-1:0] fpt_sts_ts;
  input logic [15:0] fpt_sts_fp;
  input logic [15:0] fpt_sts_pnr;
  input logic [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  input logic [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  input logic [15:0] fpt_sts_amp;
  input logic [15:0] fpt_mid_phase;
  input logic pld_length_valid;
  input logic [TRN_PLD_LEN_W-1:0] pld_length;
  input logic pld_done;
  input logic pld_error;
  input logic [TRN_CODE_W-1:0] pld_error_code;
  input logic [31:0] pld_rd_data;
  input logic [31:0] pld_status;

  localparam int Depth = TRN_SEQ_FIFO_DEPTH;
  localparam int WindowLatency = 6;
  localparam int WaitLimit = 16;
  localparam int WindowWaits = WindowLatency + 1;
  localparam int RearmLimit = 64;
  localparam int RearmTight = 25;
  localparam int AbortLimit = 16;

  logic [TRN_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [TRN_SEQ_KEEP_W-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic irq;
  logic seq_start;
  logic [TRN_INDEX_W-1:0] seq_arm_index;
  logic seq_stop;
  logic seq_cir_hold;
  logic seq_win_req;
  logic [TRN_POS_W-1:0] seq_win_tap;
  logic [2*TRN_L_MAX-1:0] cfg_code;
  logic [TRN_L_W-1:0] cfg_frame_l;
  logic cfg_frame_s16;
  logic cfg_frame_sfd16;
  logic [TRN_FRAME_STS_BLOCKS_W-1:0] cfg_frame_sts_blocks;
  logic cfg_frame_pld_en;
  logic [TRN_FRAME_PLD_BURST_W-1:0] cfg_frame_pld_burst;
  logic [31:0] cfg_sfd_pattern;
  logic cfg_fe_dc_en;
  logic [TRN_DC_SHIFT_W-1:0] cfg_fe_dc_shift;
  logic [7:0] cfg_fe_dgain;
  logic cfg_agc_en;
  logic [TRN_AGC_WIN_W-1:0] cfg_agc_win_log2;
  logic [TRN_AGC_STEP_W-1:0] cfg_agc_step;
  logic [TRN_GAIN_W-1:0] cfg_agc_init_gain;
  logic [7:0] cfg_agc_target_lo;
  logic [7:0] cfg_agc_target_hi;
  logic [TRN_AGC_SAT_W-1:0] cfg_agc_sat_max;
  logic [TRN_AGC_HOLDOFF_W-1:0] cfg_agc_holdoff;
  logic [TRN_AGC_SETTLE_W-1:0] cfg_agc_settle;
  logic [TRN_FREQ_W-1:0] cfg_nco_freq;
  logic cfg_trk_en;
  logic [TRN_TRK_KP_W-1:0] cfg_trk_kp_shift;
  logic [TRN_TRK_KI_W-1:0] cfg_trk_ki_shift;
  logic cfg_trk_drift_en;
  logic [TRN_TRK_KP_W-1:0] cfg_trk_kp_start;
  logic [TRN_TRK_KI_W-1:0] cfg_trk_ki_start;
  logic [TRN_TRK_EVENTS_W-1:0] cfg_trk_events;
  logic [TRN_TRK_LIMIT_W-1:0] cfg_trk_limit;
  logic [15:0] cfg_drift_ratio;
  logic [TRN_ACQ_MAG_SHIFT_W-1:0] cfg_acq_mag_shift;
  logic [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  logic [TRN_ACQ_CONFIRM_W-1:0] cfg_acq_confirm;
  logic [TRN_ACQ_CFO_SYM_W-1:0] cfg_acq_cfo_symbols;
  logic [11:0] cfg_acq_thr;
  logic [TRN_SEQ_TIMEOUT_W-1:0] cfg_acq_timeout;
  logic [17:0] cfg_recip_p;
  logic [TRN_SFD_TIMEOUT_W-1:0] cfg_sfd_timeout;
  logic [TRN_SFD_MISMATCH_W-1:0] cfg_sfd_mismatch_max;
  logic [7:0] cfg_sfd_plus;
  logic [7:0] cfg_sfd_corr;
  logic [7:0] cfg_sfd_false;
  logic [7:0] cfg_fp_noise_mult;
  logic [7:0] cfg_fp_peak_frac;
  logic [TRN_FP_BACK_W-1:0] cfg_fp_back;
  logic [TRN_POS_W-1:0] cfg_fp_noise_offset;
  logic [TRN_FP_NOISE_LOG2_W-1:0] cfg_fp_noise_log2;
  logic [15:0] cfg_ant_delay;
  logic [TRN_FP_PNR_MIN_W-1:0] cfg_fp_pnr_min;
  logic seq_sts_win_req;
  logic [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  logic [TRN_AES_W-1:0] cfg_sts_key;
  logic [TRN_AES_W-1:0] cfg_sts_counter;
  logic cfg_sts_fresh;
  logic cfg_sts_trk_en;
  logic [15:0] cfg_sts_pnr_min;
  logic [15:0] cfg_sts_amp_min;
  logic [15:0] cfg_path_limit;
  logic [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  logic cfg_pld_trk_en;
  logic [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] cfg_pld_soft_shift;

  trn_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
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
      .irq(irq),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .rf_gain(rf_gain),
      .fe_pin_index(fe_pin_index),
      .fe_freq(fe_freq),
      .fe_gain_step(fe_gain_step),
      .fe_sat_window(fe_sat_window),
      .acq_detect(acq_detect),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_freq(acq_cfo_freq),
      .acq_testing(acq_testing),
      .acq_srch_restart(acq_srch_restart),
      .pac_sfd(pac_sfd),
      .pac_done(pac_done),
      .pac_error(pac_error),
      .pac_error_code(pac_error_code),
      .pac_peak_tap(pac_peak_tap),
      .pac_symbols(pac_symbols),
      .pac_saturated(pac_saturated),
      .pac_slips(pac_slips),
      .pac_corrected(pac_corrected),
      .pac_reject(pac_reject),
      .pac_win_valid(pac_win_valid),
      .pac_win_data(pac_win_data),
      .pac_win_error(pac_win_error),
      .fpt_done(fpt_done),
      .fpt_ts(fpt_ts),
      .fpt_fp(fpt_fp),
      .fpt_pnr(fpt_pnr),
      .fpt_tap_i(fpt_tap_i),
      .fpt_tap_q(fpt_tap_q),
      .fpt_amp(fpt_amp),
      .fpt_error(fpt_error),
      .fpt_error_code(fpt_error_code),
      .fpt_drift(fpt_drift),
      .seq_start(seq_start),
      .seq_arm_index(seq_arm_index),
      .seq_stop(seq_stop),
      .seq_cir_hold(seq_cir_hold),
      .seq_win_req(seq_win_req),
      .seq_win_tap(seq_win_tap),
      .cfg_code(cfg_code),
      .cfg_frame_l(cfg_frame_l),
      .cfg_frame_s16(cfg_frame_s16),
      .cfg_frame_sfd16(cfg_frame_sfd16),
      .cfg_frame_sts_blocks(cfg_frame_sts_blocks),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .cfg_frame_pld_burst(cfg_frame_pld_burst),
      .cfg_sfd_pattern(cfg_sfd_pattern),
      .cfg_fe_dc_en(cfg_fe_dc_en),
      .cfg_fe_dc_shift(cfg_fe_dc_shift),
      .cfg_fe_dgain(cfg_fe_dgain),
      .cfg_agc_en(cfg_agc_en),
      .cfg_agc_win_log2(cfg_agc_win_log2),
      .cfg_agc_step(cfg_agc_step),
      .cfg_agc_init_gain(cfg_agc_init_gain),
      .cfg_agc_target_lo(cfg_agc_target_lo),
      .cfg_agc_target_hi(cfg_agc_target_hi),
      .cfg_agc_sat_max(cfg_agc_sat_max),
      .cfg_agc_holdoff(cfg_agc_holdoff),
      .cfg_agc_settle(cfg_agc_settle),
      .cfg_nco_freq(cfg_nco_freq),
      .cfg_trk_en(cfg_trk_en),
      .cfg_trk_kp_shift(cfg_trk_kp_shift),
      .cfg_trk_ki_shift(cfg_trk_ki_shift),
      .cfg_trk_drift_en(cfg_trk_drift_en),
      .cfg_trk_kp_start(cfg_trk_kp_start),
      .cfg_trk_ki_start(cfg_trk_ki_start),
      .cfg_trk_events(cfg_trk_events),
      .cfg_trk_limit(cfg_trk_limit),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acq_mag_shift(cfg_acq_mag_shift),
      .cfg_acq_leak_shift(cfg_acq_leak_shift),
      .cfg_acq_confirm(cfg_acq_confirm),
      .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
      .cfg_acq_thr(cfg_acq_thr),
      .cfg_acq_timeout(cfg_acq_timeout),
      .cfg_recip_p(cfg_recip_p),
      .cfg_sfd_timeout(cfg_sfd_timeout),
      .cfg_sfd_mismatch_max(cfg_sfd_mismatch_max),
      .cfg_sfd_plus(cfg_sfd_plus),
      .cfg_sfd_corr(cfg_sfd_corr),
      .cfg_sfd_false(cfg_sfd_false),
      .cfg_fp_noise_mult(cfg_fp_noise_mult),
      .cfg_fp_peak_frac(cfg_fp_peak_frac),
      .cfg_fp_back(cfg_fp_back),
      .cfg_fp_noise_offset(cfg_fp_noise_offset),
      .cfg_fp_noise_log2(cfg_fp_noise_log2),
      .cfg_ant_delay(cfg_ant_delay),
      .cfg_fp_pnr_min(cfg_fp_pnr_min),
      .sts_key_used(sts_key_used),
      .sts_done(sts_done),
      .sts_saturated(sts_saturated),
      .sts_stale(sts_stale),
      .sts_win_valid(sts_win_valid),
      .sts_win_data(sts_win_data),
      .seq_sts_win_req(seq_sts_win_req),
      .seq_sts_win_tap(seq_sts_win_tap),
      .cfg_sts_key(cfg_sts_key),
      .cfg_sts_counter(cfg_sts_counter),
      .cfg_sts_fresh(cfg_sts_fresh),
      .cfg_sts_trk_en(cfg_sts_trk_en),
      .fpt_sts_ts(fpt_sts_ts),
      .fpt_sts_fp(fpt_sts_fp),
      .fpt_sts_pnr(fpt_sts_pnr),
      .fpt_sts_tap_i(fpt_sts_tap_i),
      .fpt_sts_tap_q(fpt_sts_tap_q),
      .fpt_sts_amp(fpt_sts_amp),
      .cfg_sts_pnr_min(cfg_sts_pnr_min),
      .cfg_sts_amp_min(cfg_sts_amp_min),
      .cfg_path_limit(cfg_path_limit),
      .fpt_mid_phase(fpt_mid_phase),
      .pld_length_valid(pld_length_valid),
      .pld_length(pld_length),
      .pld_done(pld_done),
      .pld_error(pld_error),
      .pld_error_code(pld_error_code),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .pld_rd_data(pld_rd_data),
      .pld_status(pld_status),
      .cfg_pld_trk_en(cfg_pld_trk_en),
      .cfg_pld_soft_shift(cfg_pld_soft_shift)
  );

  // Name the unit state
  logic [3:0] state;
  logic in_report;
  logic writer_write;
  logic writer_wait;

  assign state = u_seq.u_fsm.fsm_state;
  assign in_report = (state == TRN_ST_REPORT);
  assign writer_write = (u_seq.u_writer.wr_state == TRN_SEQ_WR_WRITE);
  assign writer_wait = (u_seq.u_writer.wr_state == TRN_SEQ_WR_WAIT);

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Drive APB as an APB4 host, which sees no block reset
  logic host_psel;
  logic host_penable;
  logic host_pready;
  logic host_pwrite;
  logic [TRN_APB_AW-1:0] host_paddr;
  logic [TRN_APB_DW-1:0] host_pwdata;
  logic [3:0] host_pstrb;

  always_ff @(posedge clk) begin
    host_psel <= psel;
    host_penable <= penable;
    host_pready <= pready;
    host_pwrite <= pwrite;
    host_paddr <= paddr;
    host_pwdata <= pwdata;
    host_pstrb <= pstrb;
  end

  always_comb begin
    if (init_cycle) begin
      assume (!penable);
    end else begin
      assume (!penable || psel);
      if (!host_psel) assume (!penable);
      if (host_psel && (!host_penable || !host_pready)) begin
        assume (psel && penable && pwrite == host_pwrite && paddr == host_paddr &&
                pwdata == host_pwdata && pstrb == host_pstrb);
      end
      if (host_psel && host_penable && host_pready) assume (!penable);
    end
  end

  // Answer each window request within the latency of its unit
  int unsigned pac_wait;
  int unsigned sts_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pac_wait <= 0;
      sts_wait <= 0;
    end else begin
      pac_wait <= (seq_win_req && !pac_win_valid) ? pac_wait + 1 : 0;
      sts_wait <= (seq_sts_win_req && !sts_win_valid) ? sts_wait + 1 : 0;
    end
  end

  always_comb begin
    if (rst_n && seq_win_req && pac_wait >= WindowLatency) assume (pac_win_valid);
    if (rst_n && seq_sts_win_req && sts_wait >= WindowLatency) assume (sts_win_valid);
  end

  // Follow each APB transfer from its launch
  logic xfer_open;
  logic xfer_window;
  int unsigned xfer_waits;
  logic launch;
  logic launch_window;

  assign launch = psel && !xfer_open;
  assign launch_window = launch && !pwrite && (paddr[TRN_APB_AW-1] ||
      paddr[TRN_APB_AW-1:11] == TRN_WIN_STS_BASE[TRN_APB_AW-1:11]);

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

  // Check the APB rules
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_apb_error_ready : assert (!pslverr || pready);
      a_apb_data_quiet : assert (pready || prdata == '0);
      a_apb_ready_access : assert (!pready || (psel && penable && xfer_open));
      a_apb_launch : assert (launch == u_seq.u_apb.launch);
      a_apb_no_wait : assert (!(xfer_open && !xfer_window) || pready);
      a_apb_window_waits : assert (!xfer_open || xfer_waits <= WindowWaits);
      a_apb_wait_limit : assert (!xfer_open || xfer_waits <= WaitLimit);
    end
  end

  // Hold the slave registers in step with the transfer, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_held_open : assert (xfer_open == (u_seq.u_apb.apb_ready || u_seq.u_apb.apb_waiting));
      a_held_ready : assert (!(u_seq.u_apb.apb_ready && u_seq.u_apb.apb_waiting));
      a_held_count :
      assert (!u_seq.u_apb.apb_waiting || int'(u_seq.u_apb.apb_wait_count) == int'(xfer_waits) + 1);
      a_held_window : assert (!u_seq.u_apb.apb_waiting || xfer_window);
      a_held_pre : assert (seq_win_req == (u_seq.u_apb.apb_waiting && !u_seq.u_apb.apb_sts));
      a_held_sts : assert (seq_sts_win_req == (u_seq.u_apb.apb_waiting && u_seq.u_apb.apb_sts));
      a_held_pre_wait : assert (!seq_win_req || pac_wait == xfer_waits);
      a_held_sts_wait : assert (!seq_sts_win_req || sts_wait == xfer_waits);
    end
  end

  // Check the AXI4-Stream rules
  logic out_valid;
  logic out_ready;
  logic [31:0] out_data;
  logic [3:0] out_keep;
  logic out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_ready <= 1'b0;
      out_data  <= '0;
      out_keep  <= '0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= m_axis_tvalid;
      out_ready <= m_axis_tready;
      out_data  <= m_axis_tdata;
      out_keep  <= m_axis_tkeep;
      out_last  <= m_axis_tlast;
    end
  end

  always_comb begin
    if (!rst_n) begin
      a_axis_reset : assert (!m_axis_tvalid && !pready && !pslverr && !seq_start && !seq_stop);
    end
    if (rst_n && !init_cycle && out_valid && !out_ready) begin
      a_axis_hold :
      assert (m_axis_tvalid && m_axis_tdata == out_data && m_axis_tkeep == out_keep &&
                            m_axis_tlast == out_last);
    end
  end

  // Window guards stay unused
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_no_timeout :
      assert (!(u_seq.u_apb.apb_waiting && !u_seq.u_apb.data_valid &&
                               u_seq.u_apb.apb_wait_count == TRN_SEQ_WAIT_LIMIT));
      a_no_pre_relaunch :
      assert (!(u_seq.u_apb.launch && !pwrite && u_seq.u_apb.in_pre_window &&
                                    u_seq.win_allowed && seq_win_req));
      a_no_sts_relaunch :
      assert (!(u_seq.u_apb.launch && !pwrite && u_seq.u_apb.in_sts_window &&
                                    u_seq.win_allowed && seq_sts_win_req));
    end
  end

  // Balance attempts, outcomes and packets
  logic attempt_open;
  logic report_due;
  logic writer_done;
  logic push;
  logic push_last;

  assign writer_done = u_seq.writer_done;
  assign push = u_seq.push;
  assign push_last = u_seq.push_last;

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

  always_comb begin
    if (rst_n && !init_cycle) begin
      a_start_closed : assert (!seq_start || (!attempt_open && !report_due));
      a_stop_open : assert (!seq_stop || (attempt_open && !report_due));
      a_stop_start : assert (!(seq_stop && seq_start));
      a_push_due : assert (!push || report_due);
      a_done_last : assert (writer_done == (push && push_last));
      a_running_open : assert (u_seq.running == ((attempt_open && !seq_stop) || seq_start));
      a_push_room : assert (!push || int'(u_seq.fifo_words) < Depth);
    end
  end

  // Windows and the held CIR keep to their owners
  logic win_req_q;
  logic sts_req_q;
  logic allowed_q;
  logic hold_q;
  logic done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_req_q <= 1'b0;
      sts_req_q <= 1'b0;
      allowed_q <= 1'b0;
      hold_q <= 1'b0;
      done_seen <= 1'b0;
    end else begin
      win_req_q <= seq_win_req;
      sts_req_q <= seq_sts_win_req;
      allowed_q <= !u_seq.running || seq_cir_hold;
      hold_q <= seq_cir_hold;
      if (u_seq.running && pac_done) begin
        done_seen <= 1'b1;
      end else if (seq_start) begin
        done_seen <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && !init_cycle) begin
      a_own_pre_window : assert (!(seq_win_req && !win_req_q) || allowed_q);
      a_own_sts_window : assert (!(seq_sts_win_req && !sts_req_q) || allowed_q);
      a_own_hold_rise : assert (!(seq_cir_hold && !hold_q) || (seq_stop && done_seen));
      a_own_hold_search :
      assert (!seq_cir_hold || state == TRN_ST_IDLE || state == TRN_ST_SEARCH || in_report);
    end
  end

  // Time the re-arm from the later of the outcome and the room for its report
  int unsigned rearm_age;
  int unsigned done_age;
  logic rearm_pending;

  assign rearm_pending = u_seq.u_fsm.fsm_rearm_pending && u_seq.ctrl_auto_rearm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_age <= 0;
      done_age  <= 0;
    end else begin
      rearm_age <= (rearm_pending && !u_seq.arm_go && !u_seq.u_writer.writer_wait) ? rearm_age + 1 : 0;
      done_age <= (rearm_pending && !u_seq.arm_go && !u_seq.writer_busy) ? done_age + 1 : 0;
    end
  end

  // Count the cycles from an abort until the state is idle
  int unsigned abort_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age <= 0;
    end else if (u_seq.cmd_abort && u_seq.running) begin
      abort_age <= 1;
    end else if (abort_age != 0 && u_seq.u_fsm.fsm_state != TRN_ST_IDLE) begin
      abort_age <= abort_age + 1;
    end else begin
      abort_age <= 0;
    end
  end

  always_comb begin
    if (rst_n && !init_cycle) begin
      a_rearm_bound : assert (rearm_age <= RearmLimit);
      a_rearm_tight : assert (rearm_age <= RearmTight);
      a_rearm_after_last : assert (done_age <= WindowWaits + 1);
      a_abort_bound : assert (abort_age <= AbortLimit);
      a_abort_short : assert (abort_age <= 2);
    end
  end

  // Count the cycles of the attempt for the acquisition timeout, zero in the seq_start cycle
  logic [31:0] attempt_cycles;
  logic [31:0] cycles_now;
  logic timeout_due;
  logic timeout_expected;

  assign cycles_now = seq_start ? 32'd0 : attempt_cycles;
  assign timeout_due = cfg_acq_timeout != '0 && cycles_now >= {cfg_acq_timeout, 8'd0};
  assign timeout_expected = timeout_due && state == TRN_ST_SEARCH &&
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

  // The timeout is requested from the cycle it falls due, in search, with no candidate under
  // test or with a new candidate, for every timeout value
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_acq_timeout_request : assert (u_seq.u_fsm.req_timeout == timeout_expected);
      a_held_cycles : assert (state != TRN_ST_SEARCH || cycles_now == u_seq.u_fsm.fsm_cycles);
      a_held_timeout_due :
      assert (state != TRN_ST_SEARCH || u_seq.u_fsm.fsm_timeout_due == (cfg_acq_timeout != '0 &&
                                u_seq.u_fsm.fsm_cycles > {cfg_acq_timeout, 8'd0}));
    end
  end

  // Hold the state machine and writer in step with the counts, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_held_stop : assert (seq_stop == in_report);
      a_held_start : assert (!seq_start || state == TRN_ST_SEARCH);
      a_held_state : assert (int'(state) <= int'(TRN_ST_REPORT));
      a_held_attempt : assert (attempt_open == ((u_seq.running && !seq_start) || in_report));
      a_held_due : assert (report_due == u_seq.writer_busy);
      a_held_writer_idle : assert (!u_seq.writer_busy || state == TRN_ST_IDLE);
      a_held_writer_state : assert (u_seq.u_writer.wr_state != 2'd3);
      a_held_fifo_count : assert (int'(u_seq.u_fifo.fifo_count) <= Depth);
      a_held_fifo_out : assert (u_seq.u_fifo.fifo_out_valid || u_seq.u_fifo.fifo_count <= 7'd1);
      a_held_size :
      assert (!u_seq.writer_busy || (int'(u_seq.u_writer.wr_size) >= 16 &&
                            int'(u_seq.u_writer.wr_size) <= 48 &&
                            int'(u_seq.u_writer.wr_last_index) == int'(u_seq.u_writer.wr_size) - 1));
      a_held_wait_index : assert (!writer_wait || u_seq.u_writer.wr_index == '0);
      a_held_index :
      assert (!writer_write || u_seq.u_writer.wr_index <= u_seq.u_writer.wr_last_index);
      a_held_room :
      assert (!writer_write || int'(u_seq.fifo_words) + int'(u_seq.u_writer.wr_last_index) -
                            int'(u_seq.u_writer.wr_index) + 1 <= Depth);
      a_held_pending : assert (!rearm_pending || !u_seq.running);
      a_held_pending_code :
      assert (!rearm_pending || (u_seq.report_code != TRN_OK &&
                                    u_seq.report_code != TRN_ERR_ABORTED && u_seq.report_octets == '0));
      a_held_pending_size :
      assert (!(rearm_pending && u_seq.writer_busy) || int'(u_seq.u_writer.wr_size) == 16);
      a_held_pending_report :
      assert (!(rearm_pending && in_report) || (rearm_age == 0 && u_seq.report_octets == '0));
      a_held_pending_wait : assert (!(rearm_pending && writer_wait) || rearm_age <= 1);
      a_held_pending_write :
      assert (!(rearm_pending && writer_write) ||
                                     (int'(u_seq.u_writer.wr_size) == 16 &&
                                      rearm_age <= int'(u_seq.u_writer.wr_index) + 1));
      a_held_pending_idle :
      assert (!(rearm_pending && state == TRN_ST_IDLE && !u_seq.writer_busy) ||
                                    rearm_age <= 17 + done_age);
      a_held_done_open : assert (!xfer_open || done_age <= xfer_waits + 1);
      a_held_done_closed : assert (xfer_open || done_age <= 1);
      a_held_done_seen :
      assert (!((u_seq.running && !seq_start) || in_report) ||
                                 done_seen == u_seq.u_fsm.rep_done_seen);
      a_held_abort :
      assert (abort_age <= 2 && (abort_age != 1 || in_report) &&
                             (abort_age != 2 || state == TRN_ST_IDLE));
    end
  end

`ifdef TRN_COVER
  // Steer the host to the control register and the windows, to keep the covers short
  always_comb begin
    assume (paddr == TRN_REG_CTRL || paddr == TRN_WIN_PRE_BASE || paddr == TRN_WIN_STS_BASE);
    assume (pstrb == 4'hF);
    assume (pwdata[31:10] == '0);
  end
`endif

  // Reach a re-arm, an abort, window reads with waits and while held, and a stalled stream
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_rearm : cover (u_seq.arm_go && rearm_pending);
      c_window_waits : cover (pready && xfer_window && xfer_waits == WindowWaits);
      c_stream_stall : cover (out_valid && !out_ready && m_axis_tlast);
      c_report_done : cover (writer_done && attempt_open == 1'b0);
      c_held_window : cover (seq_win_req && seq_cir_hold && u_seq.running);
      c_abort : cover (abort_age == 2 && state == TRN_ST_IDLE);
    end
  end

endmodule

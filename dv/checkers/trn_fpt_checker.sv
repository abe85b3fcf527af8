// First-path engine checker

module trn_fpt_checker #(
    parameter int TAPS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic pac_done,
    input logic run_sts_start,
    input logic eng_sts,
    input logic pac_rd_valid,
    input logic pac_rd_error,
    input logic fpt_rd_req,
    input logic [9:0] fpt_rd_tap,
    input logic fpt_done,
    input logic fpt_error,
    input logic run_sts_done,
    input logic [15:0] fpt_sts_fp,
    input logic [3:0] fpt_error_code,
    input logic [15:0] pnr_min,
    input logic [39:0] fpt_ts,
    input logic [15:0] fpt_fp,
    input logic [15:0] fpt_pnr,
    input logic [27:0] fpt_tap_i,
    input logic [27:0] fpt_tap_q,
    input logic [15:0] fpt_amp,
    input logic [4:0] state,
    input logic [10:0] cir_len,
    input logic [9:0] peak_tap,
    input logic [9:0] back,
    input logic signed [12:0] first,
    input logic signed [6:0] frac,
    input logic [3:0] log2,
    input logic [37:0] peak_mag,
    input logic [47:0] noise_sum,
    input logic [37:0] thr_peak,
    input logic run_path_start,
    input logic [7:0] run_path_tap,
    input logic run_path_done,
    input logic [37:0] run_path_mag,
    input logic [47:0] run_path_ref
);

  localparam logic [4:0] StIdle = 5'd0;
  localparam logic [4:0] StWait = 5'd1;
  localparam logic [4:0] StPeak = 5'd2;
  localparam logic [4:0] StNoiseMul = 5'd5;
  localparam logic [4:0] StPnr = 5'd8;
  localparam logic [4:0] StPath = 5'd20;
  localparam logic [4:0] StRef = 5'd21;
  localparam longint StsMagLimit = 64'd1 << 30;
  localparam int BusyLimit = 16384;
  localparam int StepLimit = 200;

  logic done_seen;
  logic cir_ready;
  logic sts_seen;
  logic sts_started;
  int unsigned busy_age;
  logic pre_open;
  int unsigned pre_reads;
  int unsigned pre_steps;
  logic path_open;
  logic [7:0] path_tap;
  int unsigned path_reads;
  int unsigned ref_reads;

  // Track the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
      cir_ready <= 1'b0;
      sts_seen <= 1'b0;
      sts_started <= 1'b0;
    end else if (seq_start) begin
      done_seen <= 1'b0;
      cir_ready <= 1'b0;
      sts_seen <= 1'b0;
      sts_started <= 1'b0;
    end else begin
      if (fpt_done || fpt_error) begin
        done_seen <= 1'b1;
      end
      if (pac_done) begin
        cir_ready <= 1'b1;
      end
      if (run_sts_done) begin
        sts_seen <= 1'b1;
      end
      if (run_sts_start && state == StIdle && !seq_stop) begin
        sts_started <= 1'b1;
      end
    end
  end

  // Count the reads and the other cycles of the preamble run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_open  <= 1'b0;
      pre_reads <= 0;
      pre_steps <= 0;
    end else if (seq_start || seq_stop) begin
      pre_open <= 1'b0;
    end else if (state == StWait && pac_done) begin
      pre_open  <= 1'b1;
      pre_reads <= 0;
      pre_steps <= 0;
    end else if (pre_open) begin
      if (fpt_done || fpt_error) pre_open <= 1'b0;
      if (fpt_rd_req && pac_rd_valid) pre_reads <= pre_reads + 1;
      if (!fpt_rd_req) pre_steps <= pre_steps + 1;
    end
  end

  // Count the reads of the path test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_open  <= 1'b0;
      path_tap   <= 8'd0;
      path_reads <= 0;
      ref_reads  <= 0;
    end else if (seq_start || seq_stop) begin
      path_open <= 1'b0;
    end else if (run_path_start && state == StIdle && eng_sts) begin
      path_open  <= 1'b1;
      path_tap   <= run_path_tap;
      path_reads <= 0;
      ref_reads  <= 0;
    end else begin
      if (run_path_done) path_open <= 1'b0;
      if (fpt_rd_req && pac_rd_valid && state == StPath) path_reads <= path_reads + 1;
      if (fpt_rd_req && pac_rd_valid && state == StRef) ref_reads <= ref_reads + 1;
    end
  end

  // Count cycles spent on one run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age <= 0;
    end else if (state == StIdle || state == StWait) begin
      busy_age <= 0;
    end else begin
      busy_age <= busy_age + 1;
    end
  end

  // Read requests
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_rd_req && !pac_rd_valid && !seq_stop && !seq_start
      |=> fpt_rd_req && $stable(
      fpt_rd_tap
  ));

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_rd_req |-> (int'(fpt_rd_tap) % TAPS) == 0 && int'(fpt_rd_tap) < int'(cir_len));

  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_rd_req |-> state != StIdle && state != StWait);

  a_error_drops_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_rd_req && pac_rd_valid && pac_rd_error |=> !fpt_rd_req ##1 state == StIdle && !fpt_rd_req);

  a_stop_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop |=> !fpt_rd_req && state == StIdle && !fpt_done && !run_sts_done);

  // STS run after the preamble run, on the sequence window only
  a_sts_after_preamble :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_sts_start && !seq_stop && !seq_start |-> done_seen && !fpt_error && state == StIdle);

  a_sts_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sts && state != StIdle |-> sts_started && !(fpt_done || fpt_error));

  a_sts_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_sts_done |-> eng_sts && !sts_seen && int'(fpt_sts_fp) < 64 * int'(cir_len));

  a_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_rd_req |-> $stable(eng_sts));

  a_sts_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) run_sts_done |=> !run_sts_done);

  // Done pulse
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |=> !fpt_done);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |-> !done_seen && cir_ready && !eng_sts);

  // Quality error in place of the done pulse
  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_error |=> !fpt_error);

  a_error_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(fpt_error && fpt_done));

  a_error_once :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_error |-> !done_seen && cir_ready);

  a_error_quality :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_error |-> fpt_error_code == 4'd11 && fpt_pnr < pnr_min);

  a_done_quality :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |-> fpt_pnr >= pnr_min);

  a_results_held :
  assert property (@(posedge clk) disable iff (!rst_n) !fpt_done && !fpt_error && !$past(
      seq_start
  ) |-> $stable(
      {fpt_ts, fpt_fp, fpt_pnr, fpt_tap_i, fpt_tap_q, fpt_amp}
  ));

  a_results_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_start && !seq_stop
      |=> fpt_ts == 0 && fpt_fp == 0 && fpt_pnr == 0 && fpt_amp == 0);

  // Result ranges
  a_fraction_range :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |-> frac >= -32 && frac <= 32);

  a_first_path_window :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |-> first <= $signed(
      {3'b000, peak_tap}
  ) && first >= $signed(
      {3'b000, peak_tap}
  ) - $signed(
      {3'b000, back}
  ) && int'(back) < int'(cir_len));

  a_first_path_range :
  assert property (@(posedge clk) disable iff (!rst_n) fpt_done |-> int'(fpt_fp) < 64 * int'(cir_len));

  // Magnitude widths
  a_noise_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StNoiseMul |-> longint'(noise_sum) <= (longint'(peak_mag) << log2));

  a_peak_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) state == StPnr |-> thr_peak <= peak_mag);

  a_sts_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sts && state > StPeak |-> longint'(peak_mag) < StsMagLimit &&
      (state < StNoiseMul || longint'(noise_sum) < (StsMagLimit << 6)));

  // Path test reads, only after the STS run, the two path taps and then eight reference pairs
  a_path_after_sts :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_path_start && state == StIdle && !seq_stop && !seq_start |-> eng_sts && sts_seen &&
      run_path_tap != 8'd255);

  a_path_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StPath || state == StRef |-> eng_sts && sts_seen);

  a_path_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_path_done |-> path_open && path_reads == (path_tap[2:0] == 3'd7 ? 2 : 1) &&
      ref_reads == (path_tap[2:0] == 3'd7 ? 16 : 8) && longint'(run_path_mag) < StsMagLimit &&
      longint'(run_path_ref) < (StsMagLimit << 4));

  a_path_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) run_path_done |=> !run_path_done);

  // Bound of the preamble run, in reads and in cycles without a request
  a_preamble_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_open && (fpt_done || fpt_error) |-> pre_steps < StepLimit &&
      pre_reads <= int'(cir_len) / 8 + (1 << log2) / 8 + int'(back) / 8 + 5);

  // Progress
  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_age < BusyLimit);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) fpt_done);
  cover property (@(posedge clk) disable iff (!rst_n) fpt_error);
  c_first_negative :
  cover property (@(posedge clk) disable iff (!rst_n) fpt_done && first < 0);
  c_fraction_limit :
  cover property (@(posedge clk) disable iff (!rst_n) fpt_done && (frac == 32 || frac == -32));
  c_sts_done :
  cover property (@(posedge clk) disable iff (!rst_n) run_sts_done);
  c_path_done :
  cover property (@(posedge clk) disable iff (!rst_n) run_path_done);
  c_path_split :
  cover property (@(posedge clk) disable iff (!rst_n) run_path_done && path_tap[2:0] == 3'd7);
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) fpt_rd_req && pac_rd_valid && pac_rd_error);

endmodule

bind trn_fpt_engine trn_fpt_checker #(
    .TAPS(TAPS)
) u_fpt_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .pac_done(pac_done),
    .run_sts_start(run_sts_start),
    .eng_sts(eng_sts),
    .pac_rd_valid(eng_rd_valid),
    .pac_rd_error(eng_rd_error),
    .fpt_rd_req(eng_rd_req),
    .fpt_rd_tap(eng_rd_tap),
    .fpt_done(fpt_pre_valid),
    .fpt_error(fpt_error),
    .run_sts_done(run_sts_done),
    .fpt_sts_fp(fpt_sts_fp),
    .fpt_error_code(fpt_error_code),
    .pnr_min(pnr_min_r),
    .fpt_ts(fpt_ts),
    .fpt_fp(fpt_fp),
    .fpt_pnr(fpt_pnr),
    .fpt_tap_i(fpt_tap_i),
    .fpt_tap_q(fpt_tap_q),
    .fpt_amp(fpt_amp),
    .state(state_r),
    .cir_len(len_r),
    .peak_tap(peak_tap_r),
    .back(back_r),
    .first(first_r),
    .frac(frac_r),
    .log2(log2_r),
    .peak_mag(peak_mag_r),
    .noise_sum(noise_sum_r),
    .thr_peak(thr_peak_r),
    .run_path_start(run_path_start),
    .run_path_tap(run_path_tap),
    .run_path_done(run_path_done),
    .run_path_mag(run_path_mag),
    .run_path_ref(run_path_ref)
);

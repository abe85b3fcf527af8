// First-path results

module trn_fpt_result (
    clk,
    rst_n,
    res_clear,
    res_publish,
    res_sts,
    cir_len,
    pnr_min,
    stamp_base,
    stamp_fine,
    fine_pos,
    pnr,
    amp,
    drift,
    tap_i,
    tap_q,
    fpt_pre_valid,
    fpt_error,
    fpt_error_code,
    fpt_ts,
    fpt_fp,
    fpt_pnr,
    fpt_tap_i,
    fpt_tap_q,
    fpt_amp,
    fpt_drift,
    run_sts_done,
    fpt_sts_ts,
    fpt_sts_fp,
    fpt_sts_pnr,
    fpt_sts_tap_i,
    fpt_sts_tap_q,
    fpt_sts_amp
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"

  parameter integer TAP_W = TRN_FPT_TAP_W;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer TIME_W = TRN_TIME_W;
  localparam integer FP_W = TRN_FPT_FP_W;
  localparam integer OFFSET_W = POS_W + TRN_FPT_FRAC_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire res_clear;
  input wire res_publish;
  input wire res_sts;
  input wire [TAP_W-1:0] cir_len;
  input wire [TRN_FPT_PNR_W-1:0] pnr_min;
  input wire [TIME_W-1:0] stamp_base;
  input signed [OFFSET_W-1:0] stamp_fine;
  input signed [OFFSET_W-1:0] fine_pos;
  input wire [TRN_FPT_PNR_W-1:0] pnr;
  input wire [TRN_FPT_AMP_W-1:0] amp;
  input wire [TRN_FPT_DRIFT_W-1:0] drift;
  input wire [TRN_CIR_W-1:0] tap_i;
  input wire [TRN_CIR_W-1:0] tap_q;
  output reg fpt_pre_valid;
  output reg fpt_error;
  output reg [TRN_CODE_W-1:0] fpt_error_code;
  output reg [TIME_W-1:0] fpt_ts;
  output reg [FP_W-1:0] fpt_fp;
  output reg [TRN_FPT_PNR_W-1:0] fpt_pnr;
  output reg [TRN_CIR_W-1:0] fpt_tap_i;
  output reg [TRN_CIR_W-1:0] fpt_tap_q;
  output reg [TRN_FPT_AMP_W-1:0] fpt_amp;
  output reg [TRN_FPT_DRIFT_W-1:0] fpt_drift;
  output reg run_sts_done;
  output reg [TIME_W-1:0] fpt_sts_ts;
  output reg [FP_W-1:0] fpt_sts_fp;
  output reg [TRN_FPT_PNR_W-1:0] fpt_sts_pnr;
  output reg [TRN_STS_ACC_W-1:0] fpt_sts_tap_i;
  output reg [TRN_STS_ACC_W-1:0] fpt_sts_tap_q;
  output reg [TRN_FPT_AMP_W-1:0] fpt_sts_amp;

  wire [TIME_W-1:0] stamp;
  wire [  FP_W-1:0] len_fine;
  wire [  FP_W-1:0] first_path;

  // Timestamp and first path modulo 64P
  assign stamp = stamp_base + {{(TIME_W - OFFSET_W) {stamp_fine[OFFSET_W-1]}}, stamp_fine};
  assign len_fine = {cir_len, {TRN_FPT_FRAC_BITS{1'b0}}};
  assign first_path = fine_pos[OFFSET_W-1] ? fine_pos[FP_W-1:0] + len_fine : fine_pos[FP_W-1:0];

  // Clear every result
  task clear_results;
    begin
      fpt_ts <= {TIME_W{1'b0}};
      fpt_fp <= {FP_W{1'b0}};
      fpt_pnr <= {TRN_FPT_PNR_W{1'b0}};
      fpt_tap_i <= {TRN_CIR_W{1'b0}};
      fpt_tap_q <= {TRN_CIR_W{1'b0}};
      fpt_amp <= {TRN_FPT_AMP_W{1'b0}};
      fpt_drift <= {TRN_FPT_DRIFT_W{1'b0}};
      fpt_sts_ts <= {TIME_W{1'b0}};
      fpt_sts_fp <= {FP_W{1'b0}};
      fpt_sts_pnr <= {TRN_FPT_PNR_W{1'b0}};
      fpt_sts_tap_i <= {TRN_STS_ACC_W{1'b0}};
      fpt_sts_tap_q <= {TRN_STS_ACC_W{1'b0}};
      fpt_sts_amp <= {TRN_FPT_AMP_W{1'b0}};
    end
  endtask

  // Publish the results of a run with its done pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_results;
      fpt_pre_valid <= 1'b0;
      fpt_error <= 1'b0;
      fpt_error_code <= TRN_OK;
      run_sts_done <= 1'b0;
    end else begin
      fpt_pre_valid <= 1'b0;
      fpt_error <= 1'b0;
      run_sts_done <= 1'b0;
      if (res_clear) begin
        clear_results;
      end else if (res_publish && res_sts) begin
        fpt_sts_ts <= stamp;
        fpt_sts_fp <= first_path;
        fpt_sts_pnr <= pnr;
        fpt_sts_tap_i <= tap_i[TRN_STS_ACC_W-1:0];
        fpt_sts_tap_q <= tap_q[TRN_STS_ACC_W-1:0];
        fpt_sts_amp <= amp;
        run_sts_done <= 1'b1;
      end else if (res_publish) begin
        fpt_ts <= stamp;
        fpt_fp <= first_path;
        fpt_pnr <= pnr;
        fpt_tap_i <= tap_i;
        fpt_tap_q <= tap_q;
        fpt_amp <= amp;
        fpt_drift <= drift;
        if (pnr < pnr_min) begin
          fpt_error <= 1'b1;
          fpt_error_code <= TRN_ERR_PRE_QUALITY;
        end else begin
          fpt_pre_valid <= 1'b1;
        end
      end
    end
  end

endmodule

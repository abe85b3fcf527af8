// Search threshold

module trn_acq_thresh (
    clk,
    rst_n,
    clear,
    start,
    pass_sum,
    pass_number,
    cfg_acq_thr,
    cfg_acq_win,
    cfg_acq_leak_shift,
    cfg_recip_p,
    thr_value,
    thr_pass,
    thr_valid
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_acq_defs.vh"

  localparam integer RECIP_W = 18;
  localparam integer MEAN_PRODUCT_W = ACQ_PSUM_W + RECIP_W;
  localparam integer THR_PRODUCT_W = ACQ_MEAN_W + ACQ_GAIN_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [ACQ_PSUM_W-1:0] pass_sum;
  input wire [ACQ_PASS_W-1:0] pass_number;
  input wire [11:0] cfg_acq_thr;
  input wire [TRN_ACQ_WIN_W-1:0] cfg_acq_win;
  input wire [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  input wire [RECIP_W-1:0] cfg_recip_p;
  output reg [ACQ_THRV_W-1:0] thr_value;
  output reg [ACQ_PASS_W-1:0] thr_pass;
  output reg thr_valid;

  reg [ACQ_GAIN0_W-1:0] base_gain;
  reg [ACQ_GAIN_W-1:0] pass_gain;
  reg [ACQ_PASS_W-1:0] target_pass;
  wire [ACQ_PASS_W-1:0] next_pass;
  wire [ACQ_RHO_W-1:0] rho;
  wire [TRN_ACQ_WIN_W:0] window_length;
  wire mean_done;
  wire [ACQ_MEAN_W-1:0] mean;
  wire [ACQ_MEAN_W-1:0] mean_floored;
  // Floor shifts drop the low product bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEAN_PRODUCT_W-1:0] mean_product;
  wire [THR_PRODUCT_W-1:0] thr_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire thr_done;

  // Threshold factor times window length, fixed for the attempt
  assign window_length = {1'b0, cfg_acq_win} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_gain <= {ACQ_GAIN0_W{1'b0}};
    end else begin
      base_gain <= cfg_acq_thr * window_length;
    end
  end

  // Growth factor of the pass that follows
  assign next_pass = (pass_number == {ACQ_PASS_W{1'b1}}) ? pass_number : pass_number + 1'b1;

  trn_acq_rho_rom rho_rom (
      .leak_shift (cfg_acq_leak_shift),
      .pass_number(next_pass),
      .rho        (rho)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_gain   <= {ACQ_GAIN_W{1'b0}};
      target_pass <= {ACQ_PASS_W{1'b0}};
    end else if (start) begin
      pass_gain   <= base_gain * rho;
      target_pass <= next_pass;
    end
  end

  // Mean of the ended pass
  trn_acq_mul_iter #(
      .A_W(ACQ_PSUM_W),
      .B_W(RECIP_W)
  ) mean_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .a      (pass_sum),
      .b      (cfg_recip_p),
      .done   (mean_done),
      .product(mean_product)
  );

  // Floor the pass mean at 4
  assign mean = mean_product[MEAN_PRODUCT_W-1:ACQ_MEAN_SHIFT];
  assign mean_floored = (mean < ACQ_MEAN_FLOOR) ? ACQ_MEAN_FLOOR : mean;

  // Scale the mean by the gain
  trn_acq_mul_iter #(
      .A_W(ACQ_MEAN_W),
      .B_W(ACQ_GAIN_W)
  ) thr_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (mean_done),
      .a      (mean_floored),
      .b      (pass_gain),
      .done   (thr_done),
      .product(thr_product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_value <= {ACQ_THRV_W{1'b0}};
      thr_pass  <= {ACQ_PASS_W{1'b0}};
      thr_valid <= 1'b0;
    end else if (clear) begin
      thr_valid <= 1'b0;
    end else if (thr_done) begin
      thr_value <= thr_product[THR_PRODUCT_W-1:ACQ_THR_SHIFT];
      thr_pass  <= target_pass;
      thr_valid <= 1'b1;
    end
  end

endmodule

// Search threshold

module trn_acq_thresh (
    clk,
    rst_n,
    clear,
    start,
    pass_sum,
    pass_number,
    cfg_acq_thr,
    cfg_acq_leak_shift,
    cfg_recip_p,
    floor_value,
    floor_pass,
    floor_valid,
    floor_done,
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
  input wire [TRN_ACQ_LEAK_W-1:0] cfg_acq_leak_shift;
  input wire [RECIP_W-1:0] cfg_recip_p;
  output reg [ACQ_MEAN_W-1:0] floor_value;
  output reg [ACQ_PASS_W-1:0] floor_pass;
  output reg floor_valid;
  output reg floor_done;
  output reg [ACQ_THRV_W-1:0] thr_value;
  output reg [ACQ_PASS_W-1:0] thr_pass;
  output reg thr_valid;

  reg [ACQ_GAIN_W-1:0] pass_gain;
  reg [ACQ_PASS_W-1:0] target_pass;
  reg [ACQ_PASS_W-1:0] source_pass;
  wire [ACQ_PASS_W-1:0] next_pass;
  wire [ACQ_FACTOR_W-1:0] factor;
  // The table keeps the product below 2^27
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACQ_FACTOR_W+11:0] gain_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mean_done;
  wire [ACQ_MEAN_W-1:0] mean;
  wire [ACQ_MEAN_W-1:0] mean_floored;
  // Floor shifts drop the low product bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEAN_PRODUCT_W-1:0] mean_product;
  wire [THR_PRODUCT_W-1:0] thr_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire thr_done;

  // Table factor of the pass that follows
  assign next_pass = (pass_number == {ACQ_PASS_W{1'b1}}) ? pass_number : pass_number + 1'b1;

  trn_acq_thr_rom thr_rom (
      .leak_shift (cfg_acq_leak_shift),
      .pass_number(next_pass),
      .factor     (factor)
  );

  assign gain_product = cfg_acq_thr * factor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_gain   <= {ACQ_GAIN_W{1'b0}};
      target_pass <= {ACQ_PASS_W{1'b0}};
      source_pass <= {ACQ_PASS_W{1'b0}};
    end else if (start) begin
      pass_gain   <= gain_product[ACQ_GAIN_W-1:0];
      target_pass <= next_pass;
      source_pass <= pass_number;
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

  // Limit the floor from below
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

  // Hand the floor to the clip of the detector
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_value <= {ACQ_MEAN_W{1'b0}};
      floor_pass  <= {ACQ_PASS_W{1'b0}};
      floor_valid <= 1'b0;
      floor_done  <= 1'b0;
    end else if (clear) begin
      floor_valid <= 1'b0;
      floor_done  <= 1'b0;
    end else begin
      floor_done <= mean_done;
      if (mean_done) begin
        floor_value <= mean_floored;
        floor_pass  <= source_pass;
        floor_valid <= 1'b1;
      end
    end
  end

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

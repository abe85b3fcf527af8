// Matched filter for one lane and rail

module trn_acq_mf_rail (
    clk,
    taps,
    coef_en_q0,
    coef_neg_q0,
    coef_en_q1,
    coef_neg_q1,
    coef_en_q2,
    coef_neg_q2,
    coef_en_q3,
    coef_neg_q3,
    offsets,
    quarters_s2,
    mf_s3
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  input wire clk;
  input wire [ACQ_TAPS*TRN_SMP_W-1:0] taps;
  input wire [ACQ_Q0_TAPS-1:0] coef_en_q0;
  input wire [ACQ_Q0_TAPS-1:0] coef_neg_q0;
  input wire [ACQ_Q1_TAPS-1:0] coef_en_q1;
  input wire [ACQ_Q1_TAPS-1:0] coef_neg_q1;
  input wire [ACQ_Q2_TAPS-1:0] coef_en_q2;
  input wire [ACQ_Q2_TAPS-1:0] coef_neg_q2;
  input wire [ACQ_Q3_TAPS-1:0] coef_en_q3;
  input wire [ACQ_Q3_TAPS-1:0] coef_neg_q3;
  input wire [ACQ_QUARTERS*TRN_QSUM_W-1:0] offsets;
  output wire [ACQ_QUARTERS*TRN_QSUM_W-1:0] quarters_s2;
  output reg [TRN_MF_W-1:0] mf_s3;

  wire [TRN_QSUM_W-1:0] filter_sum;
  wire [TRN_QSUM_W-1:0] filter_carry;

  // Quarter trees over their own tap ranges
  trn_acq_quarter #(
      .LO(ACQ_Q0_LO),
      .HI(ACQ_Q0_HI)
  ) quarter0 (
      .clk       (clk),
      .taps      (taps[ACQ_Q0_LO*TRN_SMP_W+:ACQ_Q0_TAPS*TRN_SMP_W]),
      .coef_en   (coef_en_q0),
      .coef_neg  (coef_neg_q0),
      .offset    (offsets[0*TRN_QSUM_W+:TRN_QSUM_W]),
      .quarter_s2(quarters_s2[0*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_quarter #(
      .LO(ACQ_Q1_LO),
      .HI(ACQ_Q1_HI)
  ) quarter1 (
      .clk       (clk),
      .taps      (taps[ACQ_Q1_LO*TRN_SMP_W+:ACQ_Q1_TAPS*TRN_SMP_W]),
      .coef_en   (coef_en_q1),
      .coef_neg  (coef_neg_q1),
      .offset    (offsets[1*TRN_QSUM_W+:TRN_QSUM_W]),
      .quarter_s2(quarters_s2[1*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_quarter #(
      .LO(ACQ_Q2_LO),
      .HI(ACQ_Q2_HI)
  ) quarter2 (
      .clk       (clk),
      .taps      (taps[ACQ_Q2_LO*TRN_SMP_W+:ACQ_Q2_TAPS*TRN_SMP_W]),
      .coef_en   (coef_en_q2),
      .coef_neg  (coef_neg_q2),
      .offset    (offsets[2*TRN_QSUM_W+:TRN_QSUM_W]),
      .quarter_s2(quarters_s2[2*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_quarter #(
      .LO(ACQ_Q3_LO),
      .HI(ACQ_Q3_HI)
  ) quarter3 (
      .clk       (clk),
      .taps      (taps[ACQ_Q3_LO*TRN_SMP_W+:ACQ_Q3_TAPS*TRN_SMP_W]),
      .coef_en   (coef_en_q3),
      .coef_neg  (coef_neg_q3),
      .offset    (offsets[3*TRN_QSUM_W+:TRN_QSUM_W]),
      .quarter_s2(quarters_s2[3*TRN_QSUM_W+:TRN_QSUM_W])
  );

  // Add the four quarters
  trn_acq_csa_tree #(
      .COUNT(ACQ_QUARTERS),
      .WIDTH(TRN_QSUM_W)
  ) filter_tree (
      .operands(quarters_s2),
      .sum     (filter_sum),
      .carry   (filter_carry)
  );

  always @(posedge clk) begin
    mf_s3 <= filter_sum + filter_carry;
  end

endmodule

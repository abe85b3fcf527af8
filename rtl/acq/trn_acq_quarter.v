// Matched filter quarter tree

module trn_acq_quarter #(
    parameter integer LO = 0,
    parameter integer HI = 30
) (
    clk,
    taps,
    coef_en,
    coef_neg,
    offset,
    quarter_s2
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  localparam integer TAPS = HI - LO + 1;
  localparam integer FIRST_BLOCK = LO / ACQ_BLOCK;
  localparam integer LAST_BLOCK = HI / ACQ_BLOCK;
  localparam integer BLOCKS = LAST_BLOCK - FIRST_BLOCK + 1;

  input wire clk;
  input wire [TAPS*TRN_SMP_W-1:0] taps;
  input wire [TAPS-1:0] coef_en;
  input wire [TAPS-1:0] coef_neg;
  input wire [TRN_QSUM_W-1:0] offset;
  output reg [TRN_QSUM_W-1:0] quarter_s2;

  wire [TAPS*TRN_SMP_W-1:0] operand;
  wire [BLOCKS*ACQ_BSUM_W-1:0] block_sum;
  reg [BLOCKS*ACQ_BSUM_W-1:0] block_s1;
  wire [(BLOCKS+1)*TRN_QSUM_W-1:0] quarter_operand;
  wire [TRN_QSUM_W-1:0] quarter_sum;
  wire [TRN_QSUM_W-1:0] quarter_carry;

  genvar tap;
  genvar block;

  // Select sample, complement or zero, then flip the sign bit
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire [TRN_SMP_W-1:0] selected;
      assign selected = (taps[tap*TRN_SMP_W+:TRN_SMP_W] ^ {TRN_SMP_W{coef_neg[tap]}}) &
          {TRN_SMP_W{coef_en[tap]}};
      assign operand[tap*TRN_SMP_W+:TRN_SMP_W] = {~selected[TRN_SMP_W-1], selected[TRN_SMP_W-2:0]};
    end
  endgenerate

  // Sum blocks of eight taps
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      localparam integer BLOCK_LO = ((FIRST_BLOCK + block) * ACQ_BLOCK > LO) ?
          (FIRST_BLOCK + block) * ACQ_BLOCK : LO;
      localparam integer BLOCK_HI = ((FIRST_BLOCK + block) * ACQ_BLOCK + ACQ_BLOCK - 1 < HI) ?
          (FIRST_BLOCK + block) * ACQ_BLOCK + ACQ_BLOCK - 1 : HI;
      localparam integer COUNT = BLOCK_HI - BLOCK_LO + 1;

      wire [COUNT*ACQ_BSUM_W-1:0] block_operand;
      wire [ACQ_BSUM_W-1:0] block_carry_save;
      wire [ACQ_BSUM_W-1:0] block_carry;

      for (tap = 0; tap < COUNT; tap = tap + 1) begin : g_widen
        assign block_operand[tap*ACQ_BSUM_W+:ACQ_BSUM_W] = {
          {(ACQ_BSUM_W - TRN_SMP_W) {1'b0}}, operand[(BLOCK_LO-LO+tap)*TRN_SMP_W+:TRN_SMP_W]
        };
      end

      trn_acq_csa_tree #(
          .COUNT(COUNT),
          .WIDTH(ACQ_BSUM_W)
      ) tree (
          .operands(block_operand),
          .sum     (block_carry_save),
          .carry   (block_carry)
      );

      assign block_sum[block*ACQ_BSUM_W+:ACQ_BSUM_W] = block_carry_save + block_carry;

      assign quarter_operand[block*TRN_QSUM_W+:TRN_QSUM_W] = {
        {(TRN_QSUM_W - ACQ_BSUM_W) {1'b0}}, block_s1[block*ACQ_BSUM_W+:ACQ_BSUM_W]
      };
    end
  endgenerate

  // Register block sums
  always @(posedge clk) begin
    block_s1 <= block_sum;
  end

  // Add blocks and the offset of the quarter
  assign quarter_operand[BLOCKS*TRN_QSUM_W+:TRN_QSUM_W] = offset;

  trn_acq_csa_tree #(
      .COUNT(BLOCKS + 1),
      .WIDTH(TRN_QSUM_W)
  ) quarter_tree (
      .operands(quarter_operand),
      .sum     (quarter_sum),
      .carry   (quarter_carry)
  );

  always @(posedge clk) begin
    quarter_s2 <= quarter_sum + quarter_carry;
  end

endmodule

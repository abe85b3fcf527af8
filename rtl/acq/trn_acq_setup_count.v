// Coefficient sign count

module trn_acq_setup_count #(
    parameter integer TAPS = 31
) (
    bits,
    total
);

  `include "trn_defs.vh"

  input wire [TAPS-1:0] bits;
  output wire [TRN_QSUM_W-1:0] total;

  wire [TAPS*TRN_QSUM_W-1:0] operands;
  wire [TRN_QSUM_W-1:0] count_sum;
  wire [TRN_QSUM_W-1:0] count_carry;

  genvar tap;

  // Widen every bit to an operand
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_bit
      assign operands[tap*TRN_QSUM_W+:TRN_QSUM_W] = {{(TRN_QSUM_W - 1) {1'b0}}, bits[tap]};
    end
  endgenerate

  trn_acq_csa_tree #(
      .COUNT(TAPS),
      .WIDTH(TRN_QSUM_W)
  ) tree (
      .operands(operands),
      .sum     (count_sum),
      .carry   (count_carry)
  );

  assign total = count_sum + count_carry;

endmodule

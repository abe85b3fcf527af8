// Viterbi add-compare-select unit

module trn_pld_vit_acs (
    acs_metric_zero,
    acs_metric_one,
    acs_branch_zero,
    acs_branch_one,
    acs_metric_next,
    acs_decision
);

  `include "trn_pld_defs.vh"

  input wire [TRN_PLD_METRIC_W-1:0] acs_metric_zero;
  input wire [TRN_PLD_METRIC_W-1:0] acs_metric_one;
  input wire [TRN_PLD_BRANCH_W-1:0] acs_branch_zero;
  input wire [TRN_PLD_BRANCH_W-1:0] acs_branch_one;
  output wire [TRN_PLD_METRIC_W-1:0] acs_metric_next;
  output wire acs_decision;

  wire [TRN_PLD_METRIC_W-1:0] candidate_zero;
  wire [TRN_PLD_METRIC_W-1:0] candidate_one;
  wire [TRN_PLD_METRIC_W-1:0] difference;

  // Add the branch metrics
  assign candidate_zero = acs_metric_zero + {{(TRN_PLD_METRIC_W - TRN_PLD_BRANCH_W) {1'b0}}, acs_branch_zero};
  assign candidate_one = acs_metric_one + {{(TRN_PLD_METRIC_W - TRN_PLD_BRANCH_W) {1'b0}}, acs_branch_one};

  // Compare modulo 2^W, a tie keeps the zero branch
  assign difference = candidate_one - candidate_zero;
  assign acs_decision = difference[TRN_PLD_METRIC_W-1];

  // Select the survivor
  assign acs_metric_next = acs_decision ? candidate_one : candidate_zero;

endmodule

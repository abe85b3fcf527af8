// Viterbi branch metrics and ACS array

module trn_pld_vit_metric (
    clk,
    rst_n,
    metric_clear,
    metric_valid_s0,
    metric_step_s0,
    metric_soft_a_s0,
    metric_soft_b_s0,
    metric_valid_s2,
    metric_step_s2,
    metric_path_s2,
    metric_decision_s2
);

  `include "trn_pld_defs.vh"

  localparam integer PATH_W = TRN_PLD_STATES * TRN_PLD_METRIC_W;
  localparam integer HALF_STATES = TRN_PLD_STATES / 2;
  localparam [TRN_PLD_METRIC_W-1:0] INIT_OTHER = TRN_PLD_METRIC_INIT[TRN_PLD_METRIC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire metric_clear;
  input wire metric_valid_s0;
  input wire [TRN_PLD_STEP_W-1:0] metric_step_s0;
  input wire [TRN_PLD_SOFT_W-1:0] metric_soft_a_s0;
  input wire [TRN_PLD_SOFT_W-1:0] metric_soft_b_s0;
  output reg metric_valid_s2;
  output reg [TRN_PLD_STEP_W-1:0] metric_step_s2;
  output reg [PATH_W-1:0] metric_path_s2;
  output reg [TRN_PLD_STATES-1:0] metric_decision_s2;

  reg valid_s1;
  reg [TRN_PLD_STEP_W-1:0] step_s1;
  reg [TRN_PLD_BRANCHES*TRN_PLD_BRANCH_W-1:0] branch_s1;

  wire [TRN_PLD_SOFT_W-1:0] cost_one_a;
  wire [TRN_PLD_SOFT_W-1:0] cost_one_b;
  wire [TRN_PLD_SOFT_W-1:0] cost_zero_a;
  wire [TRN_PLD_SOFT_W-1:0] cost_zero_b;
  wire [PATH_W-1:0] path_next;
  wire [TRN_PLD_STATES-1:0] decision_next;
  wire [PATH_W-1:0] path_init;

  // Find the code bits {a, b} of the zero branch into a state
  function integer branch_code;
    input [TRN_PLD_STATE_W-1:0] target;
    reg [TRN_PLD_K-1:0] register;
    begin
      register = {target, 1'b0};
      branch_code = 2 * (^(register & TRN_PLD_GEN_A)) + (^(register & TRN_PLD_GEN_B));
    end
  endfunction

  // Cost a coded 1 as y + 8 and a coded 0 as 7 - y
  assign cost_one_a  = metric_soft_a_s0 ^ TRN_PLD_SOFT_OFFSET;
  assign cost_one_b  = metric_soft_b_s0 ^ TRN_PLD_SOFT_OFFSET;
  assign cost_zero_a = ~cost_one_a;
  assign cost_zero_b = ~cost_one_b;

  // Register the four branch metrics, indexed by {a, b}
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= metric_valid_s0 && !metric_clear;
    end
  end

  always @(posedge clk) begin
    if (metric_valid_s0) begin
      step_s1 <= metric_step_s0;
      branch_s1[0*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W] <= {1'b0, cost_zero_a} + {1'b0, cost_zero_b};
      branch_s1[1*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W] <= {1'b0, cost_zero_a} + {1'b0, cost_one_b};
      branch_s1[2*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W] <= {1'b0, cost_one_a} + {1'b0, cost_zero_b};
      branch_s1[3*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W] <= {1'b0, cost_one_a} + {1'b0, cost_one_b};
    end
  end

  // Place one ACS unit per state
  genvar state;
  generate
    for (state = 0; state < TRN_PLD_STATES; state = state + 1) begin : g_acs
      localparam [TRN_PLD_STATE_W-1:0] STATE = state;
      localparam integer ZERO = 2 * (state % HALF_STATES);
      localparam integer CODE = branch_code(STATE);
      localparam integer CODE_ONE = TRN_PLD_BRANCHES - 1 - CODE;

      trn_pld_vit_acs u_acs (
          .acs_metric_zero(metric_path_s2[ZERO*TRN_PLD_METRIC_W+:TRN_PLD_METRIC_W]),
          .acs_metric_one (metric_path_s2[(ZERO+1)*TRN_PLD_METRIC_W+:TRN_PLD_METRIC_W]),
          .acs_branch_zero(branch_s1[CODE*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W]),
          .acs_branch_one (branch_s1[CODE_ONE*TRN_PLD_BRANCH_W+:TRN_PLD_BRANCH_W]),
          .acs_metric_next(path_next[state*TRN_PLD_METRIC_W+:TRN_PLD_METRIC_W]),
          .acs_decision   (decision_next[state])
      );

      assign path_init[state*TRN_PLD_METRIC_W+:TRN_PLD_METRIC_W] =
          (state == 0) ? {TRN_PLD_METRIC_W{1'b0}} : INIT_OTHER;
    end
  endgenerate

  // Update the path metrics, one trellis step per valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_valid_s2 <= 1'b0;
      metric_path_s2  <= path_init;
    end else if (metric_clear) begin
      metric_valid_s2 <= 1'b0;
      metric_path_s2  <= path_init;
    end else begin
      metric_valid_s2 <= valid_s1;
      if (valid_s1) begin
        metric_path_s2 <= path_next;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      metric_step_s2 <= step_s1;
      metric_decision_s2 <= decision_next;
    end
  end

endmodule

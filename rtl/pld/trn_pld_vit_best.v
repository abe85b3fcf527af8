// Viterbi best-state search

module trn_pld_vit_best (
    clk,
    rst_n,
    best_clear,
    best_valid_s2,
    best_step_s2,
    best_path_s2,
    best_busy,
    best_valid_s5,
    best_step_s5,
    best_state_s5
);

  `include "trn_pld_defs.vh"

  localparam integer PATH_W = TRN_PLD_STATES * TRN_PLD_METRIC_W;
  localparam integer ENTRY_W = TRN_PLD_METRIC_W + TRN_PLD_STATE_W;
  localparam integer GROUP = 4;
  localparam integer WIDTH_S3 = TRN_PLD_STATES / GROUP;
  localparam integer WIDTH_S4 = WIDTH_S3 / GROUP;

  input wire clk;
  input wire rst_n;
  input wire best_clear;
  input wire best_valid_s2;
  input wire [TRN_PLD_STEP_W-1:0] best_step_s2;
  input wire [PATH_W-1:0] best_path_s2;
  output wire best_busy;
  output reg best_valid_s5;
  output reg [TRN_PLD_STEP_W-1:0] best_step_s5;
  output reg [TRN_PLD_STATE_W-1:0] best_state_s5;

  reg valid_s3;
  reg valid_s4;
  reg [TRN_PLD_STEP_W-1:0] step_s3;
  reg [TRN_PLD_STEP_W-1:0] step_s4;
  reg [WIDTH_S3*ENTRY_W-1:0] entry_s3;
  reg [WIDTH_S4*ENTRY_W-1:0] entry_s4;

  wire [TRN_PLD_STATES*ENTRY_W-1:0] entry_s2;
  wire [WIDTH_S3*ENTRY_W-1:0] group_s2;
  wire [WIDTH_S4*ENTRY_W-1:0] group_s3;
  wire [ENTRY_W-1:0] pair_low_s4;
  wire [ENTRY_W-1:0] pair_high_s4;
  wire [TRN_PLD_METRIC_W-1:0] pair_difference_s4;
  wire [TRN_PLD_STATE_W-1:0] group_s4;

  // Keep the left entry unless the right metric is smaller modulo 2^W
  function [ENTRY_W-1:0] pick;
    input [ENTRY_W-1:0] left;
    input [ENTRY_W-1:0] right;
    reg [TRN_PLD_METRIC_W-1:0] difference;
    begin
      difference = right[ENTRY_W-1-:TRN_PLD_METRIC_W] - left[ENTRY_W-1-:TRN_PLD_METRIC_W];
      pick = difference[TRN_PLD_METRIC_W-1] ? right : left;
    end
  endfunction

  // Reduce four entries in two levels
  function [ENTRY_W-1:0] pick_four;
    input [GROUP*ENTRY_W-1:0] entries;
    reg [ENTRY_W-1:0] low;
    reg [ENTRY_W-1:0] high;
    begin
      low = pick(entries[0*ENTRY_W+:ENTRY_W], entries[1*ENTRY_W+:ENTRY_W]);
      high = pick(entries[2*ENTRY_W+:ENTRY_W], entries[3*ENTRY_W+:ENTRY_W]);
      pick_four = pick(low, high);
    end
  endfunction

  // Tag each metric with its state
  genvar index;
  generate
    for (index = 0; index < TRN_PLD_STATES; index = index + 1) begin : g_entry
      localparam [TRN_PLD_STATE_W-1:0] STATE = index;

      assign entry_s2[index*ENTRY_W+:ENTRY_W] = {
        best_path_s2[index*TRN_PLD_METRIC_W+:TRN_PLD_METRIC_W], STATE
      };
    end

    for (index = 0; index < WIDTH_S3; index = index + 1) begin : g_level_s2
      assign group_s2[index*ENTRY_W+:ENTRY_W] = pick_four(
          entry_s2[index*GROUP*ENTRY_W+:GROUP*ENTRY_W]
      );
    end

    for (index = 0; index < WIDTH_S4; index = index + 1) begin : g_level_s3
      assign group_s3[index*ENTRY_W+:ENTRY_W] = pick_four(
          entry_s3[index*GROUP*ENTRY_W+:GROUP*ENTRY_W]
      );
    end
  endgenerate

  // Reduce the last four, keeping only the state
  assign pair_low_s4 = pick(entry_s4[0*ENTRY_W+:ENTRY_W], entry_s4[1*ENTRY_W+:ENTRY_W]);
  assign pair_high_s4 = pick(entry_s4[2*ENTRY_W+:ENTRY_W], entry_s4[3*ENTRY_W+:ENTRY_W]);
  assign pair_difference_s4 = pair_high_s4[ENTRY_W-1-:TRN_PLD_METRIC_W] -
      pair_low_s4[ENTRY_W-1-:TRN_PLD_METRIC_W];
  assign group_s4 = pair_difference_s4[TRN_PLD_METRIC_W-1] ? pair_high_s4[TRN_PLD_STATE_W-1:0] :
      pair_low_s4[TRN_PLD_STATE_W-1:0];

  assign best_busy = valid_s3 || valid_s4 || best_valid_s5;

  // Step the valid tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      best_valid_s5 <= 1'b0;
    end else if (best_clear) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      best_valid_s5 <= 1'b0;
    end else begin
      valid_s3 <= best_valid_s2;
      valid_s4 <= valid_s3;
      best_valid_s5 <= valid_s4;
    end
  end

  // Reduce 64 to 16, 16 to 4 and 4 to 1
  always @(posedge clk) begin
    if (best_valid_s2) begin
      step_s3  <= best_step_s2;
      entry_s3 <= group_s2;
    end
    if (valid_s3) begin
      step_s4  <= step_s3;
      entry_s4 <= group_s3;
    end
    if (valid_s4) begin
      best_step_s5  <= step_s4;
      best_state_s5 <= group_s4;
    end
  end

endmodule

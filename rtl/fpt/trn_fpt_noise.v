// Noise window sum

module trn_fpt_noise (
    clk,
    rst_n,
    noise_clear,
    mag_valid,
    mag_last,
    mag_mask,
    mag_data,
    noise_done,
    noise_sum
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;

  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer SUM_W = TRN_FPT_SUM_W;
  localparam integer QUADS = TAPS / 4;
  localparam integer QUAD_W = MAG_W + 2;
  localparam integer GROUP_W = MAG_W + $clog2(TAPS);

  input wire clk;
  input wire rst_n;
  input wire noise_clear;
  input wire mag_valid;
  input wire mag_last;
  input wire [TAPS-1:0] mag_mask;
  input wire [TAPS*MAG_W-1:0] mag_data;
  output reg noise_done;
  output reg [SUM_W-1:0] noise_sum;

  reg quad_valid_s1;
  reg quad_last_s1;
  reg [QUADS*QUAD_W-1:0] quad_sum_s1;
  reg group_valid_s2;
  reg group_last_s2;
  reg [GROUP_W-1:0] group_sum_s2;

  reg [TAPS*MAG_W-1:0] masked;
  reg [QUADS*QUAD_W-1:0] quad_sum;
  reg [GROUP_W-1:0] group_sum;

  integer lane;
  integer quad;
  integer index;

  // Drop the lanes outside the window
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      masked[lane*MAG_W+:MAG_W] = mag_mask[lane] ? mag_data[lane*MAG_W+:MAG_W] : {MAG_W{1'b0}};
    end
  end

  // Add every four lanes as a tree
  always @* begin
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      quad_sum[quad*QUAD_W+:QUAD_W] =
          ({2'b00, masked[(4*quad)*MAG_W+:MAG_W]} + {2'b00, masked[(4*quad+1)*MAG_W+:MAG_W]}) +
          ({2'b00, masked[(4*quad+2)*MAG_W+:MAG_W]} + {2'b00, masked[(4*quad+3)*MAG_W+:MAG_W]});
    end
  end

  // Add the quads
  always @* begin
    group_sum = {GROUP_W{1'b0}};
    for (index = 0; index < QUADS; index = index + 1) begin
      group_sum = group_sum + {{(GROUP_W - QUAD_W) {1'b0}}, quad_sum_s1[index*QUAD_W+:QUAD_W]};
    end
  end

  // Pipeline and accumulate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_valid_s1 <= 1'b0;
      quad_last_s1 <= 1'b0;
      quad_sum_s1 <= {(QUADS * QUAD_W) {1'b0}};
      group_valid_s2 <= 1'b0;
      group_last_s2 <= 1'b0;
      group_sum_s2 <= {GROUP_W{1'b0}};
      noise_done <= 1'b0;
      noise_sum <= {SUM_W{1'b0}};
    end else if (noise_clear) begin
      quad_valid_s1 <= 1'b0;
      group_valid_s2 <= 1'b0;
      noise_done <= 1'b0;
      noise_sum <= {SUM_W{1'b0}};
    end else begin
      quad_valid_s1 <= mag_valid;
      quad_last_s1  <= mag_last;
      if (mag_valid) begin
        quad_sum_s1 <= quad_sum;
      end
      group_valid_s2 <= quad_valid_s1;
      group_last_s2  <= quad_last_s1;
      if (quad_valid_s1) begin
        group_sum_s2 <= group_sum;
      end
      noise_done <= group_valid_s2 && group_last_s2;
      if (group_valid_s2) begin
        noise_sum <= noise_sum + {{(SUM_W - GROUP_W) {1'b0}}, group_sum_s2};
      end
    end
  end

endmodule

// CIR peak search

module trn_fpt_peak (
    clk,
    rst_n,
    peak_clear,
    mag_valid,
    mag_last,
    mag_base,
    mag_data,
    peak_done,
    peak_tap,
    peak_mag
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer TAP_W = TRN_FPT_TAP_W;

  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer LANE_W = $clog2(TAPS);
  localparam integer QUADS = TAPS / 4;

  input wire clk;
  input wire rst_n;
  input wire peak_clear;
  input wire mag_valid;
  input wire mag_last;
  input wire [TAP_W-1:0] mag_base;
  input wire [TAPS*MAG_W-1:0] mag_data;
  output reg peak_done;
  output reg [TAP_W-1:0] peak_tap;
  output reg [MAG_W-1:0] peak_mag;

  reg quad_valid_s1;
  reg quad_last_s1;
  reg [TAP_W-1:0] quad_base_s1;
  reg [QUADS*MAG_W-1:0] quad_mag_s1;
  reg [QUADS*LANE_W-1:0] quad_lane_s1;

  reg [QUADS*MAG_W-1:0] quad_mag;
  reg [QUADS*LANE_W-1:0] quad_lane;
  reg [MAG_W-1:0] best_mag;
  reg [LANE_W-1:0] best_lane;
  reg [MAG_W-1:0] group_mag;
  reg [LANE_W-1:0] group_lane;
  wire [TAP_W-1:0] group_tap;

  integer quad;
  integer lane;
  integer pick;

  // Pick the largest of every four lanes, earliest on a tie
  always @* begin
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      best_mag = mag_data[4*quad*MAG_W+:MAG_W];
      lane = 4 * quad;
      best_lane = lane[LANE_W-1:0];
      for (lane = 4 * quad + 1; lane < 4 * quad + 4; lane = lane + 1) begin
        if (mag_data[lane*MAG_W+:MAG_W] > best_mag) begin
          best_mag  = mag_data[lane*MAG_W+:MAG_W];
          best_lane = lane[LANE_W-1:0];
        end
      end
      quad_mag[quad*MAG_W+:MAG_W] = best_mag;
      quad_lane[quad*LANE_W+:LANE_W] = best_lane;
    end
  end

  // Pick the largest quad
  always @* begin
    group_mag  = quad_mag_s1[MAG_W-1:0];
    group_lane = quad_lane_s1[LANE_W-1:0];
    for (pick = 1; pick < QUADS; pick = pick + 1) begin
      if (quad_mag_s1[pick*MAG_W+:MAG_W] > group_mag) begin
        group_mag  = quad_mag_s1[pick*MAG_W+:MAG_W];
        group_lane = quad_lane_s1[pick*LANE_W+:LANE_W];
      end
    end
  end

  assign group_tap = quad_base_s1 + {{(TAP_W - LANE_W) {1'b0}}, group_lane};

  // Register the quads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_valid_s1 <= 1'b0;
      quad_last_s1  <= 1'b0;
      quad_base_s1  <= {TAP_W{1'b0}};
      quad_mag_s1   <= {(QUADS * MAG_W) {1'b0}};
      quad_lane_s1  <= {(QUADS * LANE_W) {1'b0}};
    end else begin
      quad_valid_s1 <= mag_valid && !peak_clear;
      quad_last_s1  <= mag_last;
      if (mag_valid) begin
        quad_base_s1 <= mag_base;
        quad_mag_s1  <= quad_mag;
        quad_lane_s1 <= quad_lane;
      end
    end
  end

  // Keep the running peak, a later group wins only when larger
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_done <= 1'b0;
      peak_tap  <= {TAP_W{1'b0}};
      peak_mag  <= {MAG_W{1'b0}};
    end else if (peak_clear) begin
      peak_done <= 1'b0;
      peak_tap  <= {TAP_W{1'b0}};
      peak_mag  <= {MAG_W{1'b0}};
    end else begin
      peak_done <= quad_valid_s1 && quad_last_s1;
      if (quad_valid_s1 && group_mag > peak_mag) begin
        peak_mag <= group_mag;
        peak_tap <= group_tap;
      end
    end
  end

endmodule

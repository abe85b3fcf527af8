// Leading edge and first local maximum

module trn_fpt_edge (
    clk,
    rst_n,
    edge_clear,
    edge_low,
    edge_high,
    thr_noise,
    thr_peak,
    mag_valid,
    mag_last,
    mag_base,
    mag_data,
    edge_done,
    edge_pos,
    edge_prev,
    edge_mid,
    edge_next
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer VIEW = TAPS + 2;

  input wire clk;
  input wire rst_n;
  input wire edge_clear;
  input signed [POS_W-1:0] edge_low;
  input signed [POS_W-1:0] edge_high;
  input wire [MAG_W-1:0] thr_noise;
  input wire [MAG_W-1:0] thr_peak;
  input wire mag_valid;
  input wire mag_last;
  input signed [POS_W-1:0] mag_base;
  input wire [TAPS*MAG_W-1:0] mag_data;
  output reg edge_done;
  output reg signed [POS_W-1:0] edge_pos;
  output reg [MAG_W-1:0] edge_prev;
  output reg [MAG_W-1:0] edge_mid;
  output reg [MAG_W-1:0] edge_next;

  // Two magnitudes carried over from the previous group
  reg [MAG_W-1:0] carry_low;
  reg [MAG_W-1:0] carry_high;

  reg test_valid_s1;
  reg test_last_s1;
  reg signed [POS_W-1:0] test_base_s1;
  reg [VIEW*MAG_W-1:0] test_view_s1;
  reg [TAPS-1:0] test_above_s1;
  reg [TAPS-1:0] test_fall_s1;

  reg lead_r;
  reg found_r;

  wire [VIEW*MAG_W-1:0] view;
  reg [TAPS-1:0] above;
  reg [TAPS-1:0] fall;
  reg signed [POS_W-1:0] position;
  reg [MAG_W-1:0] here;
  reg [MAG_W-1:0] after;

  reg lead;
  reg hit;
  integer hit_lane;
  wire signed [POS_W-1:0] hit_pos;

  integer lane;
  integer scan;

  // Line up taps base-2 to base+TAPS-1
  assign view = {mag_data, carry_high, carry_low};

  // Test taps base-1 to base+TAPS-2 against the thresholds and their successors
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      position = mag_base + lane[POS_W-1:0] - 1'b1;
      here = view[(lane+1)*MAG_W+:MAG_W];
      after = view[(lane+2)*MAG_W+:MAG_W];
      above[lane] = (position >= edge_low) && (position <= edge_high) &&
          ((here > thr_noise && here > thr_peak) || position == edge_high);
      fall[lane] = here >= after;
    end
  end

  // Find the first fall at or after the leading edge
  always @* begin
    lead = lead_r;
    hit = 1'b0;
    hit_lane = 0;
    for (scan = 0; scan < TAPS; scan = scan + 1) begin
      lead = lead || test_above_s1[scan];
      if (!hit && lead && test_fall_s1[scan]) begin
        hit = 1'b1;
        hit_lane = scan;
      end
    end
  end

  assign hit_pos = test_base_s1 + hit_lane[POS_W-1:0] - 1'b1;

  // Register the tests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_low <= {MAG_W{1'b0}};
      carry_high <= {MAG_W{1'b0}};
      test_valid_s1 <= 1'b0;
      test_last_s1 <= 1'b0;
      test_base_s1 <= {POS_W{1'b0}};
      test_view_s1 <= {(VIEW * MAG_W) {1'b0}};
      test_above_s1 <= {TAPS{1'b0}};
      test_fall_s1 <= {TAPS{1'b0}};
    end else if (edge_clear) begin
      carry_low <= {MAG_W{1'b0}};
      carry_high <= {MAG_W{1'b0}};
      test_valid_s1 <= 1'b0;
    end else begin
      test_valid_s1 <= mag_valid;
      test_last_s1  <= mag_last;
      if (mag_valid) begin
        carry_low <= mag_data[(TAPS-2)*MAG_W+:MAG_W];
        carry_high <= mag_data[(TAPS-1)*MAG_W+:MAG_W];
        test_base_s1 <= mag_base;
        test_view_s1 <= view;
        test_above_s1 <= above;
        test_fall_s1 <= fall;
      end
    end
  end

  // Keep the first hit of the sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_r <= 1'b0;
      found_r <= 1'b0;
      edge_done <= 1'b0;
      edge_pos <= {POS_W{1'b0}};
      edge_prev <= {MAG_W{1'b0}};
      edge_mid <= {MAG_W{1'b0}};
      edge_next <= {MAG_W{1'b0}};
    end else if (edge_clear) begin
      lead_r <= 1'b0;
      found_r <= 1'b0;
      edge_done <= 1'b0;
    end else begin
      edge_done <= test_valid_s1 && test_last_s1;
      if (test_valid_s1 && !found_r) begin
        lead_r <= lead;
        if (hit) begin
          found_r   <= 1'b1;
          edge_pos  <= hit_pos;
          edge_prev <= test_view_s1[hit_lane*MAG_W+:MAG_W];
          edge_mid  <= test_view_s1[(hit_lane+1)*MAG_W+:MAG_W];
          edge_next <= test_view_s1[(hit_lane+2)*MAG_W+:MAG_W];
        end
      end
    end
  end

endmodule

// Sequence window rows, signs and block marks

module trn_sts_sign (
    clk,
    rst_n,
    ctl_clear,
    ctl_kill,
    ctl_blocks,
    pos_run,
    pos_keep,
    pos_i,
    pos_q,
    pos_index,
    pos_lane0,
    pos_lane1,
    pos_lane2,
    pol_next,
    pol_valid,
    pol_sign,
    pol_shift,
    sign_act,
    sign_rows,
    sign_valid,
    sign_positive,
    sign_i,
    sign_q,
    sign_centre,
    sign_block_end,
    sign_block_number,
    sign_block_index,
    sign_mid,
    sign_mid_index,
    sign_end,
    sign_zero,
    sign_zero_base
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer SIGNS_W = TRN_LANES * TRN_STS_COLS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_kill;
  input wire [TRN_STS_BLOCK_W-1:0] ctl_blocks;
  input wire pos_run;
  input wire [TRN_LANES-1:0] pos_keep;
  input wire [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  input wire [TRN_INDEX_W-1:0] pos_index;
  input wire [TRN_STS_POS_W-1:0] pos_lane0;
  input wire [TRN_STS_POS_W-1:0] pos_lane1;
  input wire [TRN_STS_POS_W-1:0] pos_lane2;
  input wire [TRN_STS_PULSE_W-1:0] pol_next;
  input wire [TRN_STS_SHIFT_DEPTH-1:0] pol_valid;
  input wire [TRN_STS_SHIFT_DEPTH-1:0] pol_sign;
  output wire pol_shift;
  output reg [TRN_LANES-1:0] sign_act;
  output reg [TRN_LANES*TRN_STS_ROW_AW-1:0] sign_rows;
  output reg [SIGNS_W-1:0] sign_valid;
  output reg [SIGNS_W-1:0] sign_positive;
  output reg [TRN_LANES*TRN_SMP_W-1:0] sign_i;
  output reg [TRN_LANES*TRN_SMP_W-1:0] sign_q;
  output reg [TRN_LANES-1:0] sign_centre;
  output reg sign_block_end;
  output reg [TRN_STS_BLOCK_W-1:0] sign_block_number;
  output reg [TRN_INDEX_W-1:0] sign_block_index;
  output reg sign_mid;
  output reg [TRN_INDEX_W-1:0] sign_mid_index;
  output reg sign_end;
  output reg sign_zero;
  output reg [TRN_INDEX_W-1:0] sign_zero_base;

  reg ended;
  reg mid_sent;
  reg zero_seen;
  reg [TRN_STS_BLOCK_W-1:0] block_number;
  reg [TRN_STS_POS_W-1:0] block_target;

  wire [TRN_STS_POS_W-1:0] lane_position[0:TRN_LANES-1];
  wire [TRN_STS_POS_W-1:0] window_last;
  wire [TRN_STS_POS_W-1:0] mid_target;
  wire [TRN_STS_POS_W-1:0] window_first;
  wire [TRN_LANES-1:0] live;
  wire [TRN_LANES-1:0] in_window;
  wire [TRN_LANES-1:0] takes_next;
  wire [TRN_LANES-1:0] at_last;
  wire [TRN_LANES-1:0] at_block;
  wire [TRN_LANES-1:0] at_mid;
  wire [TRN_LANES-1:0] at_zero;
  wire [TRN_STS_PULSE_W-1:0] lane_pulse[0:TRN_LANES-1];
  wire block_open;
  wire [TRN_LANES-1:0] unused_shifted;

  reg [SIGNS_W-1:0] lane_valid;
  reg [SIGNS_W-1:0] lane_positive;
  reg [1:0] first_block_lane;
  reg [1:0] first_mid_lane;
  reg [1:0] first_zero_lane;

  integer lane;
  integer slot;
  integer column;

  genvar lane_index;

  // Window limits in positions
  assign window_first = -TRN_STS_HALF;
  assign window_last = {15'd0, ctl_blocks, 11'd0} + (TRN_STS_HALF - 1 - TRN_STS_PULSE_SPACING);
  assign mid_target = {16'd0, ctl_blocks, 10'd0} - TRN_STS_MID_LEAD;
  assign block_open = (block_number < ctl_blocks);

  assign lane_position[0] = pos_lane0;
  assign lane_position[1] = pos_lane1;
  assign lane_position[2] = pos_lane2;

  // Classify each lane against the window and the marks
  generate
    for (lane_index = 0; lane_index < TRN_LANES; lane_index = lane_index + 1) begin : g_lane
      wire [TRN_STS_POS_W-1:0] shifted = lane_position[lane_index] + TRN_STS_HALF;

      assign unused_shifted[lane_index] = ^{shifted[TRN_STS_POS_W-1:TRN_STS_PULSE_W+4], shifted[3:0]};
      assign live[lane_index] = pos_run && !ended && pos_keep[lane_index];
      assign in_window[lane_index] = live[lane_index] && ($signed(
          lane_position[lane_index]
      ) >= $signed(
          window_first
      )) && ($signed(
          lane_position[lane_index]
      ) <= $signed(
          window_last
      ));
      assign lane_pulse[lane_index] = shifted[TRN_STS_PULSE_W+3:4];
      assign at_last[lane_index] = live[lane_index] && ($signed(
          lane_position[lane_index]
      ) >= $signed(
          window_last
      ));
      assign at_block[lane_index] = live[lane_index] && block_open && ($signed(
          lane_position[lane_index]
      ) >= $signed(
          block_target
      ));
      assign at_mid[lane_index] = live[lane_index] && !mid_sent && ($signed(
          lane_position[lane_index]
      ) >= $signed(
          mid_target
      ));
      assign at_zero[lane_index] = live[lane_index] && !zero_seen &&
          !lane_position[lane_index][TRN_STS_POS_W-1];
      assign takes_next[lane_index] = in_window[lane_index] && (lane_pulse[lane_index] == pol_next);
    end
  endgenerate

  assign pol_shift = |takes_next && !ctl_kill;

  // Pick the column signs of each lane. Entry 0 is the pulse that enters at the end of this
  // cycle, so a lane whose newest pulse is already in the register reads one entry later.
  always @(*) begin
    lane_valid = {SIGNS_W{1'b0}};
    lane_positive = {SIGNS_W{1'b0}};
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      for (column = 0; column < TRN_STS_COLS; column = column + 1) begin
        if (takes_next[lane]) begin
          lane_valid[lane*TRN_STS_COLS+column] = pol_valid[column];
          lane_positive[lane*TRN_STS_COLS+column] = pol_sign[column];
        end else begin
          lane_valid[lane*TRN_STS_COLS+column] = pol_valid[column+1];
          lane_positive[lane*TRN_STS_COLS+column] = pol_sign[column+1];
        end
      end
    end
  end

  // Find the first lane that reaches a mark
  always @(*) begin
    first_block_lane = at_block[0] ? 2'd0 : at_block[1] ? 2'd1 : 2'd2;
    first_mid_lane   = at_mid[0] ? 2'd0 : at_mid[1] ? 2'd1 : 2'd2;
    first_zero_lane  = at_zero[0] ? 2'd0 : at_zero[1] ? 2'd1 : 2'd2;
  end

  // Register the lanes for the adders
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_act <= {TRN_LANES{1'b0}};
      sign_rows <= {(TRN_LANES * TRN_STS_ROW_AW) {1'b0}};
      sign_valid <= {SIGNS_W{1'b0}};
      sign_positive <= {SIGNS_W{1'b0}};
      sign_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      sign_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      sign_centre <= {TRN_LANES{1'b0}};
    end else begin
      for (slot = 0; slot < TRN_LANES; slot = slot + 1) begin
        sign_act[slot] <= in_window[slot] && !ctl_kill;
        sign_rows[slot*TRN_STS_ROW_AW+:TRN_STS_ROW_AW] <= lane_position[slot][TRN_STS_ROW_AW-1:0];
        sign_centre[slot] <= (lane_position[slot][TRN_STS_ROW_AW-1:0] == {TRN_STS_ROW_AW{1'b0}});
      end
      sign_valid <= lane_valid;
      sign_positive <= lane_positive;
      sign_i <= pos_i;
      sign_q <= pos_q;
    end
  end

  // Mark the block ends, the middle pulse and the end of the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= 1'b0;
      mid_sent <= 1'b0;
      block_number <= {TRN_STS_BLOCK_W{1'b0}};
      block_target <= {TRN_STS_POS_W{1'b0}};
      sign_block_end <= 1'b0;
      sign_block_number <= {TRN_STS_BLOCK_W{1'b0}};
      sign_block_index <= {TRN_INDEX_W{1'b0}};
      sign_mid <= 1'b0;
      sign_mid_index <= {TRN_INDEX_W{1'b0}};
      sign_end <= 1'b0;
      zero_seen <= 1'b0;
      sign_zero <= 1'b0;
      sign_zero_base <= {TRN_INDEX_W{1'b0}};
    end else if (ctl_clear) begin
      ended <= 1'b0;
      mid_sent <= 1'b0;
      zero_seen <= 1'b0;
      sign_zero <= 1'b0;
      block_number <= {TRN_STS_BLOCK_W{1'b0}};
      block_target <= TRN_STS_BLOCK * TRN_STS_PULSE_SPACING - TRN_STS_PULSE_SPACING;
      sign_block_end <= 1'b0;
      sign_mid <= 1'b0;
      sign_end <= 1'b0;
    end else begin
      sign_block_end <= |at_block && !ctl_kill;
      sign_mid <= |at_mid && !ctl_kill;
      sign_end <= |at_last && !ctl_kill;
      sign_zero <= |at_zero && !ctl_kill;
      if (|at_zero) begin
        zero_seen <= 1'b1;
        sign_zero_base <= pos_index + {30'd0, first_zero_lane} - lane_position[first_zero_lane];
      end
      if (|at_block) begin
        block_number <= block_number + 1'b1;
        block_target <= block_target + TRN_STS_BLOCK * TRN_STS_PULSE_SPACING;
        sign_block_number <= block_number;
        sign_block_index <= pos_index + {30'd0, first_block_lane};
      end
      if (|at_mid) begin
        mid_sent <= 1'b1;
        sign_mid_index <= pos_index + {30'd0, first_mid_lane};
      end
      if (|at_last) begin
        ended <= 1'b1;
      end
    end
  end

endmodule

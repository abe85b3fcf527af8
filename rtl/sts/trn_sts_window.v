// Sequence window taps and read ports

module trn_sts_window (
    clk,
    rst_n,
    ctl_clear,
    ctl_kill,
    ctl_busy,
    sign_act,
    sign_rows,
    sign_valid,
    sign_positive,
    sign_i,
    sign_q,
    fpt_sts_rd_req,
    fpt_sts_rd_row,
    seq_sts_win_req,
    seq_sts_win_tap,
    sts_rd_valid,
    sts_rd_data,
    sts_win_valid,
    sts_win_data,
    sts_saturated
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer SIGNS_W = TRN_LANES * TRN_STS_COLS;
  localparam integer ALL_W = TRN_STS_ROWS * TRN_STS_ROW_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_kill;
  input wire ctl_busy;
  input wire [TRN_LANES-1:0] sign_act;
  input wire [TRN_LANES*TRN_STS_ROW_AW-1:0] sign_rows;
  input wire [SIGNS_W-1:0] sign_valid;
  input wire [SIGNS_W-1:0] sign_positive;
  input wire [TRN_LANES*TRN_SMP_W-1:0] sign_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] sign_q;
  input wire fpt_sts_rd_req;
  input wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  input wire seq_sts_win_req;
  input wire [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  output reg sts_rd_valid;
  output reg [TRN_STS_ROW_W-1:0] sts_rd_data;
  output reg sts_win_valid;
  output reg [TRN_STS_TAP_W-1:0] sts_win_data;
  output reg sts_saturated;

  // Read port
  reg read_first;
  reg read_second;
  reg read_fpt;
  reg [TRN_STS_ROW_AW-1:0] read_group;
  reg [TRN_STS_ROW_AW-1:0] read_column;

  wire [ALL_W-1:0] all_rows;
  wire [TRN_STS_ROW_AW-1:0] lane_row[0:TRN_LANES-1];
  wire [TRN_STS_ROW_W-1:0] row_data[0:TRN_LANES-1];
  wire [TRN_STS_ROW_W-1:0] row_sum[0:TRN_LANES-1];
  wire [TRN_LANES-1:0] lane_clip;
  wire read_take;
  wire [TRN_STS_ROW_W-1:0] group_data;

  genvar lane;
  genvar row;

  // Pick one row of the window
  function automatic [TRN_STS_ROW_W-1:0] pick_row;
    input [ALL_W-1:0] rows;
    input [TRN_STS_ROW_AW-1:0] number;
    begin
      case (number)
        4'd0: pick_row = rows[0*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd1: pick_row = rows[1*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd2: pick_row = rows[2*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd3: pick_row = rows[3*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd4: pick_row = rows[4*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd5: pick_row = rows[5*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd6: pick_row = rows[6*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd7: pick_row = rows[7*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd8: pick_row = rows[8*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd9: pick_row = rows[9*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd10: pick_row = rows[10*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd11: pick_row = rows[11*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd12: pick_row = rows[12*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd13: pick_row = rows[13*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        4'd14: pick_row = rows[14*TRN_STS_ROW_W+:TRN_STS_ROW_W];
        default: pick_row = rows[15*TRN_STS_ROW_W+:TRN_STS_ROW_W];
      endcase
    end
  endfunction

  // Pick one tap of a row
  function automatic [TRN_STS_TAP_W-1:0] pick_tap;
    input [TRN_STS_ROW_W-1:0] taps;
    input [TRN_STS_ROW_AW-1:0] column;
    begin
      case (column)
        4'd0: pick_tap = taps[0*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd1: pick_tap = taps[1*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd2: pick_tap = taps[2*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd3: pick_tap = taps[3*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd4: pick_tap = taps[4*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd5: pick_tap = taps[5*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd6: pick_tap = taps[6*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd7: pick_tap = taps[7*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd8: pick_tap = taps[8*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd9: pick_tap = taps[9*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd10: pick_tap = taps[10*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd11: pick_tap = taps[11*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd12: pick_tap = taps[12*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd13: pick_tap = taps[13*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        4'd14: pick_tap = taps[14*TRN_STS_TAP_W+:TRN_STS_TAP_W];
        default: pick_tap = taps[15*TRN_STS_TAP_W+:TRN_STS_TAP_W];
      endcase
    end
  endfunction

  // Read, add and saturate one row per lane
  generate
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin : g_lane
      assign lane_row[lane] = sign_rows[lane*TRN_STS_ROW_AW+:TRN_STS_ROW_AW];

      assign row_data[lane] = pick_row(all_rows, lane_row[lane]);

      trn_sts_lane u_lane (
          .lane_row(row_data[lane]),
          .lane_valid(sign_valid[lane*TRN_STS_COLS+:TRN_STS_COLS]),
          .lane_positive(sign_positive[lane*TRN_STS_COLS+:TRN_STS_COLS]),
          .lane_i(sign_i[lane*TRN_SMP_W+:TRN_SMP_W]),
          .lane_q(sign_q[lane*TRN_SMP_W+:TRN_SMP_W]),
          .lane_sum(row_sum[lane]),
          .lane_clip(lane_clip[lane])
      );
    end
  endgenerate

  // Write each row from the lane that holds it
  generate
    for (row = 0; row < TRN_STS_ROWS; row = row + 1) begin : g_row
      reg [TRN_STS_ROW_W-1:0] taps;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taps <= {TRN_STS_ROW_W{1'b0}};
        end else if (ctl_clear) begin
          taps <= {TRN_STS_ROW_W{1'b0}};
        end else if (sign_act[0] && lane_row[0] == row) begin
          taps <= row_sum[0];
        end else if (sign_act[1] && lane_row[1] == row) begin
          taps <= row_sum[1];
        end else if (sign_act[2] && lane_row[2] == row) begin
          taps <= row_sum[2];
        end
      end

      assign all_rows[row*TRN_STS_ROW_W+:TRN_STS_ROW_W] = taps;
    end
  endgenerate

  // Keep the saturation flag until the next window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_saturated <= 1'b0;
    end else if (ctl_clear) begin
      sts_saturated <= 1'b0;
    end else if (|(sign_act & lane_clip)) begin
      sts_saturated <= 1'b1;
    end
  end

  // Take one read while the window is quiet
  assign read_take = !read_first && !read_second && !ctl_busy &&
      (fpt_sts_rd_req || seq_sts_win_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_first <= 1'b0;
      read_second <= 1'b0;
      read_fpt <= 1'b0;
      read_group <= {TRN_STS_ROW_AW{1'b0}};
      read_column <= {TRN_STS_ROW_AW{1'b0}};
    end else begin
      read_first  <= read_take;
      read_second <= read_first;
      if (read_take) begin
        read_fpt <= fpt_sts_rd_req;
        read_group <= fpt_sts_rd_req ? fpt_sts_rd_row : seq_sts_win_tap[TRN_STS_TAP_AW-1:TRN_STS_ROW_AW];
        read_column <= seq_sts_win_tap[TRN_STS_ROW_AW-1:0];
      end
    end
  end

  // Gather taps 16g to 16g + 15, tap 16g + r from column g of row r
  generate
    for (row = 0; row < TRN_STS_ROWS; row = row + 1) begin : g_group
      assign group_data[row*TRN_STS_TAP_W+:TRN_STS_TAP_W] = pick_tap(
          all_rows[row*TRN_STS_ROW_W+:TRN_STS_ROW_W], read_group
      );
    end
  endgenerate

  // Return the group, or one tap of it. A first-path request withdrawn by seq_stop or seq_start
  // gets no answer, because the requester drops it in the cycle after the stop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_rd_valid  <= 1'b0;
      sts_rd_data   <= {TRN_STS_ROW_W{1'b0}};
      sts_win_valid <= 1'b0;
      sts_win_data  <= {TRN_STS_TAP_W{1'b0}};
    end else begin
      sts_rd_valid  <= read_first && read_fpt && fpt_sts_rd_req && !ctl_kill;
      sts_win_valid <= read_first && !read_fpt;
      if (read_first && read_fpt) begin
        sts_rd_data <= group_data;
      end
      if (read_first && !read_fpt) begin
        sts_win_data <= pick_tap(group_data, read_column);
      end
    end
  end

endmodule

// Front-end AGC loop and gain-step tags

module trn_fe_agc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire [31:0] start_index,
    input  wire [31:0] pin_index,
    input  wire [17:0] adc_i_s1,
    input  wire [17:0] adc_q_s1,
    input  wire [31:0] index_s3,
    input  wire [ 2:0] clip_s4,
    input  wire        agc_en,
    input  wire [ 3:0] win_log2,
    input  wire [ 3:0] period_log2,
    input  wire [ 1:0] step,
    input  wire [ 4:0] init_gain,
    input  wire [ 7:0] target_lo,
    input  wire [ 7:0] target_hi,
    input  wire [11:0] sat_max,
    input  wire [15:0] holdoff,
    input  wire [ 7:0] settle,
    input  wire        freeze,
    input  wire [31:0] freeze_index,
    output reg  [ 4:0] rf_gain,
    output reg         tag_valid,
    output reg  [31:0] tag_index,
    output reg  [15:0] tag_ratio,
    output reg         gain_step,
    output reg         sat_window
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"
  `include "trn_fe_tables.vh"

  localparam integer MW = TRN_FE_MAG_W;
  localparam integer SW = TRN_FE_SUM_W;
  localparam integer HW = TRN_FE_HC_W;
  localparam [4:0] RESET_GAIN = 5'd16;

  // Measure one raw sample
  function automatic [MW:0] measure;
    input [5:0] xi;
    input [5:0] xq;
    reg [MW-1:0] abs_i;
    reg [MW-1:0] abs_q;
    reg hit;
    begin
      abs_i = xi[5] ? -{1'b1, xi} : {1'b0, xi};
      abs_q = xq[5] ? -{1'b1, xq} : {1'b0, xq};
      hit = (xi == 6'h20) || (xi == 6'h1f) || (xq == 6'h20) || (xq == 6'h1f);
      measure = {hit, abs_i + abs_q};
    end
  endfunction

  // Delay the measures to s4
  wire [3*(MW+1)-1:0] meas_next;
  reg  [3*(MW+1)-1:0] meas_s2;
  reg  [3*(MW+1)-1:0] meas_s3;
  reg  [3*(MW+1)-1:0] meas_s4;

  genvar measure_lane;
  generate
    for (
        measure_lane = 0; measure_lane < TRN_LANES; measure_lane = measure_lane + 1
    ) begin : g_measure
      assign meas_next[measure_lane*(MW+1)+:MW+1] = measure(
          adc_i_s1[measure_lane*6+:6], adc_q_s1[measure_lane*6+:6]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_s2 <= {3 * (MW + 1) {1'b0}};
      meas_s3 <= {3 * (MW + 1) {1'b0}};
      meas_s4 <= {3 * (MW + 1) {1'b0}};
    end else begin
      meas_s2 <= meas_next;
      meas_s3 <= meas_s2;
      meas_s4 <= meas_s3;
    end
  end

  // Hold the attempt constants and the freeze
  reg active;
  reg [9:0] settle3;
  reg [31:0] restart_pos;
  reg freeze_set;
  reg [31:0] freeze_at;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      settle3     <= 10'd0;
      restart_pos <= 32'd0;
      freeze_set  <= 1'b0;
      freeze_at   <= 32'd0;
    end else if (start) begin
      active <= 1'b1;
      settle3 <= {2'd0, settle} + {1'b0, settle, 1'b0};
      restart_pos <= 32'd0 - 32'd12 - ({24'd0, settle} + {23'd0, settle, 1'b0})
          - ({16'd0, holdoff} + {15'd0, holdoff, 1'b0});
      freeze_set <= 1'b0;
    end else if (stop) begin
      active     <= 1'b0;
      freeze_set <= 1'b0;
    end else if (active && freeze && !freeze_set) begin
      freeze_set <= 1'b1;
      freeze_at  <= freeze_index;
    end
  end

  // Mark frozen lanes, s3 to s4
  reg [2:0] frozen_s4;
  reg [2:0] frozen_next;
  always @* begin
    frozen_next[0] = freeze_set && ($signed(index_s3 - freeze_at) >= 32'sd0);
    frozen_next[1] = freeze_set && ($signed(index_s3 + 32'd1 - freeze_at) >= 32'sd0);
    frozen_next[2] = freeze_set && ($signed(index_s3 + 32'd2 - freeze_at) >= 32'sd0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frozen_s4 <= 3'd0;
    else frozen_s4 <= frozen_next;
  end

  // Clamp the window length, never below one symbol
  reg [3:0] win_clamped;
  reg [3:0] win_bits;
  always @* begin
    if (win_log2 < TRN_FE_WIN_MIN[3:0]) win_clamped = TRN_FE_WIN_MIN[3:0];
    else if (win_log2 > TRN_FE_WIN_MAX[3:0]) win_clamped = TRN_FE_WIN_MAX[3:0];
    else win_clamped = win_log2;
    win_bits = (period_log2 > win_clamped) ? period_log2 : win_clamped;
  end
  wire [31:0] win_last = (32'd1 << win_bits) - 32'd1;

  // Place the lanes in windows
  reg [31:0] win_pos;
  reg [SW-1:0] acc_sum;
  reg [HW-1:0] acc_hc;

  reg [2:0] end_lane;
  reg [2:0] old_lane;
  reg [2:0] new_lane;
  always @* begin
    end_lane[0] = active && (win_pos == win_last);
    end_lane[1] = active && (win_pos == win_last - 32'd1);
    end_lane[2] = active && (win_pos == win_last - 32'd2);
    old_lane[0] = active && !win_pos[31];
    old_lane[1] = active && (!win_pos[31] || (win_pos == 32'hffffffff)) && !end_lane[0];
    old_lane[2] = active && (!win_pos[31] || (win_pos == 32'hffffffff) || (win_pos == 32'hfffffffe))
        && !end_lane[0] && !end_lane[1];
    new_lane[0] = 1'b0;
    new_lane[1] = end_lane[0];
    new_lane[2] = end_lane[0] || end_lane[1];
  end

  // Add up the window
  reg [SW-1:0] old_sum;
  reg [SW-1:0] new_sum;
  reg [HW-1:0] old_hc;
  reg [HW-1:0] new_hc;
  reg [MW-1:0] lane_mag;
  reg [1:0] lane_hc;
  integer lane;
  always @* begin
    old_sum = acc_sum;
    old_hc  = acc_hc;
    new_sum = {SW{1'b0}};
    new_hc  = {HW{1'b0}};
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      lane_mag = meas_s4[lane*(MW+1)+:MW];
      lane_hc  = {1'b0, meas_s4[lane*(MW+1)+MW]} + {1'b0, clip_s4[lane]};
      if (old_lane[lane]) begin
        old_sum = old_sum + {{(SW - MW) {1'b0}}, lane_mag};
        old_hc  = old_hc + {{(HW - 2) {1'b0}}, lane_hc};
      end
      if (new_lane[lane]) begin
        new_sum = new_sum + {{(SW - MW) {1'b0}}, lane_mag};
        new_hc  = new_hc + {{(HW - 2) {1'b0}}, lane_hc};
      end
    end
  end

  // Keep the finished window for one cycle
  reg fin_valid;
  reg [SW-1:0] fin_sum;
  reg [HW-1:0] fin_hc;
  reg fin_frozen;

  // Decide the step
  wire [SW-1:0] mean = fin_sum >> win_bits;
  wire [4:0] step_size = (step == 2'd0) ? 5'd1 : {3'd0, step};
  wire go_down = (fin_hc > {2'd0, sat_max}) || (mean > {{(SW - 8) {1'b0}}, target_hi});
  wire go_up = !go_down && (mean < {{(SW - 8) {1'b0}}, target_lo});
  reg [4:0] new_gain;
  always @* begin
    if (go_down) new_gain = (rf_gain > step_size) ? rf_gain - step_size : 5'd0;
    else if (go_up)
      new_gain = (rf_gain > TRN_FE_GAIN_MAX - step_size) ? TRN_FE_GAIN_MAX : rf_gain + step_size;
    else new_gain = rf_gain;
  end
  wire do_step = fin_valid && agc_en && !fin_frozen && (new_gain != rf_gain) && !start && !stop;
  wire [2:0] ratio_sel = new_gain[2:0] - rf_gain[2:0] + 3'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pos    <= 32'd0;
      acc_sum    <= {SW{1'b0}};
      acc_hc     <= {HW{1'b0}};
      fin_valid  <= 1'b0;
      fin_sum    <= {SW{1'b0}};
      fin_hc     <= {HW{1'b0}};
      fin_frozen <= 1'b0;
      rf_gain    <= RESET_GAIN;
      tag_valid  <= 1'b0;
      tag_index  <= 32'd0;
      tag_ratio  <= 16'd0;
      gain_step  <= 1'b0;
      sat_window <= 1'b0;
    end else begin
      tag_valid  <= 1'b0;
      gain_step  <= 1'b0;
      sat_window <= fin_valid && (fin_hc != {HW{1'b0}}) && !start && !stop;
      fin_valid  <= (end_lane != 3'd0) && !start && !stop;
      fin_sum    <= old_sum;
      fin_hc     <= old_hc;
      fin_frozen <= end_lane[0] ? frozen_s4[0] : end_lane[1] ? frozen_s4[1] : frozen_s4[2];
      if (start) begin
        rf_gain <= init_gain;
        win_pos <= index_s3 - start_index;
        acc_sum <= {SW{1'b0}};
        acc_hc  <= {HW{1'b0}};
      end else if (stop) begin
        rf_gain <= init_gain;
      end else if (do_step) begin
        rf_gain   <= new_gain;
        tag_valid <= 1'b1;
        tag_index <= pin_index + 32'd3 + {22'd0, settle3};
        tag_ratio <= TRN_FE_RATIO_TABLE[{ratio_sel, 4'd0}+:16];
        gain_step <= 1'b1;
        win_pos   <= restart_pos;
        acc_sum   <= {SW{1'b0}};
        acc_hc    <= {HW{1'b0}};
      end else if (end_lane != 3'd0) begin
        win_pos <= win_pos + 32'd3 - win_last - 32'd1;
        acc_sum <= new_sum;
        acc_hc  <= new_hc;
      end else begin
        win_pos <= win_pos + 32'd3;
        acc_sum <= old_sum;
        acc_hc  <= old_hc;
      end
    end
  end

endmodule

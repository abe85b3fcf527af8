// Front-end carrier tracking, error angle and loop updates

module trn_fe_trk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire        active,
    input  wire        trk_en,
    input  wire [ 3:0] kp_shift,
    input  wire [ 4:0] ki_shift,
    input  wire [ 3:0] kp_start,
    input  wire [ 4:0] ki_start,
    input  wire [ 3:0] gear_events,
    input  wire [15:0] freq_limit,
    input  wire        nco_load,
    input  wire        pac_trk_valid,
    input  wire [31:0] pac_trk_re,
    input  wire [31:0] pac_trk_im,
    input  wire [31:0] pac_trk_index,
    input  wire        sts_trk_valid,
    input  wire [31:0] sts_trk_re,
    input  wire [31:0] sts_trk_im,
    input  wire [31:0] sts_trk_index,
    input  wire        pld_trk_valid,
    input  wire [31:0] pld_trk_re,
    input  wire [31:0] pld_trk_im,
    input  wire [31:0] pld_trk_index,
    output reg         upd_valid,
    output reg  [31:0] upd_index,
    output reg  [23:0] upd_phase,
    output reg  [23:0] upd_freq
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"
  `include "trn_fe_tables.vh"

  localparam integer W = TRN_FE_VEC_W;
  localparam integer CW = TRN_FE_TRK_CNT_W;
  localparam [CW-1:0] CNT_FOLD = 5'd1;
  localparam [CW-1:0] CNT_FIRST = 5'd2;
  localparam [CW-1:0] CNT_LAST = CNT_FIRST + TRN_FE_VEC_ITER[CW-1:0] - 5'd1;
  localparam [CW-1:0] CNT_UPDATE = CNT_LAST + 5'd1;
  localparam [CW-1:0] CNT_LIMIT = CNT_UPDATE + 5'd1;
  localparam integer CORR_W = TRN_FE_CORR_W;
  localparam integer GEAR_W = TRN_FE_GEAR_W;
  localparam [GEAR_W-1:0] GEAR_MAX = {GEAR_W{1'b1}};

  // Pick one source, accumulator first
  reg        src_valid;
  reg [31:0] src_re;
  reg [31:0] src_im;
  reg [31:0] src_index;
  always @* begin
    src_valid = 1'b1;
    if (pac_trk_valid) begin
      src_re    = pac_trk_re;
      src_im    = pac_trk_im;
      src_index = pac_trk_index;
    end else if (sts_trk_valid) begin
      src_re    = sts_trk_re;
      src_im    = sts_trk_im;
      src_index = sts_trk_index;
    end else begin
      src_valid = pld_trk_valid;
      src_re    = pld_trk_re;
      src_im    = pld_trk_im;
      src_index = pld_trk_index;
    end
  end

  reg [CW-1:0] count;
  wire busy = (count != {CW{1'b0}});

  wire take = src_valid && active && trk_en && !busy && !start && !stop &&
      ((src_re != 32'd0) || (src_im != 32'd0));

  // Find the angle, one iteration per cycle
  reg [31:0] vec_re;
  reg [31:0] vec_im;
  reg signed [W-1:0] vec_x;
  reg signed [W-1:0] vec_y;
  reg [15:0] vec_z;

  wire [CW-1:0] iter = count - CNT_FIRST;
  wire [15:0] atan = TRN_FE_ATAN_TABLE[{iter[3:0], 4'd0}+:16];
  wire signed [W-1:0] x_shift = vec_x >>> iter;
  wire signed [W-1:0] y_shift = vec_y >>> iter;
  wire signed [W-1:0] re_wide = {{(W - 32) {vec_re[31]}}, vec_re};
  wire signed [W-1:0] im_wide = {{(W - 32) {vec_im[31]}}, vec_im};

  // Scale the angle into loop updates
  wire signed [23:0] angle_wide = {vec_z, 8'd0};

  // Step the gains down one gear every EVENTS events
  reg [7:0] events_taken;
  reg [3:0] gear_count;
  reg [GEAR_W-1:0] gear;
  wire [GEAR_W:0] kp_geared = {1'b0, gear} + {{(GEAR_W - 3) {1'b0}}, kp_start};
  wire [GEAR_W+1:0] ki_geared = {1'b0, gear, 1'b0} + {{(GEAR_W - 3) {1'b0}}, ki_start};
  wire [3:0] kp_use = (gear_events == 4'd0 || kp_geared >= {{(GEAR_W - 3) {1'b0}}, kp_shift}) ?
      kp_shift : kp_geared[3:0];
  wire [4:0] ki_use = (gear_events == 4'd0 || ki_geared >= {{(GEAR_W - 3) {1'b0}}, ki_shift}) ?
      ki_shift : ki_geared[4:0];

  // Hold the frequency correction within the limit
  // The room above and below the correction is registered while the next event converts, so the
  // limit step is one compare and one add.
  reg signed [23:0] df_raw;
  reg signed [CORR_W-1:0] corr;
  reg signed [CORR_W:0] room_up;
  reg signed [CORR_W:0] room_down;
  wire signed [CORR_W:0] limit_pos = {2'b00, freq_limit};
  wire signed [23:0] room_up_wide = {{(23 - CORR_W) {room_up[CORR_W]}}, room_up};
  wire signed [23:0] room_down_wide = {{(23 - CORR_W) {room_down[CORR_W]}}, room_down};
  wire signed [CORR_W:0] corr_step = (df_raw > room_up_wide) ? room_up :
      (df_raw < room_down_wide) ? room_down : df_raw[CORR_W:0];
  wire signed [CORR_W-1:0] corr_next = corr + corr_step[CORR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_up   <= {(CORR_W + 1) {1'b0}};
      room_down <= {(CORR_W + 1) {1'b0}};
    end else begin
      room_up   <= limit_pos - {corr[CORR_W-1], corr};
      room_down <= -limit_pos - {corr[CORR_W-1], corr};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= {CW{1'b0}};
      vec_re    <= 32'd0;
      vec_im    <= 32'd0;
      vec_x     <= {W{1'b0}};
      vec_y     <= {W{1'b0}};
      vec_z     <= 16'd0;
      upd_valid <= 1'b0;
      upd_index <= 32'd0;
      upd_phase <= 24'd0;
      upd_freq  <= 24'd0;
      df_raw    <= 24'd0;
    end else if (start || stop) begin
      count     <= {CW{1'b0}};
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= 1'b0;
      if (take) begin
        count     <= CNT_FOLD;
        vec_re    <= src_re;
        vec_im    <= src_im;
        upd_index <= src_index;
      end else if (count == CNT_FOLD) begin
        count <= count + 5'd1;
        if (vec_re[31]) begin
          vec_x <= -re_wide;
          vec_y <= -im_wide;
          vec_z <= 16'h8000;
        end else begin
          vec_x <= re_wide;
          vec_y <= im_wide;
          vec_z <= 16'h0000;
        end
      end else if (count >= CNT_FIRST && count <= CNT_LAST) begin
        count <= count + 5'd1;
        if (vec_y < 0) begin
          vec_x <= vec_x - y_shift;
          vec_y <= vec_y + x_shift;
          vec_z <= vec_z - atan;
        end else begin
          vec_x <= vec_x + y_shift;
          vec_y <= vec_y - x_shift;
          vec_z <= vec_z + atan;
        end
      end else if (count == CNT_UPDATE) begin
        count     <= count + 5'd1;
        upd_phase <= angle_wide >>> kp_use;
        df_raw    <= angle_wide >>> ki_use;
      end else if (count == CNT_LIMIT) begin
        count    <= count + 5'd1;
        upd_freq <= {{(23 - CORR_W) {corr_step[CORR_W]}}, corr_step};
      end else if (busy) begin
        count     <= {CW{1'b0}};
        upd_valid <= 1'b1;
      end
    end
  end

  // Count the events and keep the correction since the load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_taken <= 8'd0;
      gear_count   <= 4'd0;
      gear         <= {GEAR_W{1'b0}};
      corr         <= {CORR_W{1'b0}};
    end else if (start) begin
      events_taken <= 8'd0;
      gear_count   <= 4'd0;
      gear         <= {GEAR_W{1'b0}};
      corr         <= {CORR_W{1'b0}};
    end else if (count == CNT_LIMIT && !stop) begin
      corr <= nco_load ? {CORR_W{1'b0}} : corr_next;
      if (events_taken != 8'hff) begin
        events_taken <= events_taken + 8'd1;
        if (gear_count + 4'd1 >= gear_events) begin
          gear_count <= 4'd0;
          if (gear != GEAR_MAX) gear <= gear + 1'b1;
        end else begin
          gear_count <= gear_count + 4'd1;
        end
      end
    end else if (nco_load) begin
      corr <= {CORR_W{1'b0}};
    end
  end

endmodule

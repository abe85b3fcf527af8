// Matched filter and search magnitude

module trn_acq_mf (
    clk,
    rst_n,
    active,
    open_clear,
    open_valid,
    open_index,
    s16,
    mag_shift,
    coef_en_q0,
    coef_neg_q0,
    coef_en_q1,
    coef_neg_q1,
    coef_en_q2,
    coef_neg_q2,
    coef_en_q3,
    coef_neg_q3,
    offsets,
    fe_i,
    fe_q,
    fe_index,
    fe_time,
    fe_sync,
    quarters_i_s2,
    quarters_q_s2,
    index_s2,
    pulse_i_s4,
    pulse_q_s4,
    acq_mf_i,
    acq_mf_q,
    acq_mag,
    acq_mf_index,
    acq_mf_time,
    acq_mf_sync
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_acq_defs.vh"

  localparam integer LANE_BITS = TRN_LANES * TRN_SMP_W;
  localparam integer TAP_BITS = ACQ_TAPS * TRN_SMP_W;
  localparam integer QUARTER_BITS = ACQ_QUARTERS * TRN_QSUM_W;
  localparam integer PULSE_W = ACQ_PULSE_W;
  localparam integer SQUARE_W = 2 * PULSE_W;
  localparam integer POWER_W = SQUARE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire open_clear;
  input wire open_valid;
  input wire [TRN_INDEX_W-1:0] open_index;
  input wire s16;
  input wire [TRN_ACQ_MAG_SHIFT_W-1:0] mag_shift;
  input wire [ACQ_Q0_TAPS-1:0] coef_en_q0;
  input wire [ACQ_Q0_TAPS-1:0] coef_neg_q0;
  input wire [ACQ_Q1_TAPS-1:0] coef_en_q1;
  input wire [ACQ_Q1_TAPS-1:0] coef_neg_q1;
  input wire [ACQ_Q2_TAPS-1:0] coef_en_q2;
  input wire [ACQ_Q2_TAPS-1:0] coef_neg_q2;
  input wire [ACQ_Q3_TAPS-1:0] coef_en_q3;
  input wire [ACQ_Q3_TAPS-1:0] coef_neg_q3;
  input wire [QUARTER_BITS-1:0] offsets;
  input wire [LANE_BITS-1:0] fe_i;
  input wire [LANE_BITS-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire [TRN_TIME_W-1:0] fe_time;
  input wire fe_sync;
  output wire [TRN_LANES*QUARTER_BITS-1:0] quarters_i_s2;
  output wire [TRN_LANES*QUARTER_BITS-1:0] quarters_q_s2;
  output wire [TRN_INDEX_W-1:0] index_s2;
  output wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_i_s4;
  output wire [TRN_LANES*ACQ_PULSE_W-1:0] pulse_q_s4;
  output reg [TRN_LANES*TRN_MF_W-1:0] acq_mf_i;
  output reg [TRN_LANES*TRN_MF_W-1:0] acq_mf_q;
  output reg [TRN_LANES*TRN_MAG_W-1:0] acq_mag;
  output wire [TRN_INDEX_W-1:0] acq_mf_index;
  output wire [TRN_TIME_W-1:0] acq_mf_time;
  output wire acq_mf_sync;

  wire [TRN_LANES*TAP_BITS-1:0] taps_i;
  wire [TRN_LANES*TAP_BITS-1:0] taps_q;
  reg [TRN_INDEX_W-1:0] index_pipe[0:ACQ_MF_LAT-1];
  reg [TRN_TIME_W-1:0] time_pipe[0:ACQ_MF_LAT-1];
  reg [ACQ_MF_LAT-1:0] sync_pipe;
  reg [TRN_LANES*TRN_MF_W-1:0] mf_i_s4;
  reg [TRN_LANES*TRN_MF_W-1:0] mf_q_s4;
  reg [TRN_LANES*SQUARE_W-1:0] square_i_s4;
  reg [TRN_LANES*SQUARE_W-1:0] square_q_s4;
  reg [TRN_LANES-1:0] lane_open_s4;
  reg [TRN_LANES-1:0] lane_open_next;
  reg open_flag;
  reg open_flag_next;
  wire [TRN_INDEX_W-1:0] open_distance;
  wire [TRN_LANES-1:0] lane_reached;
  wire [(TRN_LANES+2)*TRN_MF_W-1:0] port_i;
  wire [(TRN_LANES+2)*TRN_MF_W-1:0] port_q;
  wire [TRN_LANES*TRN_MF_W-1:0] mf_i_s3;
  wire [TRN_LANES*TRN_MF_W-1:0] mf_q_s3;
  reg [TRN_LANES*PULSE_W-1:0] pulse_i_s3;
  reg [TRN_LANES*PULSE_W-1:0] pulse_q_s3;

  integer stage;
  genvar lane;

  // Carry index and time base beside the samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < ACQ_MF_LAT; stage = stage + 1) begin
        index_pipe[stage] <= {TRN_INDEX_W{1'b0}};
        time_pipe[stage]  <= {TRN_TIME_W{1'b0}};
      end
      sync_pipe <= {ACQ_MF_LAT{1'b0}};
    end else begin
      index_pipe[0] <= fe_index;
      time_pipe[0]  <= fe_time;
      for (stage = 1; stage < ACQ_MF_LAT; stage = stage + 1) begin
        index_pipe[stage] <= index_pipe[stage-1];
        time_pipe[stage]  <= time_pipe[stage-1];
      end
      sync_pipe <= {sync_pipe[ACQ_MF_LAT-2:0], fe_sync};
    end
  end

  assign index_s2 = index_pipe[2];
  assign pulse_i_s4 = pulse_i_s3;
  assign pulse_q_s4 = pulse_q_s3;
  assign acq_mf_index = index_pipe[ACQ_MF_LAT-1];
  assign acq_mf_time = time_pipe[ACQ_MF_LAT-1];
  assign acq_mf_sync = sync_pipe[ACQ_MF_LAT-1];

  // Delay line
  trn_acq_line line (
      .clk   (clk),
      .enable(active),
      .s16   (s16),
      .fe_i  (fe_i),
      .fe_q  (fe_q),
      .taps_i(taps_i),
      .taps_q(taps_q)
  );

  // Filter each lane and rail
  generate
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin : g_lane
      trn_acq_mf_rail rail_i (
          .clk        (clk),
          .taps       (taps_i[lane*TAP_BITS+:TAP_BITS]),
          .coef_en_q0 (coef_en_q0),
          .coef_neg_q0(coef_neg_q0),
          .coef_en_q1 (coef_en_q1),
          .coef_neg_q1(coef_neg_q1),
          .coef_en_q2 (coef_en_q2),
          .coef_neg_q2(coef_neg_q2),
          .coef_en_q3 (coef_en_q3),
          .coef_neg_q3(coef_neg_q3),
          .offsets    (offsets),
          .quarters_s2(quarters_i_s2[lane*QUARTER_BITS+:QUARTER_BITS]),
          .mf_s3      (mf_i_s3[lane*TRN_MF_W+:TRN_MF_W])
      );

      trn_acq_mf_rail rail_q (
          .clk        (clk),
          .taps       (taps_q[lane*TAP_BITS+:TAP_BITS]),
          .coef_en_q0 (coef_en_q0),
          .coef_neg_q0(coef_neg_q0),
          .coef_en_q1 (coef_en_q1),
          .coef_neg_q1(coef_neg_q1),
          .coef_en_q2 (coef_en_q2),
          .coef_neg_q2(coef_neg_q2),
          .coef_en_q3 (coef_en_q3),
          .coef_neg_q3(coef_neg_q3),
          .offsets    (offsets),
          .quarters_s2(quarters_q_s2[lane*QUARTER_BITS+:QUARTER_BITS]),
          .mf_s3      (mf_q_s3[lane*TRN_MF_W+:TRN_MF_W])
      );

      // Pulse filter on the outputs as they will leave, for the magnitudes of the next cycle
      wire [TRN_MF_W-1:0] older_i = port_i[lane*TRN_MF_W+:TRN_MF_W];
      wire [TRN_MF_W-1:0] middle_i = port_i[(lane+1)*TRN_MF_W+:TRN_MF_W];
      wire [TRN_MF_W-1:0] newer_i = port_i[(lane+2)*TRN_MF_W+:TRN_MF_W];
      wire [TRN_MF_W-1:0] older_q = port_q[lane*TRN_MF_W+:TRN_MF_W];
      wire [TRN_MF_W-1:0] middle_q = port_q[(lane+1)*TRN_MF_W+:TRN_MF_W];
      wire [TRN_MF_W-1:0] newer_q = port_q[(lane+2)*TRN_MF_W+:TRN_MF_W];

      always @(posedge clk) begin
        pulse_i_s3[lane*PULSE_W+:PULSE_W] <= {{2{older_i[TRN_MF_W-1]}}, older_i} +
            {middle_i[TRN_MF_W-1], middle_i, 1'b0} + {{2{newer_i[TRN_MF_W-1]}}, newer_i};
        pulse_q_s3[lane*PULSE_W+:PULSE_W] <= {{2{older_q[TRN_MF_W-1]}}, older_q} +
            {middle_q[TRN_MF_W-1], middle_q, 1'b0} + {{2{newer_q[TRN_MF_W-1]}}, newer_q};
      end

      // Square both rails
      always @(posedge clk) begin
        mf_i_s4[lane*TRN_MF_W+:TRN_MF_W] <= mf_i_s3[lane*TRN_MF_W+:TRN_MF_W];
        mf_q_s4[lane*TRN_MF_W+:TRN_MF_W] <= mf_q_s3[lane*TRN_MF_W+:TRN_MF_W];
        square_i_s4[lane*SQUARE_W+:SQUARE_W] <= $signed(
            pulse_i_s3[lane*PULSE_W+:PULSE_W]
        ) * $signed(
            pulse_i_s3[lane*PULSE_W+:PULSE_W]
        );
        square_q_s4[lane*SQUARE_W+:SQUARE_W] <= $signed(
            pulse_q_s3[lane*PULSE_W+:PULSE_W]
        ) * $signed(
            pulse_q_s3[lane*PULSE_W+:PULSE_W]
        );
      end

      // Form the magnitude, zero until the lane opens
      wire [  POWER_W-1:0] power;
      wire [  POWER_W-1:0] power_shifted;
      wire [TRN_MAG_W-1:0] magnitude;

      assign power = {1'b0, square_i_s4[lane*SQUARE_W+:SQUARE_W]} +
          {1'b0, square_q_s4[lane*SQUARE_W+:SQUARE_W]};
      assign power_shifted = power >> mag_shift;
      assign magnitude = (power_shifted > {{(POWER_W - TRN_MAG_W) {1'b0}}, ACQ_MAG_MAX}) ?
          ACQ_MAG_MAX[TRN_MAG_W-1:0] :
          power_shifted[TRN_MAG_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acq_mf_i[lane*TRN_MF_W+:TRN_MF_W]  <= {TRN_MF_W{1'b0}};
          acq_mf_q[lane*TRN_MF_W+:TRN_MF_W]  <= {TRN_MF_W{1'b0}};
          acq_mag[lane*TRN_MAG_W+:TRN_MAG_W] <= {TRN_MAG_W{1'b0}};
        end else if (lane_open_s4[lane] && !open_clear) begin
          acq_mf_i[lane*TRN_MF_W+:TRN_MF_W]  <= mf_i_s4[lane*TRN_MF_W+:TRN_MF_W];
          acq_mf_q[lane*TRN_MF_W+:TRN_MF_W]  <= mf_q_s4[lane*TRN_MF_W+:TRN_MF_W];
          acq_mag[lane*TRN_MAG_W+:TRN_MAG_W] <= magnitude;
        end else begin
          acq_mf_i[lane*TRN_MF_W+:TRN_MF_W]  <= {TRN_MF_W{1'b0}};
          acq_mf_q[lane*TRN_MF_W+:TRN_MF_W]  <= {TRN_MF_W{1'b0}};
          acq_mag[lane*TRN_MAG_W+:TRN_MAG_W] <= {TRN_MAG_W{1'b0}};
        end
      end
    end
  endgenerate

  // Open the outputs from index O on
  assign open_distance   = index_pipe[3] - open_index;
  assign lane_reached[0] = ~open_distance[TRN_INDEX_W-1];
  assign lane_reached[1] = lane_reached[0] | (open_distance == {TRN_INDEX_W{1'b1}});
  assign lane_reached[2] = lane_reached[1] | (open_distance == {{(TRN_INDEX_W - 1) {1'b1}}, 1'b0});

  always @(*) begin
    if (open_clear) begin
      open_flag_next = 1'b0;
      lane_open_next = {TRN_LANES{1'b0}};
    end else if (open_flag) begin
      open_flag_next = 1'b1;
      lane_open_next = {TRN_LANES{1'b1}};
    end else if (open_valid) begin
      open_flag_next = lane_reached[2];
      lane_open_next = lane_reached;
    end else begin
      open_flag_next = 1'b0;
      lane_open_next = {TRN_LANES{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_flag <= 1'b0;
      lane_open_s4 <= {TRN_LANES{1'b0}};
    end else begin
      open_flag <= open_flag_next;
      lane_open_s4 <= lane_open_next;
    end
  end

  // Mask the outputs that will not leave the unit. The two newest outputs of the cycle before
  // are already masked as they leave, the current ones by the open state they will get.
  generate
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin : g_port
      assign port_i[(lane+2)*TRN_MF_W+:TRN_MF_W] = lane_open_next[lane] ?
          mf_i_s3[lane*TRN_MF_W+:TRN_MF_W] : {TRN_MF_W{1'b0}};
      assign port_q[(lane+2)*TRN_MF_W+:TRN_MF_W] = lane_open_next[lane] ?
          mf_q_s3[lane*TRN_MF_W+:TRN_MF_W] : {TRN_MF_W{1'b0}};
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_port_before
      assign port_i[lane*TRN_MF_W+:TRN_MF_W] = (lane_open_s4[lane+1] && !open_clear) ?
          mf_i_s4[(lane+1)*TRN_MF_W+:TRN_MF_W] : {TRN_MF_W{1'b0}};
      assign port_q[lane*TRN_MF_W+:TRN_MF_W] = (lane_open_s4[lane+1] && !open_clear) ?
          mf_q_s4[(lane+1)*TRN_MF_W+:TRN_MF_W] : {TRN_MF_W{1'b0}};
    end
  endgenerate

endmodule

// Payload pulse positions

module trn_pld_soft_pos (
    clk,
    rst_n,
    seq_start,
    ctl_kill,
    cfg_frame_pld_en,
    ctl_lead,
    pac_sfd,
    pac_sfd_index,
    fe_i,
    fe_q,
    fe_index,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    wgt_valid,
    wgt_finger,
    pos_state,
    pos_run,
    pos_keep,
    pos_i,
    pos_q,
    pos_index,
    pos_lane0,
    pos_lane1,
    pos_lane2
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"
  `include "trn_funcs.vh"

  localparam integer DELTA_W = 3;
  localparam integer FINGER_W = TRN_POS_W + 2;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire ctl_kill;
  input wire cfg_frame_pld_en;
  input wire [TRN_INDEX_W-1:0] ctl_lead;
  input wire pac_sfd;
  input wire [TRN_INDEX_W-1:0] pac_sfd_index;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire wgt_valid;
  input wire [FINGER_W-1:0] wgt_finger;
  output reg [TRN_PLD_POS_STATE_W-1:0] pos_state;
  output reg pos_run;
  output reg [TRN_LANES-1:0] pos_keep;
  output reg [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  output reg [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  output reg [TRN_INDEX_W-1:0] pos_index;
  output reg [TRN_PLD_POS_W-1:0] pos_lane0;
  output reg [TRN_PLD_POS_W-1:0] pos_lane1;
  output reg [TRN_PLD_POS_W-1:0] pos_lane2;

  // Input stage
  wire [TRN_LANES*TRN_SMP_W-1:0] in_i;
  wire [TRN_LANES*TRN_SMP_W-1:0] in_q;
  wire [TRN_INDEX_W-1:0] in_index;
  wire in_slip;
  wire in_late;
  wire [1:0] in_slip_lane;

  // Reference and slips
  wire [TRN_INDEX_W-1:0] sfd_index;
  reg [TRN_INDEX_W-1:0] reference;
  reg [TRN_INDEX_W-1:0] base;
  reg signed [DELTA_W-1:0] slip_delta;

  // Difference stage
  reg dif_run;
  reg [TRN_LANES-1:0] dif_drop;
  reg [TRN_LANES*TRN_SMP_W-1:0] dif_i;
  reg [TRN_LANES*TRN_SMP_W-1:0] dif_q;
  reg [TRN_INDEX_W-1:0] dif_index;
  reg [TRN_INDEX_W-1:0] dif_diff;
  reg [TRN_LANE_OFFSET_W-1:0] dif_offset0;
  reg [TRN_LANE_OFFSET_W-1:0] dif_offset1;
  reg [TRN_LANE_OFFSET_W-1:0] dif_offset2;

  wire signed [DELTA_W-1:0] step_now;
  wire signed [DELTA_W-1:0] record_step0;
  wire signed [DELTA_W-1:0] record_step1;
  wire [TRN_INDEX_W-1:0] step_wide;
  wire [TRN_INDEX_W-1:0] finger_wide;
  wire [TRN_INDEX_W-1:0] lane0_full;
  wire [TRN_INDEX_W-1:0] lane1_full;
  wire [TRN_INDEX_W-1:0] lane2_full;

  // Track the samples and the slips around the SFD
  trn_slip_track u_slips (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .trk_wait(pos_state == TRN_PLD_POS_WAIT),
      .trk_capture(pos_state == TRN_PLD_POS_WAIT && pac_sfd && !ctl_kill && !seq_start),
      .pac_sfd_index(pac_sfd_index),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .in_i(in_i),
      .in_q(in_q),
      .in_index(in_index),
      .in_slip(in_slip),
      .in_late(in_late),
      .in_slip_lane(in_slip_lane),
      .sfd_index(sfd_index),
      .step_now(step_now),
      .record_step0(record_step0),
      .record_step1(record_step1)
  );

  // Follow the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_state <= TRN_PLD_POS_IDLE;
    end else if (seq_start) begin
      pos_state <= cfg_frame_pld_en ? TRN_PLD_POS_WAIT : TRN_PLD_POS_IDLE;
    end else if (ctl_kill) begin
      pos_state <= TRN_PLD_POS_IDLE;
    end else begin
      case (pos_state)
        TRN_PLD_POS_WAIT: begin
          if (pac_sfd) begin
            pos_state <= TRN_PLD_POS_LOAD;
          end
        end
        TRN_PLD_POS_LOAD: pos_state <= TRN_PLD_POS_ARM;
        TRN_PLD_POS_ARM: pos_state <= TRN_PLD_POS_TRACK;
        TRN_PLD_POS_TRACK: begin
          if (wgt_valid) begin
            pos_state <= TRN_PLD_POS_RUN;
          end
        end
        default: pos_state <= pos_state;
      endcase
    end
  end

  assign step_wide   = {{(TRN_INDEX_W - DELTA_W) {step_now[DELTA_W-1]}}, step_now};
  assign finger_wide = {{(TRN_INDEX_W - FINGER_W) {wgt_finger[FINGER_W-1]}}, wgt_finger};

  // Place the payload origin, then follow each slip
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= {TRN_INDEX_W{1'b0}};
      slip_delta <= {DELTA_W{1'b0}};
      base <= {TRN_INDEX_W{1'b0}};
    end else if (pos_state == TRN_PLD_POS_LOAD) begin
      reference  <= sfd_index + ctl_lead;
      slip_delta <= record_step0 + record_step1 + step_now;
    end else if (pos_state == TRN_PLD_POS_ARM) begin
      base <= reference + {{(TRN_INDEX_W - DELTA_W) {slip_delta[DELTA_W-1]}}, slip_delta} +
          step_wide;
    end else if (pos_state == TRN_PLD_POS_TRACK && wgt_valid) begin
      base <= base + finger_wide + step_wide;
    end else begin
      base <= base + step_wide;
    end
  end

  // Subtract the origin from lane 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dif_run <= 1'b0;
      dif_drop <= {TRN_LANES{1'b0}};
      dif_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      dif_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      dif_index <= {TRN_INDEX_W{1'b0}};
      dif_diff <= {TRN_INDEX_W{1'b0}};
      dif_offset0 <= {TRN_LANE_OFFSET_W{1'b0}};
      dif_offset1 <= {TRN_LANE_OFFSET_W{1'b0}};
      dif_offset2 <= {TRN_LANE_OFFSET_W{1'b0}};
    end else begin
      dif_run <= (pos_state == TRN_PLD_POS_RUN) && !ctl_kill && !seq_start;
      dif_drop[0] <= in_slip && in_late && in_slip_lane == 2'd0;
      dif_drop[1] <= in_slip && in_late && in_slip_lane == 2'd1;
      dif_drop[2] <= in_slip && in_late && in_slip_lane == 2'd2;
      dif_i <= in_i;
      dif_q <= in_q;
      dif_index <= in_index;
      dif_diff <= in_index - base;
      dif_offset0 <= trn_lane_offset(2'd0, in_slip, in_late, in_slip_lane);
      dif_offset1 <= trn_lane_offset(2'd1, in_slip, in_late, in_slip_lane);
      dif_offset2 <= trn_lane_offset(2'd2, in_slip, in_late, in_slip_lane);
    end
  end

  // Add the lane offsets and keep the lanes inside the payload range
  assign lane0_full = dif_diff +
      {{(TRN_INDEX_W - TRN_LANE_OFFSET_W) {dif_offset0[TRN_LANE_OFFSET_W-1]}}, dif_offset0};
  assign lane1_full = dif_diff +
      {{(TRN_INDEX_W - TRN_LANE_OFFSET_W) {dif_offset1[TRN_LANE_OFFSET_W-1]}}, dif_offset1};
  assign lane2_full = dif_diff +
      {{(TRN_INDEX_W - TRN_LANE_OFFSET_W) {dif_offset2[TRN_LANE_OFFSET_W-1]}}, dif_offset2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_run <= 1'b0;
      pos_keep <= {TRN_LANES{1'b0}};
      pos_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      pos_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      pos_index <= {TRN_INDEX_W{1'b0}};
      pos_lane0 <= {TRN_PLD_POS_W{1'b0}};
      pos_lane1 <= {TRN_PLD_POS_W{1'b0}};
      pos_lane2 <= {TRN_PLD_POS_W{1'b0}};
    end else begin
      pos_run <= dif_run && !ctl_kill && !seq_start;
      pos_keep[0] <= dif_run && !dif_drop[0] && (lane0_full[TRN_INDEX_W-1:TRN_PLD_POS_W] == 0);
      pos_keep[1] <= dif_run && !dif_drop[1] && (lane1_full[TRN_INDEX_W-1:TRN_PLD_POS_W] == 0);
      pos_keep[2] <= dif_run && !dif_drop[2] && (lane2_full[TRN_INDEX_W-1:TRN_PLD_POS_W] == 0);
      pos_i <= dif_i;
      pos_q <= dif_q;
      pos_index <= dif_index;
      pos_lane0 <= lane0_full[TRN_PLD_POS_W-1:0];
      pos_lane1 <= lane1_full[TRN_PLD_POS_W-1:0];
      pos_lane2 <= lane2_full[TRN_PLD_POS_W-1:0];
    end
  end

endmodule

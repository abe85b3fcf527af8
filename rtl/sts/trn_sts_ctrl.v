// Sequence unit attempt control and window positions

module trn_sts_ctrl (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_s16,
    cfg_frame_sts_blocks,
    cfg_sts_fresh,
    cfg_sts_trk_en,
    pac_sfd,
    pac_sfd_index,
    pac_peak_tap,
    pac_slip_pending,
    fe_i,
    fe_q,
    fe_index,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    win_end,
    ctl_state,
    ctl_clear,
    ctl_kill,
    ctl_blocks,
    ctl_trk_en,
    pos_run,
    pos_keep,
    pos_i,
    pos_q,
    pos_index,
    pos_lane0,
    pos_lane1,
    pos_lane2,
    sts_key_used,
    sts_stale,
    ctl_sfd_index,
    ctl_reference
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_funcs.vh"

  localparam integer DELTA_W = 3;
  localparam integer OFFSET_EXT_W = TRN_STS_POS_W - TRN_LANE_OFFSET_W;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire cfg_frame_s16;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_frame_sts_blocks;
  input wire cfg_sts_fresh;
  input wire cfg_sts_trk_en;
  input wire pac_sfd;
  input wire [TRN_INDEX_W-1:0] pac_sfd_index;
  input wire [TRN_POS_W-1:0] pac_peak_tap;
  input wire [1:0] pac_slip_pending;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire win_end;
  output reg [TRN_STS_STATE_W-1:0] ctl_state;
  output wire ctl_clear;
  output wire ctl_kill;
  output reg [TRN_STS_BLOCK_W-1:0] ctl_blocks;
  output reg ctl_trk_en;
  output reg pos_run;
  output reg [TRN_LANES-1:0] pos_keep;
  output reg [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  output reg [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  output reg [TRN_INDEX_W-1:0] pos_index;
  output reg [TRN_STS_POS_W-1:0] pos_lane0;
  output reg [TRN_STS_POS_W-1:0] pos_lane1;
  output reg [TRN_STS_POS_W-1:0] pos_lane2;
  output reg sts_key_used;
  output reg sts_stale;
  output wire [TRN_INDEX_W-1:0] ctl_sfd_index;
  output wire [TRN_STS_POS_W-1:0] ctl_reference;

  // Input stage
  wire [TRN_LANES*TRN_SMP_W-1:0] in_i;
  wire [TRN_LANES*TRN_SMP_W-1:0] in_q;
  wire [TRN_INDEX_W-1:0] in_index;
  wire in_slip;
  wire in_late;
  wire [1:0] in_slip_lane;

  // Attempt configuration and reference
  reg s16;
  wire [TRN_INDEX_W-1:0] sfd_index;
  reg [TRN_POS_W-1:0] peak_tap;
  reg [1:0] slip_pending;
  reg [TRN_STS_POS_W-1:0] reference;
  reg [TRN_STS_POS_W-1:0] base;
  reg signed [DELTA_W-1:0] slip_delta;

  wire signed [DELTA_W-1:0] step_now;
  wire signed [DELTA_W-1:0] record_step0;
  wire signed [DELTA_W-1:0] record_step1;
  wire [TRN_STS_POS_W-1:0] lead_samples;
  wire [TRN_STS_POS_W-1:0] difference;
  wire [TRN_STS_BLOCK_W-1:0] blocks_clamped;
  wire [TRN_LANE_OFFSET_W-1:0] offset0;
  wire [TRN_LANE_OFFSET_W-1:0] offset1;
  wire [TRN_LANE_OFFSET_W-1:0] offset2;
  wire sfd_taken;

  assign sfd_taken = (ctl_state == TRN_STS_WAIT) && pac_sfd && !ctl_kill;
  assign ctl_clear = (ctl_state == TRN_STS_LOAD);
  assign ctl_kill = seq_start || seq_stop;
  assign ctl_sfd_index = sfd_index;
  assign ctl_reference = reference;

  // Track the samples and the slips around the SFD
  trn_slip_track u_slips (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .trk_wait(ctl_state == TRN_STS_WAIT),
      .trk_capture(sfd_taken),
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

  // Attempt state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state <= TRN_STS_IDLE;
    end else if (seq_start) begin
      ctl_state <= TRN_STS_WAIT;
    end else if (seq_stop) begin
      ctl_state <= TRN_STS_IDLE;
    end else begin
      case (ctl_state)
        TRN_STS_WAIT: begin
          if (pac_sfd) begin
            ctl_state <= TRN_STS_LOAD;
          end
        end
        TRN_STS_LOAD: ctl_state <= TRN_STS_ARM;
        TRN_STS_ARM: ctl_state <= TRN_STS_RUN;
        TRN_STS_RUN: begin
          if (win_end) begin
            ctl_state <= TRN_STS_DONE;
          end
        end
        default: ctl_state <= ctl_state;
      endcase
    end
  end

  // Register the configuration at the start of an attempt
  assign blocks_clamped = trn_sts_blocks_clamp(cfg_frame_sts_blocks);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s16 <= 1'b0;
      ctl_blocks <= {TRN_STS_BLOCK_W{1'b0}};
      ctl_trk_en <= 1'b0;
      sts_stale <= 1'b0;
    end else if (seq_start) begin
      s16 <= cfg_frame_s16;
      ctl_blocks <= blocks_clamped;
      ctl_trk_en <= cfg_sts_trk_en;
      sts_stale <= !cfg_sts_fresh;
    end
  end

  // Mark the key used at the SFD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_key_used <= 1'b0;
    end else begin
      sts_key_used <= sfd_taken;
    end
  end

  // Capture the peak and the pending slip at the SFD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_tap <= {TRN_POS_W{1'b0}};
      slip_pending <= 2'd0;
    end else if (sfd_taken) begin
      peak_tap <= pac_peak_tap;
      slip_pending <= pac_slip_pending;
    end
  end

  assign lead_samples = s16 ? (2 * 16 + TRN_STS_GAP_SAMPLES) : (2 * 4 + TRN_STS_GAP_SAMPLES);

  // Place the window after the SFD, then follow each slip
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= {TRN_STS_POS_W{1'b0}};
      slip_delta <= {DELTA_W{1'b0}};
      base <= {TRN_STS_POS_W{1'b0}};
    end else if (ctl_state == TRN_STS_LOAD) begin
      reference <= sfd_index + {22'd0, peak_tap} + {{30{slip_pending[1]}}, slip_pending} +
          lead_samples;
      slip_delta <= record_step0 + record_step1 + step_now;
    end else if (ctl_state == TRN_STS_ARM) begin
      base <= reference + {{(TRN_STS_POS_W - DELTA_W) {slip_delta[DELTA_W-1]}}, slip_delta} +
          {{(TRN_STS_POS_W - DELTA_W) {step_now[DELTA_W-1]}}, step_now};
    end else begin
      base <= base + {{(TRN_STS_POS_W - DELTA_W) {step_now[DELTA_W-1]}}, step_now};
    end
  end

  // Compute the position of each lane, a late slip drops its own sample
  assign difference = in_index - base;
  assign offset0 = trn_lane_offset(2'd0, in_slip, in_late, in_slip_lane);
  assign offset1 = trn_lane_offset(2'd1, in_slip, in_late, in_slip_lane);
  assign offset2 = trn_lane_offset(2'd2, in_slip, in_late, in_slip_lane);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_run <= 1'b0;
      pos_keep <= {TRN_LANES{1'b0}};
      pos_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      pos_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      pos_index <= {TRN_INDEX_W{1'b0}};
      pos_lane0 <= {TRN_STS_POS_W{1'b0}};
      pos_lane1 <= {TRN_STS_POS_W{1'b0}};
      pos_lane2 <= {TRN_STS_POS_W{1'b0}};
    end else begin
      pos_run <= (ctl_state == TRN_STS_RUN) && !ctl_kill && !win_end;
      pos_keep[0] <= !(in_slip && in_late && in_slip_lane == 2'd0);
      pos_keep[1] <= !(in_slip && in_late && in_slip_lane == 2'd1);
      pos_keep[2] <= !(in_slip && in_late && in_slip_lane == 2'd2);
      pos_i <= in_i;
      pos_q <= in_q;
      pos_index <= in_index;
      pos_lane0 <= difference + {{OFFSET_EXT_W{offset0[TRN_LANE_OFFSET_W-1]}}, offset0};
      pos_lane1 <= difference + {{OFFSET_EXT_W{offset1[TRN_LANE_OFFSET_W-1]}}, offset1};
      pos_lane2 <= difference + {{OFFSET_EXT_W{offset2[TRN_LANE_OFFSET_W-1]}}, offset2};
    end
  end

endmodule

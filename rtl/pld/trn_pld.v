// Payload unit

module trn_pld (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_pld_en,
    cfg_frame_pld_burst,
    cfg_frame_l,
    cfg_frame_s16,
    cfg_frame_sts_blocks,
    cfg_pld_trk_en,
    cfg_pld_soft_shift,
    fe_i,
    fe_q,
    fe_index,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    pac_sfd,
    pac_sfd_index,
    fpt_pre_valid,
    fpt_fp,
    pld_rd_req,
    pld_rd_tap,
    pac_pld_rd_valid,
    pac_rd_data,
    pld_trk_valid,
    pld_trk_re,
    pld_trk_im,
    pld_trk_index,
    pld_length_valid,
    pld_length,
    pld_done,
    pld_error,
    pld_error_code,
    seq_pld_rd_addr,
    pld_rd_data,
    pld_status
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"
  `include "trn_pld_defs.vh"
  `include "trn_funcs.vh"

  localparam integer TAPS_W = TRN_POS_W + 1;
  localparam integer FINGER_W = TRN_POS_W + 2;
  localparam integer NUMBER_W = TRN_PLD_STEP_W + 1;
  localparam integer PAIR_W = 2 * TRN_PLD_WEIGHT_W;
  localparam integer LONG_TAPS_W = TRN_L_W + 5;
  localparam integer STEPS_LONGEST = 8 * (TRN_PLD_MAX + TRN_PLD_HEAD_OCTETS) + TRN_PLD_TAIL_BITS;
  localparam [TRN_PLD_STEP_W-1:0] STEPS_MAX = STEPS_LONGEST[TRN_PLD_STEP_W-1:0];
  localparam [TRN_PLD_STEP_W-1:0] STEPS_FIRST_BLOCK = 11'd64;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire cfg_frame_pld_en;
  input wire [TRN_PLD_BURST_W-1:0] cfg_frame_pld_burst;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_frame_sts_blocks;
  input wire cfg_pld_trk_en;
  input wire [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] cfg_pld_soft_shift;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire pac_sfd;
  input wire [TRN_INDEX_W-1:0] pac_sfd_index;
  input wire fpt_pre_valid;
  input wire [15:0] fpt_fp;
  output wire pld_rd_req;
  output wire [TRN_POS_W-1:0] pld_rd_tap;
  input wire pac_pld_rd_valid;
  input wire [TRN_CIR_DATA_W*TRN_FPT_TAPS-1:0] pac_rd_data;
  output wire pld_trk_valid;
  output wire [TRN_PLD_TRK_W-1:0] pld_trk_re;
  output wire [TRN_PLD_TRK_W-1:0] pld_trk_im;
  output wire [TRN_INDEX_W-1:0] pld_trk_index;
  output wire pld_length_valid;
  output wire [TRN_PLD_LEN_W-1:0] pld_length;
  output wire pld_done;
  output wire pld_error;
  output wire [3:0] pld_error_code;
  input wire [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  output wire [31:0] pld_rd_data;
  output wire [TRN_PLD_STATUS_W-1:0] pld_status;

  // Attempt configuration
  reg ctl_enable;
  reg ctl_init;
  reg [TRN_PLD_BURST_W-1:0] ctl_burst;
  reg [TAPS_W-1:0] ctl_taps;
  reg [TAPS_W-1:0] ctl_taps_late;
  reg [TRN_INDEX_W-1:0] ctl_lead;
  reg ctl_trk_en;
  reg [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] ctl_soft_shift;
  reg vit_start;
  reg vit_stop;

  wire ctl_kill;
  wire [TRN_PLD_BURST_W-1:0] burst_clamped;
  wire [TRN_STS_BLOCK_W-1:0] blocks_clamped;
  wire [LONG_TAPS_W-1:0] taps_long;
  wire [LONG_TAPS_W-1:0] taps_late_long;
  wire [NUMBER_W-1:0] bit_limit;
  wire [NUMBER_W-1:0] trk_allow;
  wire [TRN_PLD_STEP_W-1:0] steps_handed;

  // Positions
  wire [TRN_PLD_POS_STATE_W-1:0] pos_state;
  wire pos_run;
  wire [TRN_LANES-1:0] pos_keep;
  wire [TRN_LANES*TRN_SMP_W-1:0] pos_i;
  wire [TRN_LANES*TRN_SMP_W-1:0] pos_q;
  wire [TRN_INDEX_W-1:0] pos_index;
  wire [TRN_PLD_POS_W-1:0] pos_lane0;
  wire [TRN_PLD_POS_W-1:0] pos_lane1;
  wire [TRN_PLD_POS_W-1:0] pos_lane2;

  // Weights
  wire [TRN_PLD_WGT_STATE_W-1:0] wgt_state;
  wire wgt_valid;
  wire [FINGER_W-1:0] wgt_finger;
  wire [PAIR_W*TRN_PLD_FINGERS-1:0] wgt_weights;
  wire [TRN_PLD_SHIFT_W-1:0] wgt_shift;

  // Coded bits
  wire cmb_valid;
  wire [TRN_PLD_COMB_W-1:0] cmb_re;
  wire [TRN_PLD_COMB_W-1:0] cmb_im;
  wire [TRN_INDEX_W-1:0] cmb_index;
  wire [NUMBER_W-1:0] cmb_number;

  // Decoder
  wire vit_soft_valid;
  wire [TRN_PLD_SOFT_W-1:0] vit_soft_a;
  wire [TRN_PLD_SOFT_W-1:0] vit_soft_b;
  wire vit_bit_valid;
  wire vit_bit;
  wire vit_bit_last;

  // Octets
  wire [TRN_PLD_BUF_STATE_W-1:0] buf_state;
  wire buf_steps_known;
  wire [TRN_PLD_STEP_W-1:0] buf_steps;
  wire buf_end_valid;
  wire buf_stop;
  wire [TRN_PLD_STEP_W-1:0] vit_end_step;
  wire decoder_stop;
  wire unused_states;

  // Register the configuration at the start of an attempt
  assign burst_clamped = (cfg_frame_pld_burst > TRN_PLD_BURST_MAX_CODE[TRN_PLD_BURST_W-1:0]) ?
      TRN_PLD_BURST_MAX_CODE[TRN_PLD_BURST_W-1:0] : cfg_frame_pld_burst;
  assign blocks_clamped = trn_sts_blocks_clamp(cfg_frame_sts_blocks);
  assign taps_long = cfg_frame_s16 ? {cfg_frame_l, 5'd0} : {2'd0, cfg_frame_l, 3'd0};
  assign taps_late_long = cfg_frame_s16 ? {cfg_frame_l, 4'd0} + {1'b0, cfg_frame_l, 3'd0} :
      {2'd0, cfg_frame_l, 2'd0} + {3'd0, cfg_frame_l, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_enable <= 1'b0;
      ctl_burst <= {TRN_PLD_BURST_W{1'b0}};
      ctl_taps <= {TAPS_W{1'b0}};
      ctl_taps_late <= {TAPS_W{1'b0}};
      ctl_lead <= {TRN_INDEX_W{1'b0}};
      ctl_trk_en <= 1'b0;
      ctl_soft_shift <= {TRN_PLD_CFG_SOFT_SHIFT_W{1'b0}};
    end else if (seq_start) begin
      ctl_enable <= cfg_frame_pld_en;
      ctl_burst <= burst_clamped;
      ctl_taps <= taps_long[TAPS_W-1:0];
      ctl_taps_late <= taps_late_long[TAPS_W-1:0];
      ctl_lead <= (cfg_frame_s16 ? 32'd32 : 32'd8) + 2 * TRN_PLD_GAP_SAMPLES +
          {15'd0, blocks_clamped, 11'd0};
      ctl_trk_en <= cfg_pld_trk_en;
      ctl_soft_shift <= cfg_pld_soft_shift;
    end
  end

  // Start the decoder after the configuration is taken, stop it with the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_init  <= 1'b0;
      vit_start <= 1'b0;
      vit_stop  <= 1'b0;
    end else begin
      ctl_init  <= seq_start;
      vit_start <= seq_start && cfg_frame_pld_en;
      vit_stop  <= seq_stop && !seq_start && ctl_enable;
    end
  end

  assign ctl_kill = seq_start || seq_stop || buf_stop;

  // Hand over max(T, 64) steps once T is known
  assign steps_handed = !buf_steps_known ? STEPS_MAX :
      (buf_steps < STEPS_FIRST_BLOCK) ? STEPS_FIRST_BLOCK : buf_steps;
  assign bit_limit = {steps_handed, 1'b0};
  assign trk_allow = buf_steps_known ? {buf_steps, 1'b0} : {NUMBER_W{1'b0}};
  assign vit_end_step = buf_steps - 1'b1;
  assign decoder_stop = vit_stop || buf_stop;
  assign unused_states = ^{pos_state, wgt_state, buf_state, vit_bit_last,
                          taps_long[LONG_TAPS_W-1], taps_late_long[LONG_TAPS_W-1]};

  // Payload pulse positions
  trn_pld_soft_pos u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .ctl_kill(ctl_kill),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .ctl_lead(ctl_lead),
      .pac_sfd(pac_sfd),
      .pac_sfd_index(pac_sfd_index),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_index(fe_index),
      .fe_slip_valid(fe_slip_valid),
      .fe_slip_late(fe_slip_late),
      .fe_slip_index(fe_slip_index),
      .wgt_valid(wgt_valid),
      .wgt_finger(wgt_finger),
      .pos_state(pos_state),
      .pos_run(pos_run),
      .pos_keep(pos_keep),
      .pos_i(pos_i),
      .pos_q(pos_q),
      .pos_index(pos_index),
      .pos_lane0(pos_lane0),
      .pos_lane1(pos_lane1),
      .pos_lane2(pos_lane2)
  );

  // Finger weights from the preamble CIR
  trn_pld_soft_weight u_weight (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .ctl_kill(ctl_kill),
      .ctl_enable(ctl_enable),
      .ctl_taps(ctl_taps),
      .ctl_taps_late(ctl_taps_late),
      .ctl_burst(ctl_burst),
      .ctl_soft_shift(ctl_soft_shift),
      .fpt_pre_valid(fpt_pre_valid),
      .fpt_fp(fpt_fp),
      .pac_pld_rd_valid(pac_pld_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pld_rd_req(pld_rd_req),
      .pld_rd_tap(pld_rd_tap),
      .wgt_state(wgt_state),
      .wgt_valid(wgt_valid),
      .wgt_finger(wgt_finger),
      .wgt_weights(wgt_weights),
      .wgt_shift(wgt_shift)
  );

  // Finger combiner
  trn_pld_soft_comb u_comb (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_init(ctl_init),
      .ctl_kill(ctl_kill),
      .ctl_burst(ctl_burst),
      .ctl_bit_limit(bit_limit),
      .pos_run(pos_run),
      .pos_keep(pos_keep),
      .pos_i(pos_i),
      .pos_q(pos_q),
      .pos_index(pos_index),
      .pos_lane0(pos_lane0),
      .pos_lane1(pos_lane1),
      .pos_lane2(pos_lane2),
      .wgt_weights(wgt_weights),
      .cmb_valid(cmb_valid),
      .cmb_re(cmb_re),
      .cmb_im(cmb_im),
      .cmb_index(cmb_index),
      .cmb_number(cmb_number)
  );

  // Soft values and trellis steps
  trn_pld_soft u_soft (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_init(ctl_init),
      .ctl_kill(ctl_kill),
      .wgt_shift(wgt_shift),
      .cmb_valid(cmb_valid),
      .cmb_re(cmb_re),
      .cmb_number(cmb_number),
      .vit_soft_valid(vit_soft_valid),
      .vit_soft_a(vit_soft_a),
      .vit_soft_b(vit_soft_b)
  );

  // Carrier tracking error
  trn_pld_soft_trk u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_init(ctl_init),
      .ctl_kill(ctl_kill),
      .ctl_burst(ctl_burst),
      .ctl_trk_en(ctl_trk_en),
      .ctl_allow(trk_allow),
      .cmb_valid(cmb_valid),
      .cmb_re(cmb_re),
      .cmb_im(cmb_im),
      .cmb_index(cmb_index),
      .cmb_number(cmb_number),
      .pld_trk_valid(pld_trk_valid),
      .pld_trk_re(pld_trk_re),
      .pld_trk_im(pld_trk_im),
      .pld_trk_index(pld_trk_index)
  );

  // Viterbi decoder
  trn_pld_vit u_vit (
      .clk(clk),
      .rst_n(rst_n),
      .vit_start(vit_start),
      .vit_stop(decoder_stop),
      .vit_soft_valid(vit_soft_valid),
      .vit_soft_a(vit_soft_a),
      .vit_soft_b(vit_soft_b),
      .vit_end_valid(buf_end_valid),
      .vit_end_step(vit_end_step),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit(vit_bit),
      .vit_bit_last(vit_bit_last)
  );

  // Octets, length, CRC and buffer
  trn_pld_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .seq_stop(seq_stop),
      .cfg_frame_pld_en(cfg_frame_pld_en),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit(vit_bit),
      .wgt_valid(wgt_valid),
      .wgt_shift(wgt_shift),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .buf_state(buf_state),
      .buf_steps_known(buf_steps_known),
      .buf_steps(buf_steps),
      .buf_end_valid(buf_end_valid),
      .buf_stop(buf_stop),
      .pld_length_valid(pld_length_valid),
      .pld_length(pld_length),
      .pld_done(pld_done),
      .pld_error(pld_error),
      .pld_error_code(pld_error_code),
      .pld_rd_data(pld_rd_data),
      .pld_status(pld_status)
  );

endmodule

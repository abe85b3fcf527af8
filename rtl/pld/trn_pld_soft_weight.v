// Payload finger weights

module trn_pld_soft_weight (
    clk,
    rst_n,
    seq_start,
    ctl_kill,
    ctl_enable,
    ctl_taps,
    ctl_taps_late,
    ctl_burst,
    ctl_soft_shift,
    fpt_pre_valid,
    fpt_fp,
    pac_pld_rd_valid,
    pac_rd_data,
    pld_rd_req,
    pld_rd_tap,
    wgt_state,
    wgt_valid,
    wgt_finger,
    wgt_weights,
    wgt_shift
);

  `include "trn_defs.vh"
  `include "trn_pld_defs.vh"

  localparam integer TAPS_W = TRN_POS_W + 1;
  localparam integer FINGER_W = TRN_POS_W + 2;
  localparam integer FP_W = 16;
  localparam integer TAP_BITS_W = 5;
  localparam integer SQUARE_W = 2 * TRN_PLD_WEIGHT_W;
  localparam integer PAIR_W = 2 * TRN_PLD_WEIGHT_W;
  localparam integer WEIGHT_MAGNITUDE_BITS = TRN_PLD_WEIGHT_W - 1;
  localparam [TAP_BITS_W-1:0] WEIGHT_BITS = WEIGHT_MAGNITUDE_BITS[TAP_BITS_W-1:0];
  localparam [TAPS_W-1:0] LEAD_TAPS = TRN_PLD_FINGER_LEAD[TAPS_W-1:0];
  localparam [TAPS_W-1:0] GROUP_TAPS = TRN_FPT_TAPS[TAPS_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire ctl_kill;
  input wire ctl_enable;
  input wire [TAPS_W-1:0] ctl_taps;
  input wire [TAPS_W-1:0] ctl_taps_late;
  input wire [TRN_PLD_BURST_W-1:0] ctl_burst;
  input wire [TRN_PLD_CFG_SOFT_SHIFT_W-1:0] ctl_soft_shift;
  input wire fpt_pre_valid;
  input wire [FP_W-1:0] fpt_fp;
  input wire pac_pld_rd_valid;
  input wire [TRN_CIR_DATA_W*TRN_FPT_TAPS-1:0] pac_rd_data;
  output reg pld_rd_req;
  output reg [TRN_POS_W-1:0] pld_rd_tap;
  output reg [TRN_PLD_WGT_STATE_W-1:0] wgt_state;
  output wire wgt_valid;
  output reg [FINGER_W-1:0] wgt_finger;
  output reg [PAIR_W*TRN_PLD_FINGERS-1:0] wgt_weights;
  output reg [TRN_PLD_SHIFT_W-1:0] wgt_shift;

  reg [TAPS_W-1:0] group_tap;
  reg [TRN_PLD_FINGER_AW-1:0] lead;
  reg [TRN_CIR_DATA_W*TRN_PLD_FINGERS-1:0] finger_taps;
  reg [TRN_PLD_FINGER_AW-1:0] count;
  reg [TRN_CIR_W-1:0] magnitude_or;
  reg [TAP_BITS_W-1:0] weight_shift;
  reg [TRN_PLD_ENERGY_W-1:0] energy;

  wire [FP_W:0] rounded;
  wire [TAPS_W-1:0] nearest_raw;
  wire [TAPS_W-1:0] nearest;
  wire [TAPS_W-1:0] first_tap;
  wire [TAPS_W-1:0] second_tap;
  wire [FINGER_W-1:0] unwrapped;
  wire [TRN_CIR_W-1:0] head_i;
  wire [TRN_CIR_W-1:0] head_q;
  wire [TRN_CIR_W-1:0] abs_i;
  wire [TRN_CIR_W-1:0] abs_q;
  wire [TAP_BITS_W-1:0] magnitude_bits;
  wire [TRN_CIR_W-1:0] shifted_i;
  wire [TRN_CIR_W-1:0] shifted_q;
  wire signed [TRN_PLD_WEIGHT_W-1:0] weight_i;
  wire signed [TRN_PLD_WEIGHT_W-1:0] weight_q;
  wire signed [TRN_PLD_WEIGHT_W-1:0] newest_i;
  wire signed [TRN_PLD_WEIGHT_W-1:0] newest_q;
  wire add_newest;
  wire [SQUARE_W-1:0] square_i;
  wire [SQUARE_W-1:0] square_q;
  wire [TAP_BITS_W-1:0] energy_bits;
  wire [TRN_PLD_SHIFT_W-1:0] soft_shift;
  wire unused_fp;
  wire unused_high;

  // Number of significant bits of an unsigned value
  function automatic [TAP_BITS_W-1:0] bit_count;
    input [TRN_CIR_W-1:0] value;
    integer bit_index;
    begin
      bit_count = {TAP_BITS_W{1'b0}};
      for (bit_index = 0; bit_index < TRN_CIR_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_count = bit_index[TAP_BITS_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  assign wgt_valid = (wgt_state == TRN_PLD_WGT_READY);

  // Round the first path to a tap and unwrap it around P/4
  assign rounded = {1'b0, fpt_fp} + 17'd32;
  assign nearest_raw = rounded[FP_W:6];
  assign unused_fp = ^rounded[5:0];
  assign unused_high = ^{second_tap[TAPS_W-1], shifted_i[TRN_CIR_W-1:TRN_PLD_WEIGHT_W],
                        shifted_q[TRN_CIR_W-1:TRN_PLD_WEIGHT_W]};
  assign nearest = (nearest_raw >= ctl_taps) ? nearest_raw - ctl_taps : nearest_raw;
  assign unwrapped = (nearest >= ctl_taps_late) ? {1'b0, nearest} - {1'b0, ctl_taps} :
      {1'b0, nearest};
  assign first_tap = (nearest >= LEAD_TAPS) ? nearest - LEAD_TAPS : nearest + ctl_taps - LEAD_TAPS;
  assign second_tap = (group_tap + GROUP_TAPS >= ctl_taps) ? {TAPS_W{1'b0}} :
      group_tap + GROUP_TAPS;

  // Step through the reads, the scan and the scaling
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_state <= TRN_PLD_WGT_IDLE;
      count <= {TRN_PLD_FINGER_AW{1'b0}};
    end else if (seq_start || ctl_kill) begin
      wgt_state <= TRN_PLD_WGT_IDLE;
      count <= {TRN_PLD_FINGER_AW{1'b0}};
    end else begin
      case (wgt_state)
        TRN_PLD_WGT_IDLE: begin
          if (ctl_enable && fpt_pre_valid) begin
            wgt_state <= TRN_PLD_WGT_READ0;
          end
        end
        TRN_PLD_WGT_READ0: begin
          if (pac_pld_rd_valid) begin
            wgt_state <= TRN_PLD_WGT_READ1;
          end
        end
        TRN_PLD_WGT_READ1: begin
          if (pac_pld_rd_valid) begin
            wgt_state <= TRN_PLD_WGT_SCAN;
          end
        end
        TRN_PLD_WGT_SCAN: begin
          count <= count + 1'b1;
          if (&count) begin
            wgt_state <= TRN_PLD_WGT_SCALE;
          end
        end
        TRN_PLD_WGT_SCALE: wgt_state <= TRN_PLD_WGT_SHIFT;
        TRN_PLD_WGT_SHIFT: begin
          count <= count + 1'b1;
          if (&count) begin
            wgt_state <= TRN_PLD_WGT_SUM;
          end
        end
        TRN_PLD_WGT_SUM: wgt_state <= TRN_PLD_WGT_FINAL;
        TRN_PLD_WGT_FINAL: wgt_state <= TRN_PLD_WGT_READY;
        default: wgt_state <= wgt_state;
      endcase
    end
  end

  // Capture the finger position at the first path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_tap <= {TAPS_W{1'b0}};
      lead <= {TRN_PLD_FINGER_AW{1'b0}};
      wgt_finger <= {FINGER_W{1'b0}};
    end else if (wgt_state == TRN_PLD_WGT_IDLE && ctl_enable && fpt_pre_valid && !seq_start &&
                 !ctl_kill) begin
      group_tap <= {first_tap[TAPS_W-1:TRN_PLD_FINGER_AW], {TRN_PLD_FINGER_AW{1'b0}}};
      lead <= first_tap[TRN_PLD_FINGER_AW-1:0];
      wgt_finger <= unwrapped - {1'b0, LEAD_TAPS};
    end
  end

  // Request the two groups of eight taps, one at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pld_rd_req <= 1'b0;
      pld_rd_tap <= {TRN_POS_W{1'b0}};
    end else if (pac_pld_rd_valid || seq_start || ctl_kill) begin
      pld_rd_req <= 1'b0;
    end else if (wgt_state == TRN_PLD_WGT_READ0 && !pld_rd_req) begin
      pld_rd_req <= 1'b1;
      pld_rd_tap <= group_tap[TRN_POS_W-1:0];
    end else if (wgt_state == TRN_PLD_WGT_READ1 && !pld_rd_req) begin
      pld_rd_req <= 1'b1;
      pld_rd_tap <= second_tap[TRN_POS_W-1:0];
    end
  end

  // Keep the taps that fall on fingers
  always @(posedge clk or negedge rst_n) begin : keep_fingers
    integer finger;
    integer slot;
    if (!rst_n) begin
      finger_taps <= {(TRN_CIR_DATA_W * TRN_PLD_FINGERS) {1'b0}};
    end else if (pac_pld_rd_valid && wgt_state == TRN_PLD_WGT_READ0) begin
      for (finger = 0; finger < TRN_PLD_FINGERS; finger = finger + 1) begin
        slot = finger + {29'd0, lead};
        if (slot < TRN_FPT_TAPS) begin
          finger_taps[TRN_CIR_DATA_W*finger+:TRN_CIR_DATA_W] <=
              pac_rd_data[TRN_CIR_DATA_W*slot+:TRN_CIR_DATA_W];
        end
      end
    end else if (pac_pld_rd_valid && wgt_state == TRN_PLD_WGT_READ1) begin
      for (finger = 0; finger < TRN_PLD_FINGERS; finger = finger + 1) begin
        slot = finger + {29'd0, lead} - TRN_FPT_TAPS;
        if (slot >= 0) begin
          finger_taps[TRN_CIR_DATA_W*finger+:TRN_CIR_DATA_W] <=
              pac_rd_data[TRN_CIR_DATA_W*slot+:TRN_CIR_DATA_W];
        end
      end
    end else if (wgt_state == TRN_PLD_WGT_SCAN || wgt_state == TRN_PLD_WGT_SHIFT) begin
      finger_taps <= {
        finger_taps[TRN_CIR_DATA_W-1:0],
        finger_taps[TRN_CIR_DATA_W*TRN_PLD_FINGERS-1:TRN_CIR_DATA_W]
      };
    end
  end

  // Take the magnitudes of the finger at the head
  assign head_i = finger_taps[TRN_CIR_W-1:0];
  assign head_q = finger_taps[TRN_CIR_DATA_W-1:TRN_CIR_W];
  assign abs_i = head_i[TRN_CIR_W-1] ? -head_i : head_i;
  assign abs_q = head_q[TRN_CIR_W-1] ? -head_q : head_q;
  assign magnitude_bits = bit_count(magnitude_or);

  // Scale the finger at the head to the weight width
  assign shifted_i = $signed(head_i) >>> weight_shift;
  assign shifted_q = $signed(head_q) >>> weight_shift;
  assign weight_i = shifted_i[TRN_PLD_WEIGHT_W-1:0];
  assign weight_q = shifted_q[TRN_PLD_WEIGHT_W-1:0];

  // Square the weight written in the cycle before
  assign newest_i = wgt_weights[PAIR_W*(TRN_PLD_FINGERS-1)+:TRN_PLD_WEIGHT_W];
  assign newest_q = wgt_weights[PAIR_W*TRN_PLD_FINGERS-1-:TRN_PLD_WEIGHT_W];
  assign square_i = newest_i * newest_i;
  assign square_q = newest_q * newest_q;
  assign add_newest = (wgt_state == TRN_PLD_WGT_SHIFT && count != 0) ||
      (wgt_state == TRN_PLD_WGT_SUM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_or <= {TRN_CIR_W{1'b0}};
      weight_shift <= {TAP_BITS_W{1'b0}};
      energy <= {TRN_PLD_ENERGY_W{1'b0}};
      wgt_weights <= {(PAIR_W * TRN_PLD_FINGERS) {1'b0}};
    end else if (wgt_state == TRN_PLD_WGT_READ0) begin
      magnitude_or <= {TRN_CIR_W{1'b0}};
      energy <= {TRN_PLD_ENERGY_W{1'b0}};
    end else if (wgt_state == TRN_PLD_WGT_SCAN) begin
      magnitude_or <= magnitude_or | abs_i | abs_q;
    end else if (wgt_state == TRN_PLD_WGT_SCALE) begin
      weight_shift <= (magnitude_bits > WEIGHT_BITS) ? magnitude_bits - WEIGHT_BITS :
          {TAP_BITS_W{1'b0}};
    end else begin
      if (add_newest) begin
        energy <= energy + {3'd0, square_i} + {3'd0, square_q};
      end
      if (wgt_state == TRN_PLD_WGT_SHIFT) begin
        wgt_weights <= {weight_q, weight_i, wgt_weights[PAIR_W*TRN_PLD_FINGERS-1:PAIR_W]};
      end
    end
  end

  // Set the soft-bit shift from the burst length and the weight energy
  assign energy_bits = bit_count({{(TRN_CIR_W - TRN_PLD_ENERGY_W) {1'b0}}, energy});
  assign soft_shift  = {1'b0, ctl_soft_shift} + (({2'd0, ctl_burst} + energy_bits) >> 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_shift <= {TRN_PLD_SHIFT_W{1'b0}};
    end else if (seq_start) begin
      wgt_shift <= {TRN_PLD_SHIFT_W{1'b0}};
    end else if (wgt_state == TRN_PLD_WGT_FINAL) begin
      wgt_shift <= soft_shift;
    end
  end

endmodule

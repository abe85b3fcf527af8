// Sequence block tracking error and middle pulse

module trn_sts_trk (
    clk,
    rst_n,
    ctl_clear,
    ctl_kill,
    ctl_trk_en,
    ctl_blocks,
    sign_act,
    sign_centre,
    sign_valid,
    sign_positive,
    sign_i,
    sign_q,
    sign_block_end,
    sign_block_number,
    sign_block_index,
    sign_mid,
    sign_mid_index,
    sign_zero,
    sign_zero_base,
    ctl_sfd_index,
    sts_trk_valid,
    sts_trk_re,
    sts_trk_im,
    sts_trk_index,
    sts_mid_valid,
    sts_mid_index,
    sts_origin
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer SIGNS_W = TRN_LANES * TRN_STS_COLS;
  localparam integer SHIFT_W = 3;
  localparam integer BITS_W = 6;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_kill;
  input wire ctl_trk_en;
  input wire [TRN_STS_BLOCK_W-1:0] ctl_blocks;
  input wire [TRN_LANES-1:0] sign_act;
  input wire [TRN_LANES-1:0] sign_centre;
  input wire [SIGNS_W-1:0] sign_valid;
  input wire [SIGNS_W-1:0] sign_positive;
  input wire [TRN_LANES*TRN_SMP_W-1:0] sign_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] sign_q;
  input wire sign_block_end;
  input wire [TRN_STS_BLOCK_W-1:0] sign_block_number;
  input wire [TRN_INDEX_W-1:0] sign_block_index;
  input wire sign_mid;
  input wire [TRN_INDEX_W-1:0] sign_mid_index;
  input wire sign_zero;
  input wire [TRN_INDEX_W-1:0] sign_zero_base;
  input wire [TRN_INDEX_W-1:0] ctl_sfd_index;
  output reg sts_trk_valid;
  output reg [TRN_STS_TRK_W-1:0] sts_trk_re;
  output reg [TRN_STS_TRK_W-1:0] sts_trk_im;
  output reg [TRN_INDEX_W-1:0] sts_trk_index;
  output reg sts_mid_valid;
  output reg [TRN_INDEX_W-1:0] sts_mid_index;
  output reg [TRN_STS_ORIGIN_W-1:0] sts_origin;

  // Block sums
  reg signed [TRN_STS_PART_W-1:0] part_re;
  reg signed [TRN_STS_PART_W-1:0] part_im;
  reg signed [TRN_STS_RUN_W-1:0] run_re;
  reg signed [TRN_STS_RUN_W-1:0] run_im;

  // Error vector pipeline
  reg [3:0] stage_valid;
  reg [TRN_INDEX_W-1:0] stage_index[0:3];
  reg signed [TRN_STS_PART_W-1:0] block_re;
  reg signed [TRN_STS_PART_W-1:0] block_im;
  reg signed [TRN_STS_RUN_W-1:0] ref_re;
  reg signed [TRN_STS_RUN_W-1:0] ref_im;
  reg signed [TRN_STS_PROD_W-1:0] product_rr;
  reg signed [TRN_STS_PROD_W-1:0] product_ii;
  reg signed [TRN_STS_PROD_W-1:0] product_ir;
  reg signed [TRN_STS_PROD_W-1:0] product_ri;
  reg signed [TRN_STS_ERR_W-1:0] error_re;
  reg signed [TRN_STS_ERR_W-1:0] error_im;
  reg signed [TRN_STS_ERR_W-1:0] norm_re;
  reg signed [TRN_STS_ERR_W-1:0] norm_im;
  reg [SHIFT_W-1:0] norm_shift;

  reg signed [TRN_STS_PART_W-1:0] term_re;
  reg signed [TRN_STS_PART_W-1:0] term_im;
  reg [BITS_W-1:0] error_bits;

  wire signed [TRN_STS_PART_W-1:0] final_re;
  wire signed [TRN_STS_PART_W-1:0] final_im;
  wire [TRN_STS_ERR_W-1:0] magnitude_re;
  wire [TRN_STS_ERR_W-1:0] magnitude_im;
  wire [TRN_STS_ERR_W-1:0] magnitude;
  wire send;
  wire [TRN_INDEX_W-1:0] origin_full;
  wire [TRN_STS_PROD_W-1:0] sum_re;
  wire [TRN_STS_PROD_W-1:0] sum_im;
  wire [BITS_W-1:0] shift_amount;
  wire [TRN_STS_ERR_W-1:0] shifted_re;
  wire [TRN_STS_ERR_W-1:0] shifted_im;
  wire unused_bits;

  integer lane;
  integer bit_index;
  integer stage;

  // Sign-extend a sample to the block sum width
  function automatic signed [TRN_STS_PART_W-1:0] widen;
    input [TRN_SMP_W-1:0] sample;
    begin
      widen = $signed({{(TRN_STS_PART_W - TRN_SMP_W) {sample[TRN_SMP_W-1]}}, sample});
    end
  endfunction

  // Take the centre tap term of the lane on row 0, column 8
  always @(*) begin
    term_re = {TRN_STS_PART_W{1'b0}};
    term_im = {TRN_STS_PART_W{1'b0}};
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      if (sign_act[lane] && sign_centre[lane] &&
          sign_valid[lane*TRN_STS_COLS+TRN_STS_CENTRE_COL]) begin
        if (sign_positive[lane*TRN_STS_COLS+TRN_STS_CENTRE_COL]) begin
          term_re = widen(sign_i[lane*TRN_SMP_W+:TRN_SMP_W]);
          term_im = widen(sign_q[lane*TRN_SMP_W+:TRN_SMP_W]);
        end else begin
          term_re = -widen(sign_i[lane*TRN_SMP_W+:TRN_SMP_W]);
          term_im = -widen(sign_q[lane*TRN_SMP_W+:TRN_SMP_W]);
        end
      end
    end
  end

  assign final_re = part_re + term_re;
  assign final_im = part_im + term_im;
  assign send = sign_block_end && !ctl_kill && ctl_trk_en &&
      (sign_block_number != {TRN_STS_BLOCK_W{1'b0}}) && (sign_block_number < ctl_blocks);

  // Close a block into the running sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_re <= {TRN_STS_PART_W{1'b0}};
      part_im <= {TRN_STS_PART_W{1'b0}};
      run_re  <= {TRN_STS_RUN_W{1'b0}};
      run_im  <= {TRN_STS_RUN_W{1'b0}};
    end else if (ctl_clear) begin
      part_re <= {TRN_STS_PART_W{1'b0}};
      part_im <= {TRN_STS_PART_W{1'b0}};
      run_re  <= {TRN_STS_RUN_W{1'b0}};
      run_im  <= {TRN_STS_RUN_W{1'b0}};
    end else if (sign_block_end) begin
      part_re <= {TRN_STS_PART_W{1'b0}};
      part_im <= {TRN_STS_PART_W{1'b0}};
      run_re  <= run_re + {{(TRN_STS_RUN_W - TRN_STS_PART_W) {final_re[TRN_STS_PART_W-1]}}, final_re};
      run_im  <= run_im + {{(TRN_STS_RUN_W - TRN_STS_PART_W) {final_im[TRN_STS_PART_W-1]}}, final_im};
    end else begin
      part_re <= final_re;
      part_im <= final_im;
    end
  end

  // Multiply the block sum by the conjugate of the running sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 4'd0;
      block_re <= {TRN_STS_PART_W{1'b0}};
      block_im <= {TRN_STS_PART_W{1'b0}};
      ref_re <= {TRN_STS_RUN_W{1'b0}};
      ref_im <= {TRN_STS_RUN_W{1'b0}};
      product_rr <= {TRN_STS_PROD_W{1'b0}};
      product_ii <= {TRN_STS_PROD_W{1'b0}};
      product_ir <= {TRN_STS_PROD_W{1'b0}};
      product_ri <= {TRN_STS_PROD_W{1'b0}};
      error_re <= {TRN_STS_ERR_W{1'b0}};
      error_im <= {TRN_STS_ERR_W{1'b0}};
      norm_re <= {TRN_STS_ERR_W{1'b0}};
      norm_im <= {TRN_STS_ERR_W{1'b0}};
      norm_shift <= {SHIFT_W{1'b0}};
      for (stage = 0; stage < 4; stage = stage + 1) begin
        stage_index[stage] <= {TRN_INDEX_W{1'b0}};
      end
    end else begin
      stage_valid <= {stage_valid[2:0], send} & {4{!ctl_kill}};
      if (send) begin
        block_re <= final_re;
        block_im <= final_im;
        ref_re <= run_re;
        ref_im <= run_im;
        stage_index[0] <= sign_block_index + TRN_EVENT_LEAD;
      end
      product_rr <= block_re * ref_re;
      product_ii <= block_im * ref_im;
      product_ir <= block_im * ref_re;
      product_ri <= block_re * ref_im;
      stage_index[1] <= stage_index[0];
      error_re <= sum_re[TRN_STS_ERR_W-1:0];
      error_im <= sum_im[TRN_STS_ERR_W-1:0];
      stage_index[2] <= stage_index[1];
      norm_re <= error_re;
      norm_im <= error_im;
      norm_shift <= shift_amount[SHIFT_W-1:0];
      stage_index[3] <= stage_index[2];
    end
  end

  // Keep the exact sums, which fit in 36 bits
  assign sum_re = product_rr + product_ii;
  assign sum_im = product_ir - product_ri;

  // Drop bits that are known to be copies of the sign
  assign unused_bits = ^{
    origin_full[TRN_INDEX_W-1:TRN_STS_ORIGIN_W],
    sum_re[TRN_STS_PROD_W-1:TRN_STS_ERR_W],
    sum_im[TRN_STS_PROD_W-1:TRN_STS_ERR_W],
    shift_amount[BITS_W-1:SHIFT_W],
    shifted_re[TRN_STS_ERR_W-1:TRN_STS_TRK_W],
    shifted_im[TRN_STS_ERR_W-1:TRN_STS_TRK_W]
  };

  // Count the bits of |re| OR |im|
  assign magnitude_re = error_re[TRN_STS_ERR_W-1] ? -error_re : error_re;
  assign magnitude_im = error_im[TRN_STS_ERR_W-1] ? -error_im : error_im;
  assign magnitude = magnitude_re | magnitude_im;

  always @(*) begin
    error_bits = {BITS_W{1'b0}};
    for (bit_index = 0; bit_index < TRN_STS_ERR_W; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) begin
        error_bits = bit_index[BITS_W-1:0] + 1'b1;
      end
    end
  end

  assign shift_amount = (error_bits > TRN_STS_TRK_KEEP[BITS_W-1:0]) ?
      error_bits - TRN_STS_TRK_KEEP[BITS_W-1:0] : {BITS_W{1'b0}};
  assign shifted_re = norm_re >>> norm_shift;
  assign shifted_im = norm_im >>> norm_shift;

  // Normalise to 31 bits and send
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_trk_valid <= 1'b0;
      sts_trk_re <= {TRN_STS_TRK_W{1'b0}};
      sts_trk_im <= {TRN_STS_TRK_W{1'b0}};
      sts_trk_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      sts_trk_valid <= stage_valid[3] && !ctl_kill;
      if (stage_valid[3]) begin
        sts_trk_re <= shifted_re[TRN_STS_TRK_W-1:0];
        sts_trk_im <= shifted_im[TRN_STS_TRK_W-1:0];
        sts_trk_index <= stage_index[3];
      end
    end
  end

  // Name the sample 2,048 after the mark, the front end adds the later slips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_mid_valid <= 1'b0;
      sts_mid_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      sts_mid_valid <= sign_mid && !ctl_kill;
      if (sign_mid) begin
        sts_mid_index <= sign_mid_index + TRN_STS_MID_LEAD;
      end
    end
  end

  // Place tap 0 of pulse 0 against the SFD pass start
  assign origin_full = sign_zero_base - ctl_sfd_index - TRN_STS_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_origin <= {TRN_STS_ORIGIN_W{1'b0}};
    end else if (ctl_clear) begin
      sts_origin <= {TRN_STS_ORIGIN_W{1'b0}};
    end else if (sign_zero) begin
      sts_origin <= origin_full[TRN_STS_ORIGIN_W-1:0];
    end
  end

endmodule

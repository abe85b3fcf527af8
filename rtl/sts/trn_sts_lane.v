// Sequence window row adder for one sample

module trn_sts_lane (
    lane_row,
    lane_valid,
    lane_positive,
    lane_i,
    lane_q,
    lane_sum,
    lane_clip
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer WIDE_W = TRN_STS_ACC_W + 1;
  localparam signed [WIDE_W-1:0] AccMax = (1 <<< (TRN_STS_ACC_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] AccMin = -(1 <<< (TRN_STS_ACC_W - 1));

  input wire [TRN_STS_ROW_W-1:0] lane_row;
  input wire [TRN_STS_COLS-1:0] lane_valid;
  input wire [TRN_STS_COLS-1:0] lane_positive;
  input wire [TRN_SMP_W-1:0] lane_i;
  input wire [TRN_SMP_W-1:0] lane_q;
  output wire [TRN_STS_ROW_W-1:0] lane_sum;
  output wire lane_clip;

  wire [2*TRN_STS_COLS-1:0] clips;

  genvar column;
  genvar part;

  // Add the signed sample to each tap of the row and saturate
  generate
    for (column = 0; column < TRN_STS_COLS; column = column + 1) begin : g_column
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [TRN_SMP_W-1:0] sample = (part == 0) ? lane_i : lane_q;
        wire negate = lane_valid[column] && !lane_positive[column];
        wire [TRN_SMP_W-1:0] flipped = lane_valid[column] ?
            (sample ^ {TRN_SMP_W{negate}}) : {TRN_SMP_W{1'b0}};
        wire [TRN_STS_ACC_W-1:0] value =
            lane_row[column*TRN_STS_TAP_W+part*TRN_STS_ACC_W+:TRN_STS_ACC_W];
        wire signed [WIDE_W-1:0] tap = $signed({value[TRN_STS_ACC_W-1], value});
        wire signed [WIDE_W-1:0] addend = $signed(
            {{(WIDE_W - TRN_SMP_W) {flipped[TRN_SMP_W-1]}}, flipped}
        );
        wire signed [WIDE_W-1:0] carry = $signed({{(WIDE_W - 1) {1'b0}}, negate});
        wire signed [WIDE_W-1:0] total = tap + addend + carry;
        wire high = !total[WIDE_W-1] && total[WIDE_W-2];
        wire low = total[WIDE_W-1] && !total[WIDE_W-2];

        assign clips[2*column+part] = high || low;
        assign lane_sum[column*TRN_STS_TAP_W+part*TRN_STS_ACC_W+:TRN_STS_ACC_W] =
            high ? AccMax[TRN_STS_ACC_W-1:0] :
            low ? AccMin[TRN_STS_ACC_W-1:0] : total[TRN_STS_ACC_W-1:0];
      end
    end
  endgenerate

  assign lane_clip = |clips;

endmodule

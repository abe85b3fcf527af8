// STS CIR source for the first-path engine

module trn_fpt_sts_src (
    eng_rd_req,
    eng_rd_tap,
    sts_rd_valid,
    sts_rd_data,
    fpt_sts_rd_req,
    fpt_sts_rd_row,
    eng_rd_valid,
    eng_rd_data
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer DATA_W = TRN_FPT_TAPS * TRN_CIR_DATA_W;
  localparam integer PAD_W = TRN_CIR_W - TRN_STS_ACC_W;

  input wire eng_rd_req;
  input wire [TRN_FPT_TAP_W-1:0] eng_rd_tap;
  input wire sts_rd_valid;
  input wire [TRN_STS_ROW_W-1:0] sts_rd_data;
  output wire fpt_sts_rd_req;
  output wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  output wire eng_rd_valid;
  output wire [DATA_W-1:0] eng_rd_data;

  wire [TRN_FPT_TAPS*TRN_STS_TAP_W-1:0] half;
  wire unused_tap;

  genvar tap;

  // Read the group of 16 taps that holds the 8 requested ones
  assign fpt_sts_rd_req = eng_rd_req;
  assign fpt_sts_rd_row = eng_rd_tap[TRN_STS_TAP_AW-1:TRN_STS_ROW_AW];
  assign eng_rd_valid = sts_rd_valid;
  assign unused_tap = ^{eng_rd_tap[TRN_FPT_TAP_W-1:TRN_STS_TAP_AW], eng_rd_tap[2:0]};

  // Pick the half the engine asked for, its tap stays stable until the valid pulse
  assign half = eng_rd_tap[3] ? sts_rd_data[TRN_STS_ROW_W-1:TRN_STS_ROW_W/2] :
      sts_rd_data[TRN_STS_ROW_W/2-1:0];

  // Widen each part to the CIR word layout
  generate
    for (tap = 0; tap < TRN_FPT_TAPS; tap = tap + 1) begin : g_tap
      wire [TRN_STS_ACC_W-1:0] part_i = half[tap*TRN_STS_TAP_W+:TRN_STS_ACC_W];
      wire [TRN_STS_ACC_W-1:0] part_q = half[tap*TRN_STS_TAP_W+TRN_STS_ACC_W+:TRN_STS_ACC_W];

      assign eng_rd_data[tap*TRN_CIR_DATA_W+:TRN_CIR_DATA_W] = {
        {PAD_W{part_q[TRN_STS_ACC_W-1]}}, part_q, {PAD_W{part_i[TRN_STS_ACC_W-1]}}, part_i
      };
    end
  endgenerate

endmodule

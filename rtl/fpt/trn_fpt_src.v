// First-path read source select

module trn_fpt_src (
    eng_sts,
    eng_rd_req,
    eng_rd_tap,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error,
    sts_rd_valid,
    sts_rd_data,
    fpt_rd_req,
    fpt_rd_tap,
    fpt_sts_rd_req,
    fpt_sts_rd_row,
    eng_rd_valid,
    eng_rd_data,
    eng_rd_error
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"
  `include "trn_sts_defs.vh"

  localparam integer DATA_W = TRN_FPT_TAPS * TRN_CIR_DATA_W;
  localparam integer PAD_W = TRN_CIR_W - TRN_STS_ACC_W;

  input wire eng_sts;
  input wire eng_rd_req;
  input wire [TRN_FPT_TAP_W-1:0] eng_rd_tap;
  input wire pac_rd_valid;
  input wire [DATA_W-1:0] pac_rd_data;
  input wire pac_rd_error;
  input wire sts_rd_valid;
  input wire [TRN_STS_ROW_W-1:0] sts_rd_data;
  output wire fpt_rd_req;
  output wire [TRN_FPT_TAP_W-1:0] fpt_rd_tap;
  output wire fpt_sts_rd_req;
  output wire [TRN_STS_ROW_AW-1:0] fpt_sts_rd_row;
  output wire eng_rd_valid;
  output wire [DATA_W-1:0] eng_rd_data;
  output wire eng_rd_error;

  wire [TRN_FPT_TAPS*TRN_STS_TAP_W-1:0] half;
  wire [DATA_W-1:0] sts_data;
  wire unused_tap;

  genvar tap;

  // Route the request to the accumulator or to the sequence window
  assign fpt_rd_req = eng_rd_req && !eng_sts;
  assign fpt_rd_tap = eng_rd_tap;
  assign fpt_sts_rd_req = eng_rd_req && eng_sts;
  assign fpt_sts_rd_row = eng_rd_tap[TRN_STS_TAP_AW-1:TRN_STS_ROW_AW];
  assign unused_tap = ^{eng_rd_tap[TRN_FPT_TAP_W-1:TRN_STS_TAP_AW], eng_rd_tap[2:0]};

  // Pick the half of the row the engine asked for, its tap stays stable until the valid pulse
  assign half = eng_rd_tap[3] ? sts_rd_data[TRN_STS_ROW_W-1:TRN_STS_ROW_W/2] :
      sts_rd_data[TRN_STS_ROW_W/2-1:0];

  // Widen each part to the CIR word layout
  generate
    for (tap = 0; tap < TRN_FPT_TAPS; tap = tap + 1) begin : g_tap
      wire [TRN_STS_ACC_W-1:0] part_i = half[tap*TRN_STS_TAP_W+:TRN_STS_ACC_W];
      wire [TRN_STS_ACC_W-1:0] part_q = half[tap*TRN_STS_TAP_W+TRN_STS_ACC_W+:TRN_STS_ACC_W];

      assign sts_data[tap*TRN_CIR_DATA_W+:TRN_CIR_DATA_W] = {
        {PAD_W{part_q[TRN_STS_ACC_W-1]}}, part_q, {PAD_W{part_i[TRN_STS_ACC_W-1]}}, part_i
      };
    end
  endgenerate

  // Return the data of the source in use, and a RAM error only from the accumulator
  assign eng_rd_valid = eng_sts ? sts_rd_valid : pac_rd_valid;
  assign eng_rd_data  = eng_sts ? sts_data : pac_rd_data;
  assign eng_rd_error = pac_rd_error && !eng_sts;

endmodule

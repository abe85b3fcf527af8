// Tap update of one lane

module trn_pac_lane (
    clk,
    leak_shift,
    c_s6,
    scale_s6,
    y_i_s6,
    y_q_s6,
    mag_s6,
    srch_s6,
    first_s6,
    read_s6,
    cs_i_s8,
    cs_q_s8,
    y_i_s8,
    y_q_s8,
    new_s9,
    sat_s9
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire [2:0] leak_shift;
  input wire [TRN_CIR_DATA_W-1:0] c_s6;
  input wire [TRN_PAC_SCALE_W-1:0] scale_s6;
  input wire [TRN_MF_W-1:0] y_i_s6;
  input wire [TRN_MF_W-1:0] y_q_s6;
  input wire [TRN_MAG_W-1:0] mag_s6;
  input wire srch_s6;
  input wire first_s6;
  input wire read_s6;
  output reg [TRN_CIR_W-1:0] cs_i_s8;
  output reg [TRN_CIR_W-1:0] cs_q_s8;
  output reg [TRN_MF_W-1:0] y_i_s8;
  output reg [TRN_MF_W-1:0] y_q_s8;
  output reg [TRN_CIR_DATA_W-1:0] new_s9;
  output reg sat_s9;

  localparam integer HALF_W = 14;
  localparam integer PROD_W = HALF_W + TRN_PAC_SCALE_W + 1;
  localparam integer SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] CIR_MAX = (1 <<< (TRN_CIR_W - 1)) - 1;
  localparam signed [SUM_W-1:0] CIR_MIN = -(1 <<< (TRN_CIR_W - 1));

  wire signed [HALF_W-1:0] c_i_hi;
  wire [HALF_W-1:0] c_i_lo;
  wire signed [HALF_W-1:0] c_q_hi;
  wire [HALF_W-1:0] c_q_lo;
  wire signed [TRN_PAC_SCALE_W:0] scale_signed;

  reg signed [PROD_W-1:0] p_i_hi_s7;
  reg signed [PROD_W-1:0] p_i_lo_s7;
  reg signed [PROD_W-1:0] p_q_hi_s7;
  reg signed [PROD_W-1:0] p_q_lo_s7;
  reg signed [TRN_MF_W-1:0] y_i_s7;
  reg signed [TRN_MF_W-1:0] y_q_s7;
  reg [TRN_MAG_W-1:0] mag_s7;
  reg srch_s7;
  reg first_s7;
  reg read_s7;

  wire signed [SUM_W-1:0] full_i_s7;
  wire signed [SUM_W-1:0] full_q_s7;
  reg sat_s8;
  reg [TRN_MAG_W-1:0] mag_s8;
  reg srch_s8;
  reg first_s8;
  reg read_s8;

  wire signed [TRN_CIR_W:0] sum_i_s8;
  wire signed [TRN_CIR_W:0] sum_q_s8;
  wire [TRN_ESUM_W-1:0] esum_s8;
  wire [TRN_ESUM_W:0] eleak_s8;

  // Split the stored tap for two narrow multiplies
  assign c_i_hi = c_s6[TRN_CIR_W-1:HALF_W];
  assign c_i_lo = c_s6[HALF_W-1:0];
  assign c_q_hi = c_s6[TRN_CIR_DATA_W-1:TRN_CIR_W+HALF_W];
  assign c_q_lo = c_s6[TRN_CIR_W+HALF_W-1:TRN_CIR_W];
  assign scale_signed = {1'b0, scale_s6};

  // Form the partial products
  always @(posedge clk) begin
    p_i_hi_s7 <= c_i_hi * scale_signed;
    p_i_lo_s7 <= $signed({1'b0, c_i_lo}) * scale_signed;
    p_q_hi_s7 <= c_q_hi * scale_signed;
    p_q_lo_s7 <= $signed({1'b0, c_q_lo}) * scale_signed;
    y_i_s7 <= y_i_s6;
    y_q_s7 <= y_q_s6;
    mag_s7 <= mag_s6;
    srch_s7 <= srch_s6;
    first_s7 <= first_s6;
    read_s7 <= read_s6;
  end

  // Round the scaled tap, the high product already sits on the binary point
  assign full_i_s7 = p_i_hi_s7 + ((p_i_lo_s7 + (1 <<< (TRN_PAC_SCALE_FRAC - 1))) >>> TRN_PAC_SCALE_FRAC);
  assign full_q_s7 = p_q_hi_s7 + ((p_q_lo_s7 + (1 <<< (TRN_PAC_SCALE_FRAC - 1))) >>> TRN_PAC_SCALE_FRAC);

  // Saturate the scaled tap
  always @(posedge clk) begin
    if (full_i_s7 > CIR_MAX) begin
      cs_i_s8 <= CIR_MAX[TRN_CIR_W-1:0];
    end else if (full_i_s7 < CIR_MIN) begin
      cs_i_s8 <= CIR_MIN[TRN_CIR_W-1:0];
    end else begin
      cs_i_s8 <= full_i_s7[TRN_CIR_W-1:0];
    end
    if (full_q_s7 > CIR_MAX) begin
      cs_q_s8 <= CIR_MAX[TRN_CIR_W-1:0];
    end else if (full_q_s7 < CIR_MIN) begin
      cs_q_s8 <= CIR_MIN[TRN_CIR_W-1:0];
    end else begin
      cs_q_s8 <= full_q_s7[TRN_CIR_W-1:0];
    end
    sat_s8 <= read_s7 & ~srch_s7 &
        ((full_i_s7 > CIR_MAX) | (full_i_s7 < CIR_MIN) | (full_q_s7 > CIR_MAX) | (full_q_s7 < CIR_MIN));
    y_i_s8 <= y_i_s7;
    y_q_s8 <= y_q_s7;
    mag_s8 <= mag_s7;
    srch_s8 <= srch_s7;
    first_s8 <= first_s7;
    read_s8 <= read_s7;
  end

  // Add the new output
  assign sum_i_s8 = {cs_i_s8[TRN_CIR_W-1], cs_i_s8} + {{(TRN_CIR_W - TRN_MF_W + 1) {y_i_s8[TRN_MF_W-1]}}, y_i_s8};
  assign sum_q_s8 = {cs_q_s8[TRN_CIR_W-1], cs_q_s8} + {{(TRN_CIR_W - TRN_MF_W + 1) {y_q_s8[TRN_MF_W-1]}}, y_q_s8};

  // Leak the search sum, which passes the unit scale unchanged
  assign esum_s8 = cs_i_s8;
  assign eleak_s8 = {1'b0, esum_s8 - (esum_s8 >> leak_shift)} + {{(TRN_ESUM_W - TRN_MAG_W + 1) {1'b0}}, mag_s8};

  // Select the written word
  always @(posedge clk) begin
    if (srch_s8) begin
      if (first_s8) begin
        new_s9 <= {{(TRN_CIR_DATA_W - TRN_MAG_W) {1'b0}}, mag_s8};
        sat_s9 <= 1'b0;
      end else if (eleak_s8[TRN_ESUM_W]) begin
        new_s9 <= {{TRN_CIR_W{1'b0}}, TRN_PAC_ESUM_MAX};
        sat_s9 <= 1'b1;
      end else begin
        new_s9 <= {{TRN_CIR_W{1'b0}}, eleak_s8[TRN_ESUM_W-1:0]};
        sat_s9 <= 1'b0;
      end
    end else if (!read_s8) begin
      new_s9 <= {
        {(TRN_CIR_W - TRN_MF_W) {y_q_s8[TRN_MF_W-1]}},
        y_q_s8,
        {(TRN_CIR_W - TRN_MF_W) {y_i_s8[TRN_MF_W-1]}},
        y_i_s8
      };
      sat_s9 <= 1'b0;
    end else begin
      new_s9[TRN_CIR_W-1:0] <= sat_cir(sum_i_s8);
      new_s9[TRN_CIR_DATA_W-1:TRN_CIR_W] <= sat_cir(sum_q_s8);
      sat_s9 <= sat_s8 | (sum_i_s8[TRN_CIR_W] != sum_i_s8[TRN_CIR_W-1]) |
          (sum_q_s8[TRN_CIR_W] != sum_q_s8[TRN_CIR_W-1]);
    end
  end

  // Clip a 29-bit sum to 28 bits
  function automatic [TRN_CIR_W-1:0] sat_cir;
    input [TRN_CIR_W:0] value;
    begin
      if (value[TRN_CIR_W] != value[TRN_CIR_W-1]) begin
        sat_cir = {value[TRN_CIR_W], {(TRN_CIR_W - 1) {~value[TRN_CIR_W]}}};
      end else begin
        sat_cir = value[TRN_CIR_W-1:0];
      end
    end
  endfunction

endmodule

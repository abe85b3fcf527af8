// Peak tap of a pass

module trn_pac_peak (
    clk,
    rst_n,
    flush,
    pass_len,
    lane_valid,
    lane_tap,
    lane_par,
    lane_word,
    peak_tap,
    peak_par
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  // P is a multiple of 8, so the window needs only P/4
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TRN_LANES-1:0] lane_valid;
  input wire [TRN_POS_W*TRN_LANES-1:0] lane_tap;
  input wire [TRN_LANES-1:0] lane_par;
  input wire [TRN_CIR_DATA_W*TRN_LANES-1:0] lane_word;
  output reg [TRN_POS_W-1:0] peak_tap;
  output reg peak_par;

  localparam integer AMP_W = TRN_CIR_W + 1;

  reg [TRN_LANES-1:0] cand_s10;
  reg [AMP_W*TRN_LANES-1:0] amp_s10;
  reg [TRN_POS_W*TRN_LANES-1:0] tap_s10;
  reg [TRN_LANES-1:0] par_s10;
  reg [AMP_W-1:0] peak_amp;
  reg peak_any;

  reg best_any;
  reg [AMP_W-1:0] best_amp;
  reg [TRN_POS_W-1:0] best_tap;
  reg best_par;
  integer lane_0;
  integer lane_1;

  // Search window around the acquisition peak at P/4
  wire [TRN_PAC_LEN_W-1:0] quarter;
  wire [TRN_PAC_LEN_W-1:0] tap_first;
  wire [TRN_PAC_LEN_W-1:0] tap_last;
  assign quarter   = {2'b00, pass_len[TRN_PAC_LEN_W-1:2]};
  assign tap_first = quarter - TRN_PAC_PEAK_WIN[TRN_PAC_LEN_W-1:0];
  assign tap_last  = quarter + TRN_PAC_PEAK_WIN[TRN_PAC_LEN_W-1:0];

  // Form |I| + |Q| of the candidate taps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_s10 <= {TRN_LANES{1'b0}};
      par_s10  <= {TRN_LANES{1'b0}};
      tap_s10  <= {(TRN_POS_W * TRN_LANES) {1'b0}};
      amp_s10  <= {(AMP_W * TRN_LANES) {1'b0}};
    end else begin
      for (lane_0 = 0; lane_0 < TRN_LANES; lane_0 = lane_0 + 1) begin
        cand_s10[lane_0] <= lane_valid[lane_0] & ~flush &
            ({1'b0, lane_tap[TRN_POS_W*lane_0+:TRN_POS_W]} >= tap_first) &
            ({1'b0, lane_tap[TRN_POS_W*lane_0+:TRN_POS_W]} <= tap_last);
        tap_s10[TRN_POS_W*lane_0+:TRN_POS_W] <= lane_tap[TRN_POS_W*lane_0+:TRN_POS_W];
        par_s10[lane_0] <= lane_par[lane_0];
        amp_s10[AMP_W*lane_0+:AMP_W] <= magnitude(
            lane_word[TRN_CIR_DATA_W*lane_0+:TRN_CIR_W]
        ) + magnitude(
            lane_word[TRN_CIR_DATA_W*lane_0+TRN_CIR_W+:TRN_CIR_W]
        );
      end
    end
  end

  // Pick the earliest largest lane of the cycle
  always @(*) begin
    best_any = 1'b0;
    best_amp = {AMP_W{1'b0}};
    best_tap = {TRN_POS_W{1'b0}};
    best_par = 1'b0;
    for (lane_1 = TRN_LANES - 1; lane_1 >= 0; lane_1 = lane_1 - 1) begin
      if (cand_s10[lane_1] && (!best_any || (amp_s10[AMP_W*lane_1+:AMP_W] >= best_amp))) begin
        best_any = 1'b1;
        best_amp = amp_s10[AMP_W*lane_1+:AMP_W];
        best_tap = tap_s10[TRN_POS_W*lane_1+:TRN_POS_W];
        best_par = par_s10[lane_1];
      end
    end
  end

  // Keep the running maximum, a new pass restarts it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_any <= 1'b0;
      peak_amp <= {AMP_W{1'b0}};
      peak_tap <= {TRN_POS_W{1'b0}};
      peak_par <= 1'b0;
    end else if (flush) begin
      peak_any <= 1'b0;
    end else if (best_any) begin
      if (!peak_any || (best_par != peak_par) || (best_amp > peak_amp)) begin
        peak_any <= 1'b1;
        peak_amp <= best_amp;
        peak_tap <= best_tap;
        peak_par <= best_par;
      end
    end
  end

  // Absolute value of a tap part
  function automatic [TRN_CIR_W:0] magnitude;
    input [TRN_CIR_W-1:0] value;
    begin
      if (value[TRN_CIR_W-1]) begin
        magnitude = {1'b0, ~value} + 1'b1;
      end else begin
        magnitude = {1'b0, value};
      end
    end
  endfunction

endmodule

// First-path sweep datapath

module trn_fpt_sweep (
    clk,
    rst_n,
    rd_clear,
    rd_start,
    rd_first,
    rd_last,
    cir_len,
    eng_rd_valid,
    eng_rd_data,
    eng_rd_error,
    eng_rd_req,
    eng_rd_tap,
    peak_clear,
    peak_en,
    noise_clear,
    noise_en,
    edge_clear,
    edge_en,
    edge_low,
    edge_high,
    thr_noise,
    thr_peak,
    grp_valid,
    grp_data,
    rd_error,
    peak_done,
    peak_tap,
    peak_mag,
    noise_done,
    noise_sum,
    edge_done,
    edge_pos,
    edge_prev,
    edge_mid,
    edge_next
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer TAP_W = TRN_FPT_TAP_W;
  parameter integer LEN_W = TRN_FPT_LEN_W;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer DATA_W = TAPS * TRN_CIR_DATA_W;
  localparam integer MAG_W = TRN_FPT_MAG_W;
  localparam integer SUM_W = TRN_FPT_SUM_W;

  input wire clk;
  input wire rst_n;
  input wire rd_clear;
  input wire rd_start;
  input signed [POS_W-1:0] rd_first;
  input signed [POS_W-1:0] rd_last;
  input wire [LEN_W-1:0] cir_len;
  input wire eng_rd_valid;
  input wire [DATA_W-1:0] eng_rd_data;
  input wire eng_rd_error;
  output wire eng_rd_req;
  output wire [TAP_W-1:0] eng_rd_tap;
  input wire peak_clear;
  input wire peak_en;
  input wire noise_clear;
  input wire noise_en;
  input wire edge_clear;
  input wire edge_en;
  input signed [POS_W-1:0] edge_low;
  input signed [POS_W-1:0] edge_high;
  input wire [MAG_W-1:0] thr_noise;
  input wire [MAG_W-1:0] thr_peak;
  output wire grp_valid;
  output wire [DATA_W-1:0] grp_data;
  output wire rd_error;
  output wire peak_done;
  output wire [TAP_W-1:0] peak_tap;
  output wire [MAG_W-1:0] peak_mag;
  output wire noise_done;
  output wire [SUM_W-1:0] noise_sum;
  output wire edge_done;
  output signed [POS_W-1:0] edge_pos;
  output wire [MAG_W-1:0] edge_prev;
  output wire [MAG_W-1:0] edge_mid;
  output wire [MAG_W-1:0] edge_next;

  wire grp_last;
  wire signed [POS_W-1:0] grp_base;
  wire [TAPS-1:0] grp_mask;
  wire mag_valid;
  wire mag_last;
  wire signed [POS_W-1:0] mag_base;
  wire [TAPS-1:0] mag_mask;
  wire [TAPS*MAG_W-1:0] mag_data;
  reg [TAPS*MAG_W-1:0] mag_kept;

  integer lane;

  // Keep only the lanes of the read range for the peak, so that a range of two taps gives their larger
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      mag_kept[lane*MAG_W+:MAG_W] = mag_mask[lane] ? mag_data[lane*MAG_W+:MAG_W] : {MAG_W{1'b0}};
    end
  end

  trn_fpt_reader #(
      .TAPS (TAPS),
      .TAP_W(TAP_W),
      .LEN_W(LEN_W),
      .POS_W(POS_W)
  ) u_reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_clear    (rd_clear),
      .rd_start    (rd_start),
      .rd_first    (rd_first),
      .rd_last     (rd_last),
      .cir_len     (cir_len),
      .pac_rd_valid(eng_rd_valid),
      .pac_rd_data (eng_rd_data),
      .pac_rd_error(eng_rd_error),
      .fpt_rd_req  (eng_rd_req),
      .fpt_rd_tap  (eng_rd_tap),
      .grp_valid   (grp_valid),
      .grp_last    (grp_last),
      .grp_base    (grp_base),
      .grp_mask    (grp_mask),
      .grp_data    (grp_data),
      .rd_error    (rd_error)
  );

  trn_fpt_mag #(
      .TAPS (TAPS),
      .POS_W(POS_W)
  ) u_mag (
      .clk      (clk),
      .rst_n    (rst_n),
      .grp_valid(grp_valid),
      .grp_last (grp_last),
      .grp_base (grp_base),
      .grp_mask (grp_mask),
      .grp_data (grp_data),
      .mag_valid(mag_valid),
      .mag_last (mag_last),
      .mag_base (mag_base),
      .mag_mask (mag_mask),
      .mag_data (mag_data)
  );

  trn_fpt_peak #(
      .TAPS (TAPS),
      .TAP_W(TAP_W)
  ) u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .peak_clear(peak_clear),
      .mag_valid (mag_valid && peak_en),
      .mag_last  (mag_last),
      .mag_base  (mag_base[TAP_W-1:0]),
      .mag_data  (mag_kept),
      .peak_done (peak_done),
      .peak_tap  (peak_tap),
      .peak_mag  (peak_mag)
  );

  trn_fpt_noise #(
      .TAPS(TAPS)
  ) u_noise (
      .clk        (clk),
      .rst_n      (rst_n),
      .noise_clear(noise_clear),
      .mag_valid  (mag_valid && noise_en),
      .mag_last   (mag_last),
      .mag_mask   (mag_mask),
      .mag_data   (mag_data),
      .noise_done (noise_done),
      .noise_sum  (noise_sum)
  );

  trn_fpt_edge #(
      .TAPS (TAPS),
      .POS_W(POS_W)
  ) u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .edge_clear(edge_clear),
      .edge_low(edge_low),
      .edge_high(edge_high),
      .thr_noise(thr_noise),
      .thr_peak(thr_peak),
      .mag_valid(mag_valid && edge_en),
      .mag_last(mag_last),
      .mag_base(mag_base),
      .mag_data(mag_data),
      .edge_done(edge_done),
      .edge_pos(edge_pos),
      .edge_prev(edge_prev),
      .edge_mid(edge_mid),
      .edge_next(edge_next)
  );

endmodule

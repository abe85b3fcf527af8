// CIR group reader

module trn_fpt_reader (
    clk,
    rst_n,
    rd_clear,
    rd_start,
    rd_first,
    rd_last,
    cir_len,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error,
    fpt_rd_req,
    fpt_rd_tap,
    grp_valid,
    grp_last,
    grp_base,
    grp_mask,
    grp_data,
    rd_error
);

  `include "trn_defs.vh"
  `include "trn_fpt_defs.vh"

  parameter integer TAPS = TRN_FPT_TAPS;
  parameter integer TAP_W = TRN_FPT_TAP_W;
  parameter integer LEN_W = TRN_FPT_LEN_W;
  parameter integer POS_W = TRN_FPT_POS_W;

  localparam integer LANE_W = $clog2(TAPS);
  localparam integer DATA_W = TAPS * TRN_CIR_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire rd_clear;
  input wire rd_start;
  input signed [POS_W-1:0] rd_first;
  input signed [POS_W-1:0] rd_last;
  input wire [LEN_W-1:0] cir_len;
  input wire pac_rd_valid;
  input wire [DATA_W-1:0] pac_rd_data;
  input wire pac_rd_error;
  output reg fpt_rd_req;
  output reg [TAP_W-1:0] fpt_rd_tap;
  output reg grp_valid;
  output reg grp_last;
  output reg signed [POS_W-1:0] grp_base;
  output reg [TAPS-1:0] grp_mask;
  output reg [DATA_W-1:0] grp_data;
  output reg rd_error;

  reg signed [POS_W-1:0] base_r;
  reg signed [POS_W-1:0] end_r;
  reg signed [POS_W-1:0] first_r;
  reg signed [POS_W-1:0] last_r;

  wire signed [POS_W-1:0] first_base;
  wire signed [POS_W-1:0] last_base;
  wire [TAP_W-1:0] first_tap;
  wire [LEN_W-1:0] next_tap;
  wire accept;
  wire at_end;
  reg [TAPS-1:0] lane_mask;
  reg signed [POS_W-1:0] lane_pos;

  integer lane;

  // Align the range to whole groups
  assign first_base = {rd_first[POS_W-1:LANE_W], {LANE_W{1'b0}}};
  assign last_base = {rd_last[POS_W-1:LANE_W], {LANE_W{1'b0}}};
  // A negative start wraps by P, which modulo 2^TAP_W is exact for every P up to 2^TAP_W
  assign first_tap = first_base[TAP_W-1:0] + (first_base[POS_W-1] ? cir_len[TAP_W-1:0] : {TAP_W{1'b0}});

  // Step through the CIR modulo its length
  assign next_tap = {{(LEN_W - TAP_W) {1'b0}}, fpt_rd_tap} + TAPS[LEN_W-1:0];
  assign accept = fpt_rd_req && pac_rd_valid;
  assign at_end = base_r == end_r;

  // Mark the lanes inside the range
  always @* begin
    for (lane = 0; lane < TAPS; lane = lane + 1) begin
      lane_pos = base_r + lane[POS_W-1:0];
      lane_mask[lane] = (lane_pos >= first_r) && (lane_pos <= last_r);
    end
  end

  // Issue requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpt_rd_req <= 1'b0;
      fpt_rd_tap <= {TAP_W{1'b0}};
      base_r <= {POS_W{1'b0}};
      end_r <= {POS_W{1'b0}};
      first_r <= {POS_W{1'b0}};
      last_r <= {POS_W{1'b0}};
    end else if (rd_clear) begin
      fpt_rd_req <= 1'b0;
    end else if (rd_start) begin
      fpt_rd_req <= 1'b1;
      fpt_rd_tap <= first_tap;
      base_r <= first_base;
      end_r <= last_base;
      first_r <= rd_first;
      last_r <= rd_last;
    end else if (accept) begin
      if (pac_rd_error || at_end) begin
        fpt_rd_req <= 1'b0;
      end else begin
        fpt_rd_tap <= (next_tap == cir_len) ? {TAP_W{1'b0}} : next_tap[TAP_W-1:0];
        base_r <= base_r + TAPS[POS_W-1:0];
      end
    end
  end

  // Hand the group on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
      grp_last  <= 1'b0;
      grp_base  <= {POS_W{1'b0}};
      grp_mask  <= {TAPS{1'b0}};
      rd_error  <= 1'b0;
    end else begin
      grp_valid <= accept && !pac_rd_error && !rd_clear;
      grp_last  <= at_end;
      grp_base  <= base_r;
      grp_mask  <= lane_mask;
      rd_error  <= accept && pac_rd_error && !rd_clear;
    end
  end

  // Capture the taps
  always @(posedge clk) begin
    if (accept) begin
      grp_data <= pac_rd_data;
    end
  end

endmodule

// Matched filter delay line

module trn_acq_line (
    clk,
    enable,
    s16,
    fe_i,
    fe_q,
    taps_i,
    taps_q
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  localparam integer LANE_BITS = TRN_LANES * TRN_SMP_W;
  localparam integer TAP_BITS = ACQ_TAPS * TRN_SMP_W;

  input wire clk;
  input wire enable;
  input wire s16;
  input wire [LANE_BITS-1:0] fe_i;
  input wire [LANE_BITS-1:0] fe_q;
  output wire [TRN_LANES*TAP_BITS-1:0] taps_i;
  output wire [TRN_LANES*TAP_BITS-1:0] taps_q;

  wire line_clk;
  reg [LANE_BITS-1:0] input_i;
  reg [LANE_BITS-1:0] input_q;
  reg [ACQ_LINE*TRN_SMP_W-1:0] line_i;
  reg [ACQ_LINE*TRN_SMP_W-1:0] line_q;
  wire [LANE_BITS-1:0] newest_i;
  wire [LANE_BITS-1:0] newest_q;

  genvar lane;
  genvar tap;

  // Register the lanes
  always @(posedge clk) begin
    input_i <= fe_i;
    input_q <= fe_q;
  end

  // Put the newest sample first
  assign newest_i = {input_i[7:0], input_i[15:8], input_i[23:16]};
  assign newest_q = {input_q[7:0], input_q[15:8], input_q[23:16]};

  // Stop the line clock while idle
  trn_clk_gate line_gate (
      .clk      (clk),
      .enable   (enable),
      .clk_gated(line_clk)
  );

  // Shift three samples per cycle
  always @(posedge line_clk) begin
    line_i <= {line_i[(ACQ_LINE-TRN_LANES)*TRN_SMP_W-1:0], newest_i};
    line_q <= {line_q[(ACQ_LINE-TRN_LANES)*TRN_SMP_W-1:0], newest_q};
  end

  // Pick tap t of each lane at delay 2*S*t
  generate
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin : g_lane
      for (tap = 0; tap < ACQ_TAPS; tap = tap + 1) begin : g_tap
        localparam integer SHORT = 2 - lane + 8 * tap;
        localparam integer LONG = 2 - lane + 32 * tap;
        wire [TRN_SMP_W-1:0] short_i;
        wire [TRN_SMP_W-1:0] short_q;

        // The newest samples sit in the input register, the rest in the line
        if (SHORT < TRN_LANES) begin : g_input
          assign short_i = newest_i[SHORT*TRN_SMP_W+:TRN_SMP_W];
          assign short_q = newest_q[SHORT*TRN_SMP_W+:TRN_SMP_W];
        end else begin : g_line
          assign short_i = line_i[(SHORT-TRN_LANES)*TRN_SMP_W+:TRN_SMP_W];
          assign short_q = line_q[(SHORT-TRN_LANES)*TRN_SMP_W+:TRN_SMP_W];
        end

        if (tap < ACQ_MUX_TAPS && tap > 0) begin : g_mux
          assign taps_i[lane*TAP_BITS+tap*TRN_SMP_W+:TRN_SMP_W] = s16 ?
              line_i[(LONG-TRN_LANES)*TRN_SMP_W+:TRN_SMP_W] : short_i;
          assign taps_q[lane*TAP_BITS+tap*TRN_SMP_W+:TRN_SMP_W] = s16 ?
              line_q[(LONG-TRN_LANES)*TRN_SMP_W+:TRN_SMP_W] : short_q;
        end else begin : g_fixed
          assign taps_i[lane*TAP_BITS+tap*TRN_SMP_W+:TRN_SMP_W] = short_i;
          assign taps_q[lane*TAP_BITS+tap*TRN_SMP_W+:TRN_SMP_W] = short_q;
        end
      end
    end
  endgenerate

endmodule

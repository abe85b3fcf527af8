// Preamble test of a candidate

module trn_acq_preamble_test (
    clk,
    rst_n,
    start,
    bypass,
    square_enable,
    square_factor,
    magnitude_valid,
    magnitude,
    energy,
    magnitude_sum,
    pass
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  localparam integer SQUARE_W = 2 * TRN_MF_W - 1;
  localparam integer GAP_W = ACQ_ENERGY_W + 8;
  localparam integer RATIO_GAP_VALUE = 256 - TRN_ACQ_PRE_RATIO;
  localparam [7:0] RATIO_GAP = RATIO_GAP_VALUE[7:0];
  localparam integer LOW_W = ACQ_TEST_W / 2;
  localparam [ACQ_TEST_W-ACQ_ENERGY_W-9:0] SCALE_PAD = 0;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire bypass;
  input wire square_enable;
  input wire [TRN_MF_W-1:0] square_factor;
  input wire magnitude_valid;
  input wire [ACQ_CORDIC_W-1:0] magnitude;
  output reg [ACQ_ENERGY_W-1:0] energy;
  output reg [ACQ_XSUM_W-1:0] magnitude_sum;
  output reg pass;

  reg square_valid;
  reg [SQUARE_W-1:0] square;
  reg [GAP_W-1:0] energy_gap;
  reg [ACQ_TEST_W-1:0] energy_scaled;
  reg high_above;
  reg high_equal;
  reg low_at_least;
  reg negative;
  // A square is never negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*TRN_MF_W-1:0] square_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ACQ_TEST_W-1:0] magnitude_scaled;

  assign square_full = $signed(square_factor) * $signed(square_factor);
  assign magnitude_scaled = {magnitude_sum[ACQ_TEST_W-ACQ_TEST_SHIFT-1:0], {ACQ_TEST_SHIFT{1'b0}}};

  // Sum the squares of both rails of every product pair and the CORDIC magnitudes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      square <= {SQUARE_W{1'b0}};
      energy <= {ACQ_ENERGY_W{1'b0}};
      magnitude_sum <= {ACQ_XSUM_W{1'b0}};
    end else begin
      square_valid <= square_enable;
      if (square_enable) begin
        square <= square_full[SQUARE_W-1:0];
      end
      if (start) begin
        energy <= {ACQ_ENERGY_W{1'b0}};
        magnitude_sum <= {ACQ_XSUM_W{1'b0}};
      end else begin
        if (square_valid) begin
          energy <= energy + {{(ACQ_ENERGY_W - SQUARE_W) {1'b0}}, square};
        end
        if (magnitude_valid) begin
          magnitude_sum <= magnitude_sum +
              {{(ACQ_XSUM_W - ACQ_CORDIC_W) {magnitude[ACQ_CORDIC_W-1]}}, magnitude};
        end
      end
    end
  end

  // Scale the energy by the ratio as 256 W minus the small remainder, one add per stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_gap <= {GAP_W{1'b0}};
      energy_scaled <= {ACQ_TEST_W{1'b0}};
    end else begin
      energy_gap <= {8'd0, energy} * {{(GAP_W - 8) {1'b0}}, RATIO_GAP};
      energy_scaled <= {SCALE_PAD, energy, 8'd0} - {{(ACQ_TEST_W - GAP_W) {1'b0}}, energy_gap};
    end
  end

  // Compare in two halves, then combine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_above <= 1'b0;
      high_equal <= 1'b0;
      low_at_least <= 1'b0;
      negative <= 1'b0;
      pass <= 1'b0;
    end else begin
      high_above <= magnitude_scaled[ACQ_TEST_W-1:LOW_W] > energy_scaled[ACQ_TEST_W-1:LOW_W];
      high_equal <= magnitude_scaled[ACQ_TEST_W-1:LOW_W] == energy_scaled[ACQ_TEST_W-1:LOW_W];
      low_at_least <= magnitude_scaled[LOW_W-1:0] >= energy_scaled[LOW_W-1:0];
      negative <= magnitude_sum[ACQ_XSUM_W-1];
      pass <= bypass || (!negative && (high_above || (high_equal && low_at_least)));
    end
  end

endmodule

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
  localparam integer PART_W = ACQ_ENERGY_W + 3;
  localparam integer LOW_W = ACQ_TEST_W / 2;
  // Nine bits hold every ratio from 1 to 511
  localparam [8:0] RATIO = TRN_ACQ_PRE_RATIO[8:0];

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
  reg [PART_W-1:0] part_low;
  reg [PART_W-1:0] part_mid;
  reg [PART_W-1:0] part_high;
  reg [ACQ_TEST_W-1:0] energy_scaled;
  reg floor_met;
  reg high_above;
  reg high_equal;
  reg low_at_least;
  reg negative;
  // A square is never negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*TRN_MF_W-1:0] square_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ACQ_TEST_W-1:0] magnitude_scaled;

  // Multiply by three bits of the ratio
  function automatic [PART_W-1:0] times_digit;
    input [ACQ_ENERGY_W-1:0] value;
    input [2:0] digit;
    begin
      times_digit = ({PART_W{digit[0]}} & {3'b000, value}) +
          ({PART_W{digit[1]}} & {2'b00, value, 1'b0}) + ({PART_W{digit[2]}} & {1'b0, value, 2'b00});
    end
  endfunction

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
      square_valid <= square_enable && !start;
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

  // Scale the energy by the ratio in octal digits, then add the digits. The energy is final
  // before the first CORDIC starts, so the two stages settle long before the last magnitude.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_low <= {PART_W{1'b0}};
      part_mid <= {PART_W{1'b0}};
      part_high <= {PART_W{1'b0}};
      floor_met <= 1'b0;
      energy_scaled <= {ACQ_TEST_W{1'b0}};
    end else begin
      part_low <= times_digit(energy, RATIO[2:0]);
      part_mid <= times_digit(energy, RATIO[5:3]);
      part_high <= times_digit(energy, RATIO[8:6]);
      floor_met <= energy >= ACQ_TEST_FLOOR;
      energy_scaled <= {{(ACQ_TEST_W - PART_W) {1'b0}}, part_low} +
          {{(ACQ_TEST_W - PART_W - 3) {1'b0}}, part_mid, 3'b000} +
          {{(ACQ_TEST_W - PART_W - 6) {1'b0}}, part_high, 6'b000000};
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
      pass <= bypass || (floor_met && !negative && (high_above || (high_equal && low_at_least)));
    end
  end

endmodule

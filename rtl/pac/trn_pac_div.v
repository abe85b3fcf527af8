// Metric divider

module trn_pac_div (
    clk,
    rst_n,
    flush,
    start,
    num,
    den,
    negative,
    done,
    ratio
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  // The numerator must be at least STEPS bits wider than the denominator
  parameter integer NUM_W = TRN_PAC_X_W;
  parameter integer DEN_W = TRN_PAC_E_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [NUM_W-1:0] num;
  input wire [DEN_W-1:0] den;
  input wire negative;
  output reg done;
  output reg signed [TRN_PAC_R_W-1:0] ratio;

  localparam integer STEPS = TRN_PAC_R_W - 1;

  reg busy;
  reg [3:0] count;
  reg [NUM_W-1:0] remainder;
  reg [NUM_W-1:0] divisor;
  reg [STEPS-1:0] quotient;
  reg over;
  reg zero;
  reg sign;

  wire [NUM_W-1:0] den_wide;
  wire take;
  wire [TRN_PAC_R_W:0] value;

  assign den_wide = {{(NUM_W - DEN_W) {1'b0}}, den};
  assign take = (remainder >= divisor);
  assign value = over ? (11'd1 << STEPS) : {2'b00, quotient};

  // Restoring division, one quotient bit per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      count <= 4'd0;
      remainder <= {NUM_W{1'b0}};
      divisor <= {NUM_W{1'b0}};
      quotient <= {STEPS{1'b0}};
      over <= 1'b0;
      zero <= 1'b0;
      sign <= 1'b0;
      done <= 1'b0;
      ratio <= {TRN_PAC_R_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (flush) begin
        busy <= 1'b0;
      end else if (start) begin
        busy <= 1'b1;
        count <= STEPS[3:0];
        remainder <= num;
        divisor <= den_wide << (STEPS - 1);
        quotient <= {STEPS{1'b0}};
        over <= (num >= (den_wide << STEPS));
        zero <= (den == {DEN_W{1'b0}});
        sign <= negative;
      end else if (busy) begin
        if (count != 4'd0) begin
          if (take) begin
            remainder <= remainder - divisor;
          end
          quotient <= {quotient[STEPS-2:0], take};
          divisor <= divisor >> 1;
          count <= count - 4'd1;
        end else begin
          busy <= 1'b0;
          done <= 1'b1;
          if (zero) begin
            ratio <= {TRN_PAC_R_W{1'b0}};
          end else if (sign) begin
            ratio <= -value[TRN_PAC_R_W-1:0];
          end else if (value[STEPS]) begin
            ratio <= {1'b0, {STEPS{1'b1}}};
          end else begin
            ratio <= value[TRN_PAC_R_W-1:0];
          end
        end
      end
    end
  end

endmodule

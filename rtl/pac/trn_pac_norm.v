// Wait pass metric at the new level

module trn_pac_norm (
    clk,
    rst_n,
    clear,
    start,
    ratio,
    level,
    done,
    result
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [TRN_PAC_R_W-1:0] ratio;
  input wire [TRN_PAC_R_W:0] level;
  output reg done;
  output reg signed [TRN_PAC_R_W-1:0] result;

  localparam integer STEPS = TRN_PAC_R_W - 1;
  localparam integer NUM_W = TRN_PAC_R_W + 9;

  reg busy;
  reg [3:0] count;
  reg [NUM_W-1:0] remainder;
  reg [NUM_W-1:0] divisor;
  reg [STEPS-1:0] quotient;
  reg over;
  reg sign;

  wire [TRN_PAC_R_W:0] magnitude;
  wire [NUM_W-1:0] dividend;
  wire [NUM_W-1:0] level_wide;
  wire take;

  assign magnitude = ratio[TRN_PAC_R_W-1] ? (~{ratio[TRN_PAC_R_W-1], ratio} + 1'b1) : {1'b0, ratio};
  assign dividend = {magnitude, 8'd0};
  assign level_wide = {{(NUM_W - TRN_PAC_R_W - 1) {1'b0}}, level};
  assign take = (remainder >= divisor);

  // Restoring division of |r| * 256 by the level, one quotient bit per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      count <= 4'd0;
      remainder <= {NUM_W{1'b0}};
      divisor <= {NUM_W{1'b0}};
      quotient <= {STEPS{1'b0}};
      over <= 1'b0;
      sign <= 1'b0;
      done <= 1'b0;
      result <= {TRN_PAC_R_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (clear) begin
        busy <= 1'b0;
      end else if (start) begin
        // A quotient of 512 or more saturates, which |r| >= 2 * level shows at once
        busy <= 1'b1;
        count <= STEPS[3:0];
        remainder <= dividend;
        divisor <= level_wide << (STEPS - 1);
        quotient <= {STEPS{1'b0}};
        over <= ({1'b0, magnitude} >= {level, 1'b0});
        sign <= ratio[TRN_PAC_R_W-1];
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
          if (over && sign) begin
            result <= {1'b1, {STEPS{1'b0}}};
          end else if (over) begin
            result <= {1'b0, {STEPS{1'b1}}};
          end else if (sign) begin
            result <= -{1'b0, quotient};
          end else begin
            result <= {1'b0, quotient};
          end
        end
      end
    end
  end

endmodule

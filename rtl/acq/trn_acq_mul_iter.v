// Iterative radix-4 multiplier

module trn_acq_mul_iter #(
    parameter integer A_W = 38,
    parameter integer B_W = 18
) (
    clk,
    rst_n,
    clear,
    start,
    a,
    b,
    done,
    product
);

  localparam integer STEPS = (B_W + 1) / 2;
  localparam integer LOW_W = 2 * STEPS;
  localparam integer ACC_W = A_W + 2;
  localparam integer STEP_W = 5;
  localparam integer LAST_STEP = STEPS - 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [A_W-1:0] a;
  input wire [B_W-1:0] b;
  output reg done;
  output wire [A_W+B_W-1:0] product;

  reg busy;
  reg [A_W-1:0] multiplicand;
  reg [ACC_W-1:0] triple;
  reg [LOW_W-1:0] digits;
  reg [ACC_W-1:0] high;
  reg [LOW_W-1:0] low;
  reg [STEP_W-1:0] step;
  reg [ACC_W-1:0] addend;
  wire [ACC_W:0] partial;
  // The top two bits stay zero when B_W is odd
  /* verilator lint_off UNUSEDSIGNAL */
  wire [A_W+LOW_W+1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick 0, 1, 2 or 3 times the multiplicand
  always @(*) begin
    case (digits[1:0])
      2'd1: addend = {2'b00, multiplicand};
      2'd2: addend = {1'b0, multiplicand, 1'b0};
      2'd3: addend = triple;
      default: addend = {ACC_W{1'b0}};
    endcase
  end

  assign partial = {1'b0, high} + {1'b0, addend};

  // Add one digit per cycle and shift two bits out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      multiplicand <= {A_W{1'b0}};
      triple <= {ACC_W{1'b0}};
      digits <= {LOW_W{1'b0}};
      high <= {ACC_W{1'b0}};
      low <= {LOW_W{1'b0}};
      step <= {STEP_W{1'b0}};
    end else if (clear) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
      done <= 1'b0;
      multiplicand <= a;
      triple <= {2'b00, a} + {1'b0, a, 1'b0};
      digits <= {{(LOW_W - B_W) {1'b0}}, b};
      high <= {ACC_W{1'b0}};
      low <= {LOW_W{1'b0}};
      step <= {STEP_W{1'b0}};
    end else if (busy) begin
      high <= {1'b0, partial[ACC_W:2]};
      low <= {partial[1:0], low[LOW_W-1:2]};
      digits <= digits >> 2;
      step <= step + 1'b1;
      if (step == LAST_STEP[STEP_W-1:0]) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end else begin
      done <= 1'b0;
    end
  end

  assign full = {high, low};
  assign product = full[A_W+B_W-1:0];

endmodule

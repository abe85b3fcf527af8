// Shift-and-add multiplier

module trn_fpt_mul (
    clk,
    rst_n,
    mul_clear,
    mul_start,
    mul_a,
    mul_b,
    mul_done,
    mul_prod
);

  `include "trn_fpt_defs.vh"

  localparam integer A_W = TRN_FPT_MUL_A_W;
  localparam integer B_W = TRN_FPT_MUL_B_W;
  localparam integer PROD_W = TRN_FPT_MUL_W;
  localparam integer COUNT_W = $clog2(A_W + 1);

  input wire clk;
  input wire rst_n;
  input wire mul_clear;
  input wire mul_start;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output reg mul_done;
  output reg [PROD_W-1:0] mul_prod;

  reg busy_r;
  reg [COUNT_W-1:0] count_r;
  reg [A_W-1:0] a_r;
  reg [B_W-1:0] b_r;

  wire [PROD_W-1:0] addend;

  // Take multiplier bits from the top
  assign addend = a_r[A_W-1] ? {{(PROD_W - B_W) {1'b0}}, b_r} : {PROD_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_r <= 1'b0;
      count_r <= {COUNT_W{1'b0}};
      a_r <= {A_W{1'b0}};
      b_r <= {B_W{1'b0}};
      mul_done <= 1'b0;
      mul_prod <= {PROD_W{1'b0}};
    end else if (mul_clear) begin
      busy_r   <= 1'b0;
      mul_done <= 1'b0;
    end else if (mul_start) begin
      busy_r <= 1'b1;
      count_r <= A_W[COUNT_W-1:0];
      a_r <= mul_a;
      b_r <= mul_b;
      mul_done <= 1'b0;
      mul_prod <= {PROD_W{1'b0}};
    end else if (busy_r) begin
      mul_prod <= {mul_prod[PROD_W-2:0], 1'b0} + addend;
      a_r <= {a_r[A_W-2:0], 1'b0};
      count_r <= count_r - 1'b1;
      if (count_r == 1) begin
        busy_r   <= 1'b0;
        mul_done <= 1'b1;
      end
    end else begin
      mul_done <= 1'b0;
    end
  end

endmodule

// Carry-save adder

module trn_acq_csa #(
    parameter integer WIDTH = 16
) (
    a,
    b,
    c,
    sum,
    carry
);

  input wire [WIDTH-1:0] a;
  input wire [WIDTH-1:0] b;
  input wire [WIDTH-1:0] c;
  output wire [WIDTH-1:0] sum;
  output wire [WIDTH-1:0] carry;

  wire [WIDTH-2:0] majority;

  // Add three vectors bit by bit, modulo 2^WIDTH
  assign sum = a ^ b ^ c;
  assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
      (b[WIDTH-2:0] & c[WIDTH-2:0]);
  assign carry = {majority, 1'b0};

endmodule

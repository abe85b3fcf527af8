// CIR word SEC-DED decoder

module trn_secded_dec (
    clk,
    rst_n,
    code_valid,
    code,
    data_valid,
    data,
    single_error,
    double_error
);

  `include "trn_common.vh"

  input wire clk;
  input wire rst_n;
  input wire code_valid;
  input wire [TRN_SECDED_WORD_W-1:0] code;
  output reg data_valid;
  output reg [TRN_SECDED_DATA_W-1:0] data;
  output reg single_error;
  output reg double_error;

  wire [TRN_SECDED_DATA_W-1:0] code_data;
  wire [TRN_SECDED_CHECK_W-1:0] code_check;
  wire code_parity;
  wire [TRN_SECDED_CHECK_W-1:0] syndrome;
  wire parity_error;
  wire syndrome_zero;
  wire syndrome_unused;
  wire [TRN_SECDED_DATA_W-1:0] flip;
  wire correctable;
  wire uncorrectable;

  // Split the stored word, bit 63 is ignored
  assign code_data = code[TRN_SECDED_DATA_W-1:0];
  assign code_check = code[TRN_SECDED_DATA_W+TRN_SECDED_CHECK_W-1:TRN_SECDED_DATA_W];
  assign code_parity = code[TRN_SECDED_DATA_W+TRN_SECDED_CHECK_W];

  // Recompute check bits against the stored ones
  assign syndrome[0] = code_check[0] ^ (^(code_data & TRN_SECDED_MASK0));
  assign syndrome[1] = code_check[1] ^ (^(code_data & TRN_SECDED_MASK1));
  assign syndrome[2] = code_check[2] ^ (^(code_data & TRN_SECDED_MASK2));
  assign syndrome[3] = code_check[3] ^ (^(code_data & TRN_SECDED_MASK3));
  assign syndrome[4] = code_check[4] ^ (^(code_data & TRN_SECDED_MASK4));
  assign syndrome[5] = code_check[5] ^ (^(code_data & TRN_SECDED_MASK5));

  assign parity_error = code_parity ^ (^{code_data, code_check});

  // Locate a single flipped data bit
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < TRN_SECDED_DATA_W; bit_index = bit_index + 1) begin : g_flip
      assign flip[bit_index] = parity_error & (syndrome == {
        TRN_SECDED_MASK5[bit_index],
        TRN_SECDED_MASK4[bit_index],
        TRN_SECDED_MASK3[bit_index],
        TRN_SECDED_MASK2[bit_index],
        TRN_SECDED_MASK1[bit_index],
        TRN_SECDED_MASK0[bit_index]
      });
    end
  endgenerate

  // Classify the syndrome
  assign syndrome_zero = (syndrome == {TRN_SECDED_CHECK_W{1'b0}});
  assign syndrome_unused = (syndrome == {TRN_SECDED_CHECK_W{1'b1}});
  assign correctable = parity_error & ~syndrome_unused;
  assign uncorrectable = (~parity_error & ~syndrome_zero) | (parity_error & syndrome_unused);

  // Register flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid   <= 1'b0;
      single_error <= 1'b0;
      double_error <= 1'b0;
    end else begin
      data_valid   <= code_valid;
      single_error <= code_valid & correctable;
      double_error <= code_valid & uncorrectable;
    end
  end

  // Register corrected data
  always @(posedge clk) begin
    if (code_valid) begin
      data <= code_data ^ flip;
    end
  end

endmodule

// CIR word SEC-DED encoder

module trn_secded_enc (
    data,
    code
);

  `include "trn_common.vh"

  input wire [TRN_SECDED_DATA_W-1:0] data;
  output wire [TRN_SECDED_WORD_W-1:0] code;

  wire [TRN_SECDED_CHECK_W-1:0] check;
  wire parity;

  // Form Hamming check bits
  assign check[0] = ^(data & TRN_SECDED_MASK0);
  assign check[1] = ^(data & TRN_SECDED_MASK1);
  assign check[2] = ^(data & TRN_SECDED_MASK2);
  assign check[3] = ^(data & TRN_SECDED_MASK3);
  assign check[4] = ^(data & TRN_SECDED_MASK4);
  assign check[5] = ^(data & TRN_SECDED_MASK5);

  // Make the 63-bit codeword even
  assign parity = ^{data, check};

  // Pack the RAM word, top bit unused
  assign code = {1'b0, parity, check, data};

endmodule

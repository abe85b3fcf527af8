// AES-128 encryption round

module trn_sts_aes_round (
    round_in,
    round_key,
    round_last,
    round_out
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  input wire [TRN_AES_W-1:0] round_in;
  input wire [TRN_AES_W-1:0] round_key;
  input wire round_last;
  output wire [TRN_AES_W-1:0] round_out;

  wire [TRN_AES_W-1:0] substituted;
  wire [TRN_AES_W-1:0] shifted;
  wire [TRN_AES_W-1:0] mixed;

  genvar byte_index;
  genvar column;
  genvar row;

  // Multiply by x in GF(2^8)
  function automatic [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? TRN_AES_POLY_LOW : 8'h00);
    end
  endfunction

  // Substitute every byte, byte 0 in bits [127:120]
  generate
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin : g_sub
      trn_sts_sbox u_sbox (
          .sbox_in (round_in[TRN_AES_W-1-8*byte_index-:8]),
          .sbox_out(substituted[TRN_AES_W-1-8*byte_index-:8])
      );
    end
  endgenerate

  // Shift row r left by r columns
  generate
    for (column = 0; column < 4; column = column + 1) begin : g_shift_column
      for (row = 0; row < 4; row = row + 1) begin : g_shift_row
        assign shifted[TRN_AES_W-1-8*(4*column+row)-:8] =
            substituted[TRN_AES_W-1-8*(4*((column+row)%4)+row)-:8];
      end
    end
  endgenerate

  // Mix each column
  generate
    for (column = 0; column < 4; column = column + 1) begin : g_mix
      wire [7:0] a0 = shifted[TRN_AES_W-1-32*column-:8];
      wire [7:0] a1 = shifted[TRN_AES_W-9-32*column-:8];
      wire [7:0] a2 = shifted[TRN_AES_W-17-32*column-:8];
      wire [7:0] a3 = shifted[TRN_AES_W-25-32*column-:8];

      assign mixed[TRN_AES_W-1-32*column-:8]  = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
      assign mixed[TRN_AES_W-9-32*column-:8]  = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
      assign mixed[TRN_AES_W-17-32*column-:8] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
      assign mixed[TRN_AES_W-25-32*column-:8] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    end
  endgenerate

  // Add the round key, the last round has no column mix
  assign round_out = (round_last ? shifted : mixed) ^ round_key;

endmodule

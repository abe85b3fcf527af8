// AES-128 round key step

module trn_sts_aes_key (
    key_in,
    key_rcon,
    key_out
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  input wire [TRN_AES_W-1:0] key_in;
  input wire [7:0] key_rcon;
  output wire [TRN_AES_W-1:0] key_out;

  wire [TRN_AES_WORD_W-1:0] word0;
  wire [TRN_AES_WORD_W-1:0] word1;
  wire [TRN_AES_WORD_W-1:0] word2;
  wire [TRN_AES_WORD_W-1:0] word3;
  wire [TRN_AES_WORD_W-1:0] rotated;
  wire [TRN_AES_WORD_W-1:0] substituted;
  wire [TRN_AES_WORD_W-1:0] mixed;
  wire [TRN_AES_WORD_W-1:0] next0;
  wire [TRN_AES_WORD_W-1:0] next1;
  wire [TRN_AES_WORD_W-1:0] next2;
  wire [TRN_AES_WORD_W-1:0] next3;

  genvar byte_index;

  assign word0   = key_in[127:96];
  assign word1   = key_in[95:64];
  assign word2   = key_in[63:32];
  assign word3   = key_in[31:0];

  // Rotate the last word by one byte
  assign rotated = {word3[23:0], word3[31:24]};

  // Substitute its bytes
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_sub
      trn_sts_sbox u_sbox (
          .sbox_in (rotated[8*byte_index+:8]),
          .sbox_out(substituted[8*byte_index+:8])
      );
    end
  endgenerate

  // Chain the words
  assign mixed   = substituted ^ {key_rcon, 24'd0};
  assign next0   = word0 ^ mixed;
  assign next1   = word1 ^ next0;
  assign next2   = word2 ^ next1;
  assign next3   = word3 ^ next2;
  assign key_out = {next0, next1, next2, next3};

endmodule

// Iterative AES-128 encryption core

module trn_sts_aes (
    clk,
    rst_n,
    aes_clear,
    aes_start,
    aes_key,
    aes_text,
    aes_busy,
    aes_done,
    aes_result
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire aes_clear;
  input wire aes_start;
  input wire [TRN_AES_W-1:0] aes_key;
  input wire [TRN_AES_W-1:0] aes_text;
  output reg aes_busy;
  output reg aes_done;
  output wire [TRN_AES_W-1:0] aes_result;

  reg [TRN_AES_W-1:0] state;
  reg [TRN_AES_W-1:0] round_key;
  reg [7:0] rcon;
  reg [TRN_AES_ROUND_W-1:0] round;

  wire [TRN_AES_W-1:0] next_key;
  wire [TRN_AES_W-1:0] next_state;
  wire last_round;

  assign last_round = (round == TRN_AES_ROUNDS[TRN_AES_ROUND_W-1:0]);
  assign aes_result = state;

  // Expand the next round key
  trn_sts_aes_key u_key (
      .key_in  (round_key),
      .key_rcon(rcon),
      .key_out (next_key)
  );

  // Run one round with it
  trn_sts_aes_round u_round (
      .round_in  (state),
      .round_key (next_key),
      .round_last(last_round),
      .round_out (next_state)
  );

  // Step through the rounds, one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {TRN_AES_W{1'b0}};
      round_key <= {TRN_AES_W{1'b0}};
      rcon <= TRN_AES_RCON_FIRST;
      round <= {TRN_AES_ROUND_W{1'b0}};
      aes_busy <= 1'b0;
      aes_done <= 1'b0;
    end else if (aes_clear) begin
      aes_busy <= 1'b0;
      aes_done <= 1'b0;
    end else if (aes_start) begin
      state <= aes_text ^ aes_key;
      round_key <= aes_key;
      rcon <= TRN_AES_RCON_FIRST;
      round <= {{(TRN_AES_ROUND_W - 1) {1'b0}}, 1'b1};
      aes_busy <= 1'b1;
      aes_done <= 1'b0;
    end else if (aes_busy) begin
      state <= next_state;
      round_key <= next_key;
      rcon <= {rcon[6:0], 1'b0} ^ (rcon[7] ? TRN_AES_POLY_LOW : 8'h00);
      round <= round + 1'b1;
      aes_busy <= !last_round;
      aes_done <= last_round;
    end else begin
      aes_done <= 1'b0;
    end
  end

endmodule

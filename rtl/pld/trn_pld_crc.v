// Payload CRC-16-CCITT, one bit per cycle

module trn_pld_crc (
    clk,
    rst_n,
    crc_clear,
    crc_valid,
    crc_bit,
    crc_value
);

  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire crc_clear;
  input wire crc_valid;
  input wire crc_bit;
  output reg [TRN_PLD_CRC_W-1:0] crc_value;

  wire feedback;

  assign feedback = crc_value[TRN_PLD_CRC_W-1] ^ crc_bit;

  // Shift one bit through the polynomial
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_value <= TRN_PLD_CRC_INIT;
    end else if (crc_clear) begin
      crc_value <= TRN_PLD_CRC_INIT;
    end else if (crc_valid) begin
      crc_value <= {crc_value[TRN_PLD_CRC_W-2:0], 1'b0} ^
          (feedback ? TRN_PLD_CRC_POLY : {TRN_PLD_CRC_W{1'b0}});
    end
  end

endmodule

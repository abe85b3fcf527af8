// Polarity blocks and shift register

module trn_sts_pol (
    clk,
    rst_n,
    pol_start,
    pol_stop,
    pol_clear,
    pol_shift,
    cfg_key,
    cfg_counter,
    cfg_blocks,
    pol_pulses,
    pol_next,
    pol_ready,
    pol_valid,
    pol_sign
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pol_start;
  input wire pol_stop;
  input wire pol_clear;
  input wire pol_shift;
  input wire [TRN_AES_W-1:0] cfg_key;
  input wire [TRN_AES_W-1:0] cfg_counter;
  input wire [TRN_STS_BLOCK_W-1:0] cfg_blocks;
  input wire [TRN_STS_PULSE_W-1:0] pol_pulses;
  output reg [TRN_STS_PULSE_W-1:0] pol_next;
  output wire pol_ready;
  output wire [TRN_STS_SHIFT_DEPTH-1:0] pol_valid;
  output wire [TRN_STS_SHIFT_DEPTH-1:0] pol_sign;

  reg [TRN_AES_W-1:0] key;
  reg [TRN_AES_W-1:0] counter;
  reg [TRN_STS_BLOCK_W-1:0] launch_block;
  reg launch_parity;
  reg running;
  reg [TRN_AES_W-1:0] buffer0;
  reg [TRN_AES_W-1:0] buffer1;
  reg [1:0] buffer_ready;
  reg [TRN_STS_COLS-1:0] shift_valid;
  reg [TRN_STS_COLS-1:0] shift_sign;

  wire aes_busy;
  wire aes_done;
  wire [TRN_AES_W-1:0] aes_result;
  wire aes_launch;
  wire next_parity;
  wire [TRN_STS_BIT_W-1:0] next_bit;
  wire [TRN_AES_W-1:0] next_buffer;
  wire next_valid;
  wire next_sign;
  wire block_last;
  wire buffer_free;

  // Launch the next block into a free buffer
  assign aes_launch = running && !aes_busy && !aes_done && (launch_block < cfg_blocks) &&
      !buffer_ready[launch_block[0]];

  trn_sts_aes u_aes (
      .clk(clk),
      .rst_n(rst_n),
      .aes_clear(pol_start || pol_stop),
      .aes_start(aes_launch),
      .aes_key(key),
      .aes_text(counter),
      .aes_busy(aes_busy),
      .aes_done(aes_done),
      .aes_result(aes_result)
  );

  // Step the block counter, which wraps modulo 2^128
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key <= {TRN_AES_W{1'b0}};
      counter <= {TRN_AES_W{1'b0}};
      launch_block <= {TRN_STS_BLOCK_W{1'b0}};
      launch_parity <= 1'b0;
      running <= 1'b0;
    end else if (pol_start) begin
      key <= cfg_key;
      counter <= cfg_counter;
      launch_block <= {TRN_STS_BLOCK_W{1'b0}};
      launch_parity <= 1'b0;
      running <= 1'b1;
    end else if (pol_stop) begin
      running <= 1'b0;
    end else if (aes_launch) begin
      counter <= counter + 1'b1;
      launch_block <= launch_block + 1'b1;
      launch_parity <= launch_block[0];
    end
  end

  // Select the next pulse, bit 127 - i of its block
  assign next_parity = pol_next[TRN_STS_BIT_W];
  assign next_bit = ~pol_next[TRN_STS_BIT_W-1:0];
  assign next_buffer = next_parity ? buffer1 : buffer0;
  assign next_valid = (pol_next < pol_pulses);
  assign next_sign = next_buffer[next_bit];
  assign pol_ready = buffer_ready[next_parity];
  assign block_last = &pol_next[TRN_STS_BIT_W-1:0];
  assign buffer_free = pol_shift && next_valid && block_last;

  // Fill a buffer when its block is done, free it after its last pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer0 <= {TRN_AES_W{1'b0}};
      buffer1 <= {TRN_AES_W{1'b0}};
      buffer_ready <= 2'b00;
    end else if (pol_start || pol_stop) begin
      buffer_ready <= 2'b00;
    end else begin
      if (aes_done && !launch_parity) begin
        buffer0 <= aes_result;
      end
      if (aes_done && launch_parity) begin
        buffer1 <= aes_result;
      end
      if (aes_done && !launch_parity) begin
        buffer_ready[0] <= 1'b1;
      end else if (buffer_free && !next_parity) begin
        buffer_ready[0] <= 1'b0;
      end
      if (aes_done && launch_parity) begin
        buffer_ready[1] <= 1'b1;
      end else if (buffer_free && next_parity) begin
        buffer_ready[1] <= 1'b0;
      end
    end
  end

  // Shift the pulses through the window columns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_next <= {TRN_STS_PULSE_W{1'b0}};
      shift_valid <= {TRN_STS_COLS{1'b0}};
      shift_sign <= {TRN_STS_COLS{1'b0}};
    end else if (pol_clear) begin
      pol_next <= {TRN_STS_PULSE_W{1'b0}};
      shift_valid <= {TRN_STS_COLS{1'b0}};
      shift_sign <= {TRN_STS_COLS{1'b0}};
    end else if (pol_shift) begin
      pol_next <= pol_next + 1'b1;
      shift_valid <= {shift_valid[TRN_STS_COLS-2:0], next_valid};
      shift_sign <= {shift_sign[TRN_STS_COLS-2:0], next_sign};
    end
  end

  // Entry 0 is the next pulse, entry j the pulse j before it
  assign pol_valid = {shift_valid, next_valid};
  assign pol_sign  = {shift_sign, next_sign};

endmodule

// Payload octets, length check, CRC compare and buffer

module trn_pld_buf (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    cfg_frame_pld_en,
    vit_bit_valid,
    vit_bit,
    wgt_valid,
    wgt_shift,
    seq_pld_rd_addr,
    buf_state,
    buf_steps_known,
    buf_steps,
    buf_end_valid,
    buf_stop,
    pld_length_valid,
    pld_length,
    pld_done,
    pld_error,
    pld_error_code,
    pld_rd_data,
    pld_status
);

  `include "trn_defs.vh"
  `include "trn_pld_defs.vh"

  localparam integer BITS_W = TRN_PLD_STEP_W;
  localparam integer OCTETS_W = BITS_W - 3;
  localparam integer WORD_W = 32;
  localparam integer LANE_W = 2;
  localparam integer EMPTY_STEPS = TRN_PLD_HEAD_OCTETS * 8 + TRN_PLD_TAIL_BITS;
  localparam [TRN_PLD_STEP_W-1:0] STEPS_EMPTY = EMPTY_STEPS[TRN_PLD_STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire cfg_frame_pld_en;
  input wire vit_bit_valid;
  input wire vit_bit;
  input wire wgt_valid;
  input wire [TRN_PLD_SHIFT_W-1:0] wgt_shift;
  input wire [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  output reg [TRN_PLD_BUF_STATE_W-1:0] buf_state;
  output reg buf_steps_known;
  output reg [TRN_PLD_STEP_W-1:0] buf_steps;
  output reg buf_end_valid;
  output reg buf_stop;
  output reg pld_length_valid;
  output reg [TRN_PLD_LEN_W-1:0] pld_length;
  output reg pld_done;
  output reg pld_error;
  output reg [3:0] pld_error_code;
  output reg [WORD_W-1:0] pld_rd_data;
  output wire [TRN_PLD_STATUS_W-1:0] pld_status;

  // Bits and octets
  reg [BITS_W-1:0] bit_count;
  reg [TRN_PLD_OCTET_W-2:0] partial;
  reg [TRN_PLD_OCTET_W-1:0] crc_high;

  // Payload buffer, data only, so it is not reset
  reg [WORD_W-1:0] buffer[0:TRN_PLD_BUF_WORDS-1];

  // Status fields
  reg status_length_valid;
  reg status_done;
  reg status_length_error;
  reg status_crc_error;
  reg [TRN_PLD_SHIFT_W-1:0] status_shift;

  wire take;
  wire [TRN_PLD_OCTET_W-1:0] octet;
  wire octet_end;
  wire [OCTETS_W-1:0] octet_number;
  wire [OCTETS_W-1:0] data_number;
  wire [OCTETS_W-1:0] crc_octets;
  wire [TRN_PLD_CRC_W-1:0] crc_value;
  wire crc_take;
  wire data_octet;
  wire crc_high_octet;
  wire crc_low_octet;
  wire [TRN_PLD_STEP_W-1:0] steps;
  wire unused_number;

  assign take = (buf_state == TRN_PLD_BUF_RUN) && vit_bit_valid && !seq_stop && !seq_start;
  assign octet = {partial, vit_bit};
  assign octet_end = take && (&bit_count[2:0]);
  assign octet_number = bit_count[BITS_W-1:3];
  assign data_number = octet_number - 1'b1;
  assign crc_octets = {1'b0, pld_length[TRN_PLD_LEN_W-2:0]} + 1'b1;
  assign data_octet = buf_steps_known && (octet_number != 0) && (octet_number < crc_octets);
  assign crc_high_octet = buf_steps_known && (octet_number == crc_octets);
  assign crc_low_octet = buf_steps_known && (octet_number == crc_octets + 1'b1);
  assign crc_take = take && (!buf_steps_known || octet_number < crc_octets);
  assign steps = {1'b0, octet[TRN_PLD_OCTET_W-2:0], 3'd0} + STEPS_EMPTY;
  assign unused_number = data_number[OCTETS_W-1];

  // Follow the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_state <= TRN_PLD_BUF_IDLE;
    end else if (seq_start) begin
      buf_state <= cfg_frame_pld_en ? TRN_PLD_BUF_RUN : TRN_PLD_BUF_IDLE;
    end else if (seq_stop) begin
      buf_state <= TRN_PLD_BUF_IDLE;
    end else if (buf_state == TRN_PLD_BUF_RUN && octet_end) begin
      if (octet_number == 0 && octet[TRN_PLD_OCTET_W-1]) begin
        buf_state <= TRN_PLD_BUF_END;
      end else if (crc_low_octet) begin
        buf_state <= TRN_PLD_BUF_END;
      end
    end
  end

  // Count the bits and gather octets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_count <= {BITS_W{1'b0}};
      partial   <= {(TRN_PLD_OCTET_W - 1) {1'b0}};
    end else if (seq_start) begin
      bit_count <= {BITS_W{1'b0}};
    end else if (take) begin
      bit_count <= bit_count + 1'b1;
      partial   <= octet[TRN_PLD_OCTET_W-2:0];
    end
  end

  // Check the length octet and hand the step count to the decoder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pld_length <= {TRN_PLD_LEN_W{1'b0}};
      pld_length_valid <= 1'b0;
      buf_steps_known <= 1'b0;
      buf_steps <= {TRN_PLD_STEP_W{1'b0}};
      buf_end_valid <= 1'b0;
      buf_stop <= 1'b0;
    end else if (seq_start) begin
      pld_length <= {TRN_PLD_LEN_W{1'b0}};
      pld_length_valid <= 1'b0;
      buf_steps_known <= 1'b0;
      buf_end_valid <= 1'b0;
      buf_stop <= 1'b0;
    end else begin
      pld_length_valid <= 1'b0;
      buf_end_valid <= 1'b0;
      buf_stop <= 1'b0;
      if (octet_end && octet_number == 0) begin
        pld_length <= octet;
        pld_length_valid <= 1'b1;
        if (octet[TRN_PLD_OCTET_W-1]) begin
          buf_stop <= 1'b1;
        end else begin
          buf_steps_known <= 1'b1;
          buf_steps <= steps;
          buf_end_valid <= 1'b1;
        end
      end
    end
  end

  // Raise the outcome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_high <= {TRN_PLD_OCTET_W{1'b0}};
      pld_done <= 1'b0;
      pld_error <= 1'b0;
      pld_error_code <= 4'd0;
    end else if (seq_start) begin
      pld_done <= 1'b0;
      pld_error <= 1'b0;
      pld_error_code <= 4'd0;
    end else begin
      pld_done  <= 1'b0;
      pld_error <= 1'b0;
      if (octet_end && octet_number == 0 && octet[TRN_PLD_OCTET_W-1]) begin
        pld_error <= 1'b1;
        pld_error_code <= TRN_ERR_LENGTH;
      end
      if (octet_end && crc_high_octet) begin
        crc_high <= octet;
      end
      if (octet_end && crc_low_octet) begin
        if ({crc_high, octet} == crc_value) begin
          pld_done <= 1'b1;
        end else begin
          pld_error <= 1'b1;
          pld_error_code <= TRN_ERR_CRC;
        end
      end
    end
  end

  // Check the length octet and the data octets
  trn_pld_crc u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .crc_clear(seq_start),
      .crc_valid(crc_take),
      .crc_bit(vit_bit),
      .crc_value(crc_value)
  );

  // Write the data octets, clearing a word at its first byte
  always @(posedge clk) begin
    if (octet_end && data_octet) begin
      if (data_number[LANE_W-1:0] == 2'd0) begin
        buffer[data_number[OCTETS_W-2:LANE_W]] <= {{(WORD_W - TRN_PLD_OCTET_W) {1'b0}}, octet};
      end else begin
        buffer[data_number[OCTETS_W-2:LANE_W]][TRN_PLD_OCTET_W*data_number[LANE_W-1:0]+:TRN_PLD_OCTET_W]
            <= octet;
      end
    end
  end

  // Read one word per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pld_rd_data <= {WORD_W{1'b0}};
    end else begin
      pld_rd_data <= buffer[seq_pld_rd_addr];
    end
  end

  // Keep the status of the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_length_valid <= 1'b0;
      status_done <= 1'b0;
      status_length_error <= 1'b0;
      status_crc_error <= 1'b0;
      status_shift <= {TRN_PLD_SHIFT_W{1'b0}};
    end else if (seq_start) begin
      status_length_valid <= 1'b0;
      status_done <= 1'b0;
      status_length_error <= 1'b0;
      status_crc_error <= 1'b0;
      status_shift <= {TRN_PLD_SHIFT_W{1'b0}};
    end else begin
      if (pld_length_valid) begin
        status_length_valid <= 1'b1;
      end
      if (pld_done) begin
        status_done <= 1'b1;
      end
      if (pld_error && pld_error_code == TRN_ERR_LENGTH) begin
        status_length_error <= 1'b1;
      end
      if (pld_error && pld_error_code == TRN_ERR_CRC) begin
        status_crc_error <= 1'b1;
      end
      if (wgt_valid) begin
        status_shift <= wgt_shift;
      end
    end
  end

  assign pld_status = {
    {(TRN_PLD_STATUS_W - TRN_PLD_STATUS_SHIFT_LSB - TRN_PLD_SHIFT_W) {1'b0}},
    status_shift,
    {(TRN_PLD_STATUS_SHIFT_LSB - TRN_PLD_STATUS_CRC_ERROR - 1) {1'b0}},
    status_crc_error,
    status_length_error,
    status_done,
    status_length_valid,
    pld_length
  };

endmodule

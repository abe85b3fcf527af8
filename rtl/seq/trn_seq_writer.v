// Report writer

module trn_seq_writer (
    clk,
    rst_n,
    report_start,
    report_octets,
    fifo_words,
    word_index,
    word_data,
    seq_pld_rd_addr,
    pld_rd_data,
    push,
    push_data,
    push_keep,
    push_last,
    writer_busy,
    writer_wait,
    writer_wait_event,
    writer_done
);

  `include "trn_defs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire report_start;
  input wire [TRN_PLD_LEN_W-2:0] report_octets;
  input wire [TRN_SEQ_WORDS_W-1:0] fifo_words;
  output wire [TRN_SEQ_WORD_IDX_W-1:0] word_index;
  input wire [31:0] word_data;
  output wire [TRN_PLD_BUF_AW-1:0] seq_pld_rd_addr;
  input wire [31:0] pld_rd_data;
  output wire push;
  output wire [31:0] push_data;
  output wire [TRN_SEQ_KEEP_W-1:0] push_keep;
  output wire push_last;
  output wire writer_busy;
  output wire writer_wait;
  output wire writer_wait_event;
  output wire writer_done;

  reg [TRN_SEQ_WR_W-1:0] wr_state;
  reg [TRN_SEQ_PKT_IDX_W-1:0] wr_index;
  reg [TRN_SEQ_PKT_IDX_W-1:0] wr_last_index;
  reg [TRN_SEQ_KEEP_W-1:0] wr_last_keep;
  reg [TRN_SEQ_WORDS_W-1:0] wr_size;
  reg [TRN_PLD_BUF_AW-1:0] wr_pld_addr;
  reg [TRN_SEQ_KEEP_W-1:0] start_keep;
  wire [31:0] keep_mask;
  wire [TRN_PLD_BUF_AW:0] start_pld_words;
  wire [TRN_SEQ_WORDS_W-1:0] start_size;
  wire [TRN_SEQ_WORDS_W-1:0] check_size;
  wire [TRN_SEQ_WORDS_W:0] fill;
  wire wr_room;
  wire wr_last;
  wire in_payload;
  wire addr_step;

  // Size the packet, 16 report words and the payload octets rounded up to words
  assign start_pld_words = {1'b0, report_octets[TRN_PLD_LEN_W-2:2]} +
      {{TRN_PLD_BUF_AW{1'b0}}, |report_octets[1:0]};
  assign start_size = TRN_SEQ_REPORT_WORDS +
      {{(TRN_SEQ_WORDS_W - TRN_PLD_BUF_AW - 1) {1'b0}}, start_pld_words};

  always @(*) begin
    case (report_octets[1:0])
      2'd1: start_keep = 4'b0001;
      2'd2: start_keep = 4'b0011;
      2'd3: start_keep = 4'b0111;
      default: start_keep = 4'b1111;
    endcase
  end

  // Check room for this packet only, at the hand-off and while waiting
  assign check_size = (wr_state == TRN_SEQ_WR_IDLE) ? start_size : wr_size;
  assign fill = {1'b0, fifo_words} + {1'b0, check_size};
  assign wr_room = (fill <= TRN_SEQ_FIFO_ROOM);
  assign wr_last = (wr_index == wr_last_index);
  assign in_payload = (wr_index >= TRN_SEQ_FIRST_PLD_WORD);

  // Step the buffer address from the last report word on, one word ahead of the push
  assign addr_step = (wr_state == TRN_SEQ_WR_WRITE) && (wr_index >= TRN_SEQ_LAST_REPORT_WORD);

  // Sequence the packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state <= TRN_SEQ_WR_IDLE;
      wr_index <= {TRN_SEQ_PKT_IDX_W{1'b0}};
      wr_last_index <= {TRN_SEQ_PKT_IDX_W{1'b0}};
      wr_last_keep <= {TRN_SEQ_KEEP_W{1'b1}};
      wr_size <= {TRN_SEQ_WORDS_W{1'b0}};
      wr_pld_addr <= {TRN_PLD_BUF_AW{1'b0}};
    end else begin
      case (wr_state)
        TRN_SEQ_WR_IDLE: begin
          wr_index <= {TRN_SEQ_PKT_IDX_W{1'b0}};
          wr_pld_addr <= {TRN_PLD_BUF_AW{1'b0}};
          if (report_start) begin
            wr_state <= wr_room ? TRN_SEQ_WR_WRITE : TRN_SEQ_WR_WAIT;
            wr_size <= start_size;
            wr_last_index <= start_size[TRN_SEQ_PKT_IDX_W-1:0] - 1'b1;
            wr_last_keep <= start_keep;
          end
        end
        TRN_SEQ_WR_WAIT: begin
          if (wr_room) begin
            wr_state <= TRN_SEQ_WR_WRITE;
          end
        end
        TRN_SEQ_WR_WRITE: begin
          wr_index <= wr_index + 1'b1;
          if (wr_last) begin
            wr_state <= TRN_SEQ_WR_IDLE;
            wr_pld_addr <= {TRN_PLD_BUF_AW{1'b0}};
          end else if (addr_step) begin
            wr_pld_addr <= wr_pld_addr + 1'b1;
          end
        end
        default: begin
          wr_state <= TRN_SEQ_WR_IDLE;
        end
      endcase
    end
  end

  // Clear the octets past the end of the payload
  assign keep_mask = {{8{push_keep[3]}}, {8{push_keep[2]}}, {8{push_keep[1]}}, {8{push_keep[0]}}};

  assign word_index = wr_index[TRN_SEQ_WORD_IDX_W-1:0];
  assign seq_pld_rd_addr = wr_pld_addr;
  assign push = (wr_state == TRN_SEQ_WR_WRITE);
  assign push_keep = (in_payload && wr_last) ? wr_last_keep : {TRN_SEQ_KEEP_W{1'b1}};
  assign push_data = in_payload ? (pld_rd_data & keep_mask) : word_data;
  assign push_last = wr_last;
  assign writer_busy = (wr_state != TRN_SEQ_WR_IDLE);
  assign writer_wait = (wr_state == TRN_SEQ_WR_WAIT);
  assign writer_wait_event = (wr_state == TRN_SEQ_WR_IDLE) && report_start && !wr_room;
  assign writer_done = push && wr_last;

endmodule

// Report writer

module trn_seq_writer (
    clk,
    rst_n,
    report_start,
    fifo_words,
    word_index,
    word_data,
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

  input wire clk;
  input wire rst_n;
  input wire report_start;
  input wire [TRN_SEQ_WORDS_W-1:0] fifo_words;
  output wire [TRN_SEQ_WORD_IDX_W-1:0] word_index;
  input wire [31:0] word_data;
  output wire push;
  output wire [31:0] push_data;
  output wire [TRN_SEQ_KEEP_W-1:0] push_keep;
  output wire push_last;
  output wire writer_busy;
  output wire writer_wait;
  output wire writer_wait_event;
  output wire writer_done;


  reg [TRN_SEQ_WR_W-1:0] wr_state;
  reg [TRN_SEQ_WORD_IDX_W-1:0] wr_index;
  wire wr_room;
  wire wr_last;

  // Room for a whole packet
  assign wr_room = (fifo_words <= TRN_SEQ_ROOM_LIMIT);
  assign wr_last = (wr_index == TRN_SEQ_LAST_WORD);

  // Sequence the packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state <= TRN_SEQ_WR_IDLE;
      wr_index <= {TRN_SEQ_WORD_IDX_W{1'b0}};
    end else begin
      case (wr_state)
        TRN_SEQ_WR_IDLE: begin
          wr_index <= {TRN_SEQ_WORD_IDX_W{1'b0}};
          if (report_start) begin
            wr_state <= wr_room ? TRN_SEQ_WR_WRITE : TRN_SEQ_WR_WAIT;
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
          end
        end
        default: begin
          wr_state <= TRN_SEQ_WR_IDLE;
        end
      endcase
    end
  end

  assign word_index = wr_index;
  assign push = (wr_state == TRN_SEQ_WR_WRITE);
  assign push_data = word_data;
  assign push_keep = {TRN_SEQ_KEEP_W{1'b1}};
  assign push_last = wr_last;
  assign writer_busy = (wr_state != TRN_SEQ_WR_IDLE);
  assign writer_wait = (wr_state == TRN_SEQ_WR_WAIT);
  assign writer_wait_event = (wr_state == TRN_SEQ_WR_IDLE) && report_start && !wr_room;
  assign writer_done = push && wr_last;

endmodule

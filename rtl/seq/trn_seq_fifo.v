// Report output FIFO

module trn_seq_fifo (
    clk,
    rst_n,
    push,
    push_data,
    push_keep,
    push_last,
    fifo_words,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast
);

  `include "trn_defs.vh"
  `include "trn_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [31:0] push_data;
  input wire [TRN_SEQ_KEEP_W-1:0] push_keep;
  input wire push_last;
  output wire [TRN_SEQ_WORDS_W-1:0] fifo_words;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [31:0] m_axis_tdata;
  output wire [TRN_SEQ_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;

  reg [TRN_SEQ_FIFO_W-1:0] fifo_mem[0:TRN_SEQ_FIFO_DEPTH-1];
  reg [TRN_SEQ_FIFO_AW-1:0] fifo_wr_ptr;
  reg [TRN_SEQ_FIFO_AW-1:0] fifo_rd_ptr;
  reg [TRN_SEQ_FIFO_AW-1:0] fifo_count;
  reg fifo_out_valid;
  reg [TRN_SEQ_FIFO_W-1:0] fifo_out_word;
  wire fifo_pop;

  // Refill the output register when it empties or is taken
  assign fifo_pop = (fifo_count != {TRN_SEQ_FIFO_AW{1'b0}}) && (!fifo_out_valid || m_axis_tready);

  // Store words
  always @(posedge clk) begin
    if (push) begin
      fifo_mem[fifo_wr_ptr] <= {push_last, push_keep, push_data};
    end
  end

  // Move pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {TRN_SEQ_FIFO_AW{1'b0}};
      fifo_rd_ptr <= {TRN_SEQ_FIFO_AW{1'b0}};
      fifo_count  <= {TRN_SEQ_FIFO_AW{1'b0}};
    end else begin
      if (push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == TRN_SEQ_FIFO_LAST) ? {TRN_SEQ_FIFO_AW{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == TRN_SEQ_FIFO_LAST) ? {TRN_SEQ_FIFO_AW{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (!push && fifo_pop) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // Drive the stream from a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_out_valid <= 1'b0;
      fifo_out_word  <= {TRN_SEQ_FIFO_W{1'b0}};
    end else if (fifo_pop) begin
      fifo_out_valid <= 1'b1;
      fifo_out_word  <= fifo_mem[fifo_rd_ptr];
    end else if (m_axis_tready) begin
      fifo_out_valid <= 1'b0;
    end
  end

  assign fifo_words = {1'b0, fifo_count} + {{(TRN_SEQ_WORDS_W - 1) {1'b0}}, fifo_out_valid};
  assign m_axis_tvalid = fifo_out_valid;
  assign m_axis_tdata = fifo_out_word[31:0];
  assign m_axis_tkeep = fifo_out_word[32+:TRN_SEQ_KEEP_W];
  assign m_axis_tlast = fifo_out_word[TRN_SEQ_FIFO_W-1];

endmodule

// Output FIFO formal wrapper

module trn_seq_fifo_formal (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [31:0] push_data,
    input logic [3:0] push_keep,
    input logic push_last,
    input logic m_axis_tready,
    input logic tag_first_pick,
    input logic tag_second_pick
);

  `include "trn_seq_defs.vh"

  localparam int Depth = TRN_SEQ_FIFO_DEPTH;
  localparam int WordW = TRN_SEQ_FIFO_W;
  localparam int AddrW = TRN_SEQ_FIFO_AW;
  localparam int CountW = TRN_SEQ_WORDS_W;

  localparam logic [1:0] TagFree = 2'd0;
  localparam logic [1:0] TagHeld = 2'd1;
  localparam logic [1:0] TagGone = 2'd2;

  logic [CountW-1:0] fifo_words;
  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tlast;

  trn_seq_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .push_keep(push_keep),
      .push_last(push_last),
      .fifo_words(fifo_words),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast)
  );

  logic accept;
  logic [WordW-1:0] push_word;
  logic [WordW-1:0] out_word;
  logic [CountW-1:0] words_held;

  assign accept = m_axis_tvalid && m_axis_tready;
  assign push_word = {push_last, push_keep, push_data};
  assign out_word = {m_axis_tlast, m_axis_tkeep, m_axis_tdata};

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Write only with room, as the report writer does
  always_comb if (rst_n && push) assume (int'(fifo_words) < Depth);

  // Count words written and not yet accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_held <= '0;
    end else begin
      words_held <= words_held + CountW'(push) - CountW'(accept);
    end
  end

  // Tag two words, the second written after the first
  logic [1:0] first_state;
  logic [1:0] second_state;
  logic [CountW-1:0] first_ahead;
  logic [CountW-1:0] second_ahead;
  logic [WordW-1:0] first_word;
  logic [WordW-1:0] second_word;
  logic first_take;
  logic second_take;
  logic first_leaves;
  logic second_leaves;

  assign first_take = push && tag_first_pick && first_state == TagFree;
  assign second_take = push && tag_second_pick && second_state == TagFree && first_state != TagFree;
  assign first_leaves = accept && first_state == TagHeld && first_ahead == '0;
  assign second_leaves = accept && second_state == TagHeld && second_ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state <= TagFree;
      first_ahead <= '0;
      first_word  <= '0;
    end else if (first_take) begin
      first_state <= TagHeld;
      first_ahead <= words_held - CountW'(accept);
      first_word  <= push_word;
    end else if (first_leaves) begin
      first_state <= TagGone;
    end else if (accept && first_state == TagHeld) begin
      first_ahead <= first_ahead - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_state <= TagFree;
      second_ahead <= '0;
      second_word  <= '0;
    end else if (second_take) begin
      second_state <= TagHeld;
      second_ahead <= words_held - CountW'(accept);
      second_word  <= push_word;
    end else if (second_leaves) begin
      second_state <= TagGone;
    end else if (accept && second_state == TagHeld) begin
      second_ahead <= second_ahead - 1'b1;
    end
  end

  // Locate each tagged word inside the FIFO
  logic [  AddrW:0] first_slot_sum;
  logic [  AddrW:0] second_slot_sum;
  logic [AddrW-1:0] first_slot;
  logic [AddrW-1:0] second_slot;
  logic [  AddrW:0] write_sum;
  logic [AddrW-1:0] write_slot;

  assign first_slot_sum = (AddrW + 1)'(u_fifo.fifo_rd_ptr) + first_ahead - (AddrW + 1)'(u_fifo.fifo_out_valid);
  assign second_slot_sum = (AddrW + 1)'(u_fifo.fifo_rd_ptr) + second_ahead - (AddrW + 1)'(u_fifo.fifo_out_valid);
  assign first_slot = (first_slot_sum >= Depth) ? AddrW'(first_slot_sum - Depth) : AddrW'(first_slot_sum);
  assign second_slot = (second_slot_sum >= Depth) ? AddrW'(second_slot_sum - Depth) : AddrW'(second_slot_sum);
  assign write_sum = (AddrW + 1)'(u_fifo.fifo_rd_ptr) + (AddrW + 1)'(u_fifo.fifo_count);
  assign write_slot = (write_sum >= Depth) ? AddrW'(write_sum - Depth) : AddrW'(write_sum);

  // Check the stream against the scoreboard
  always_ff @(posedge clk) begin
    if (rst_n && !init_cycle) begin
      a_count : assert (fifo_words == words_held);
      a_bound : assert (int'(fifo_words) <= Depth);
      a_no_write_full : assert (!push || int'(u_fifo.fifo_count) < Depth);
      a_first_data : assert (!first_leaves || out_word == first_word);
      a_second_data : assert (!second_leaves || out_word == second_word);
      a_order : assert (!second_leaves || first_state == TagGone);
      a_first_queued : assert (first_state != TagHeld || first_ahead < words_held);
      a_second_queued : assert (second_state != TagHeld || second_ahead < words_held);
      a_second_behind :
      assert (second_state != TagHeld || first_state != TagHeld || first_ahead < second_ahead);
    end
  end

  // Hold the pointers and tagged words in step, so that induction closes
  always_ff @(posedge clk) begin
    if (rst_n && !init_cycle) begin
      a_second_after : assert (second_state == TagFree || first_state != TagFree);
      a_second_gone : assert (second_state != TagGone || first_state == TagGone);
      a_first_state : assert (first_state != 2'd3);
      a_second_state : assert (second_state != 2'd3);
      a_read_range : assert (int'(u_fifo.fifo_rd_ptr) < Depth);
      a_write_range : assert (int'(u_fifo.fifo_wr_ptr) < Depth);
      a_write_slot : assert (u_fifo.fifo_wr_ptr == write_slot);
      a_first_stored :
      assert (first_state != TagHeld ||
          (first_ahead == '0 && u_fifo.fifo_out_valid ? u_fifo.fifo_out_word == first_word
                                                       : u_fifo.fifo_mem[first_slot] == first_word));
      a_second_stored :
      assert (second_state != TagHeld ||
          (second_ahead == '0 && u_fifo.fifo_out_valid ? u_fifo.fifo_out_word == second_word
                                                        : u_fifo.fifo_mem[second_slot] == second_word));
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (rst_n && !init_cycle) begin
      c_full : cover (int'(fifo_words) == Depth);
      c_second_leaves : cover (second_leaves);
    end
  end

endmodule

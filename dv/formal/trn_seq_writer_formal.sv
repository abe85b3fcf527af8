// Report writer formal wrapper

module trn_seq_writer_formal (
    input logic clk,
    input logic rst_n,
    input logic report_start,
    input logic [6:0] report_octets,
    input logic [31:0] word_data,
    input logic [31:0] pld_rd_data,
    input logic m_axis_tready
);

  `include "trn_seq_defs.vh"

  localparam int Depth = TRN_SEQ_FIFO_DEPTH;
  localparam int ReportWords = 16;
  localparam int PacketMax = 48;

  logic [3:0] word_index;
  logic [4:0] seq_pld_rd_addr;
  logic push;
  logic [31:0] push_data;
  logic [3:0] push_keep;
  logic push_last;
  logic writer_busy;
  logic writer_wait;
  logic writer_wait_event;
  logic writer_done;
  logic [7:0] fifo_words;
  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tlast;

  trn_seq_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .report_start(report_start),
      .report_octets(report_octets),
      .fifo_words(fifo_words),
      .word_index(word_index),
      .word_data(word_data),
      .seq_pld_rd_addr(seq_pld_rd_addr),
      .pld_rd_data(pld_rd_data),
      .push(push),
      .push_data(push_data),
      .push_keep(push_keep),
      .push_last(push_last),
      .writer_busy(writer_busy),
      .writer_wait(writer_wait),
      .writer_wait_event(writer_wait_event),
      .writer_done(writer_done)
  );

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

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Hand a report over only to a free writer, as the state machine does
  always_comb if (rst_n && report_start) assume (!writer_busy);

  // Size the packet from its octet count
  int start_size;
  int start_pld_words;
  logic [3:0] start_keep;

  assign start_pld_words = (int'(report_octets) + 3) / 4;
  assign start_size = ReportWords + start_pld_words;
  assign start_keep = (report_octets[1:0] == 2'd0) ? 4'hF : 4'((1 << report_octets[1:0]) - 1);

  // Follow one packet from its hand-off
  logic pkt_active;
  logic pkt_room;
  int pkt_size;
  int pkt_written;
  logic [3:0] pkt_keep;
  int words_held;
  logic room_now;

  assign room_now = int'(fifo_words) + (pkt_active ? pkt_size : start_size) <= Depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_active <= 1'b0;
      pkt_room <= 1'b0;
      pkt_size <= 0;
      pkt_written <= 0;
      pkt_keep <= 4'hF;
    end else if (report_start) begin
      pkt_active <= 1'b1;
      pkt_room <= room_now;
      pkt_size <= start_size;
      pkt_written <= 0;
      pkt_keep <= start_keep;
    end else if (pkt_active) begin
      if (push) begin
        pkt_written <= pkt_written + 1;
        if (pkt_written == pkt_size - 1) begin
          pkt_active <= 1'b0;
          pkt_room   <= 1'b0;
        end
      end
      if (room_now) begin
        pkt_room <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_held <= 0;
    end else begin
      words_held <= words_held + int'(push) - int'(m_axis_tvalid && m_axis_tready);
    end
  end

  // Room, packet order and the writer's own flags
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_push_room : assert (!push || int'(fifo_words) < Depth);
      a_fifo_count : assert (int'(fifo_words) == words_held);
      a_fifo_bound : assert (int'(fifo_words) <= Depth);
      a_room_kept :
      assert (!(pkt_active && pkt_room) || int'(fifo_words) + pkt_size - pkt_written <= Depth);
      a_push_schedule : assert (push == (pkt_active && pkt_room));
      a_push_last : assert (!push || push_last == (pkt_written == pkt_size - 1));
      a_done : assert (writer_done == (push && push_last));
      a_report_word :
      assert (!(push && pkt_written < ReportWords) ||
          (word_index == 4'(pkt_written) && push_data == word_data && push_keep == 4'hF));
      a_payload_addr :
      assert (!pkt_active || pkt_written == pkt_size - 1 || int'(seq_pld_rd_addr) ==
          ((pkt_written >= ReportWords - 1) ? pkt_written - ReportWords + 1 : 0));
      a_payload_data :
      assert (!(push && pkt_written >= ReportWords) ||
          push_data == (pld_rd_data & {{8{push_keep[3]}}, {8{push_keep[2]}}, {8{push_keep[1]}}, {8{push_keep[0]}}}));
      a_addr_idle : assert (pkt_active || seq_pld_rd_addr == '0);
      a_wait_event : assert (writer_wait_event == (report_start && !room_now));
      a_payload_keep :
      assert (!(push && pkt_written >= ReportWords) || push_keep == (push_last ? pkt_keep : 4'hF));
      a_busy : assert (writer_busy == pkt_active);
      a_wait : assert (writer_wait == (pkt_active && !pkt_room));
      a_size : assert (!pkt_active || (pkt_size >= ReportWords && pkt_size <= PacketMax));
      a_written : assert (!pkt_active || (pkt_written >= 0 && pkt_written < pkt_size));
    end
  end

  // Hold the writer registers in step with the packet, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle && pkt_active) begin
      a_held_size : assert (int'(u_writer.wr_size) == pkt_size);
      a_held_last : assert (int'(u_writer.wr_last_index) == pkt_size - 1);
      a_held_index : assert (int'(u_writer.wr_index) == pkt_written);
      a_held_keep : assert (u_writer.wr_last_keep == pkt_keep);
    end
    if (rst_n && !init_cycle && !pkt_active) begin
      a_held_idle : assert (u_writer.wr_state == TRN_SEQ_WR_IDLE && u_writer.wr_pld_addr == '0);
    end
    if (rst_n && !init_cycle) begin
      a_held_count : assert (int'(u_fifo.fifo_count) <= Depth);
      a_held_out : assert (u_fifo.fifo_out_valid || u_fifo.fifo_count <= 7'd1);
    end
  end

  // Reach a wait for room and the longest packet to its end
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_wait : cover (writer_wait && pkt_room == 1'b0 && room_now);
      c_longest : cover (writer_done && pkt_size == PacketMax);
      c_last_keep : cover (writer_done && pkt_keep == 4'h1);
    end
  end

endmodule

// Viterbi decoder checker

module trn_pld_vit_checker (
    input logic clk,
    input logic rst_n,
    input logic vit_start,
    input logic vit_stop,
    input logic vit_soft_valid,
    input logic vit_end_valid,
    input logic [10:0] vit_end_step,
    input logic vit_bit_valid,
    input logic vit_bit_last,
    input logic [1:0] state,
    input logic soft_accept,
    input logic [10:0] step_count,
    input logic end_known,
    input logic [10:0] end_step,
    input logic write_enable,
    input logic [10:0] write_step,
    input logic [6:0] write_addr,
    input logic read_enable,
    input logic [6:0] read_addr,
    input logic best_valid,
    input logic final_go,
    input logic trace_start,
    input logic [10:0] trace_step,
    input logic [10:0] trace_first,
    input logic trace_busy
);

  localparam logic [1:0] StIdle = 2'd0;
  localparam logic [1:0] StRun = 2'd1;
  localparam logic [1:0] StFinal = 2'd2;
  localparam int PairSpacing = 8;
  localparam int EndLatest = 79;
  localparam int FirstStep = 63;
  localparam int Block = 16;
  localparam int Tail = 6;
  localparam int Depth = 128;
  localparam int ScheduleDelay = 6;
  localparam int BusyLimit = 120;

  int unsigned since_pair;
  logic pair_seen;
  logic written_any;
  int written_step;
  int read_step;
  int read_first;
  int bit_count;
  int unsigned busy_run;

  wire clear = vit_start || vit_stop;
  wire block_step = soft_accept && (step_count[3:0] == 4'hF) && (step_count >= FirstStep);

  // Find the first step of the final traceback
  function automatic int final_first(input int last_step);
    if (last_step < FirstStep + Block) return Block;
    return Block * ((last_step - FirstStep) / Block + 1);
  endfunction

  // Measure the space between soft pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pair <= 0;
      pair_seen <= 1'b0;
    end else if (clear) begin
      since_pair <= 0;
      pair_seen <= 1'b0;
    end else if (vit_soft_valid) begin
      since_pair <= 1;
      pair_seen <= 1'b1;
    end else if (since_pair < PairSpacing) begin
      since_pair <= since_pair + 1;
    end
  end

  // Track the survivor writes and the traceback reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_any <= 1'b0;
      written_step <= 0;
      read_step <= 0;
      read_first <= 0;
    end else if (clear) begin
      written_any <= 1'b0;
      written_step <= 0;
    end else begin
      if (write_enable) begin
        written_any <= 1'b1;
        written_step <= int'(write_step);
      end
      if (trace_start) begin
        read_step <= int'(trace_step);
        read_first <= int'(trace_first);
      end else if (read_enable) begin
        read_step <= read_step - 1;
      end
    end
  end

  // Count the released bits and the busy run of the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_count <= 0;
      busy_run <= 0;
    end else begin
      if (clear) begin
        bit_count <= 0;
      end else if (vit_bit_valid) begin
        bit_count <= bit_count + 1;
      end
      if (clear || !trace_busy) begin
        busy_run <= 0;
      end else begin
        busy_run <= busy_run + 1;
      end
    end
  end

  // Rules for the soft pairs and the end step
  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_soft_valid && pair_seen && state != StIdle |-> since_pair >= PairSpacing);

  a_end_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_accept && step_count == EndLatest |-> end_known);

  a_end_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_end_valid && state == StRun && !end_known
      |-> vit_end_step >= 11'd29 && vit_end_step <= 11'd1045);

  a_step_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) soft_accept |-> step_count != 11'h7FF);

  // Survivor writes
  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> write_addr == write_step[6:0]);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable && !clear |-> (written_any ? int'(write_step) == written_step + 1 : write_step == 11'd0));

  // Survivor reads
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable |-> written_any && read_step <= written_step && written_step - read_step < Depth);

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable |-> read_addr == read_step[6:0]);

  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> read_step > read_first);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable && write_enable |-> read_addr != write_addr);

  // Traceback schedule
  a_block_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      block_step |-> ##ScheduleDelay best_valid && trace_step == $past(step_count, ScheduleDelay));

  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n) trace_start |-> !trace_busy);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(best_valid && final_go));

  a_final_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_go |-> trace_step == end_step && int'(trace_first) == final_first(int'(end_step)));

  a_engine_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_run < BusyLimit);

  // Released bits
  a_bits_in_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) vit_bit_valid |-> state != StIdle);

  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_bit_last |-> vit_bit_valid && state == StFinal && bit_count + 1 == int'(end_step) - Tail + 1);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_stop && !vit_start |=> state == StIdle && !vit_bit_valid && !trace_busy);

  c_late_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      vit_end_valid && state == StRun && !end_known && step_count > vit_end_step);
  c_early_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      vit_end_valid && state == StRun && !end_known && step_count <= vit_end_step);
  c_final_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == StRun && end_known && written_any && written_step >= int'(end_step) && trace_busy);
  c_stop_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) vit_stop && state == StRun && trace_busy);
  c_last :
  cover property (@(posedge clk) disable iff (!rst_n) vit_bit_last);

endmodule

bind trn_pld_vit trn_pld_vit_checker u_pld_vit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vit_start(vit_start),
    .vit_stop(vit_stop),
    .vit_soft_valid(vit_soft_valid),
    .vit_end_valid(vit_end_valid),
    .vit_end_step(vit_end_step),
    .vit_bit_valid(vit_bit_valid),
    .vit_bit_last(vit_bit_last),
    .state(state),
    .soft_accept(soft_accept),
    .step_count(step_count),
    .end_known(end_known),
    .end_step(end_step),
    .write_enable(valid_s2),
    .write_step(step_s2),
    .write_addr(step_s2[6:0]),
    .read_enable(trace_read_enable),
    .read_addr(trace_read_addr),
    .best_valid(best_valid_s5),
    .final_go(final_go),
    .trace_start(trace_start),
    .trace_step(trace_step),
    .trace_first(trace_first),
    .trace_busy(trace_busy)
);

// Viterbi traceback formal wrapper

module trn_pld_vit_trace_formal (
    input logic clk,
    input logic rst_n,
    input logic trace_clear,
    input logic trace_start,
    input logic [10:0] trace_step,
    input logic [5:0] trace_state,
    input logic [10:0] trace_first,
    input logic [10:0] trace_last,
    input logic trace_final,
    input logic [63:0] trace_read_data
);

  `include "trn_pld_defs.vh"

  localparam int StepW = TRN_PLD_STEP_W;
  localparam int BlockReads = TRN_PLD_TB_FIRST_STEP;
  localparam int BlockBits = TRN_PLD_TB_BLOCK;
  localparam int TailBits = TRN_PLD_TAIL_BITS;
  localparam int FinalReadsMin = 13;
  localparam int FinalReadsMax = 61;
  localparam int BlockFirstBit = 66;
  localparam int BlockBusy = 80;
  localparam int FinalLastBit = 119;

  logic trace_busy;
  logic trace_read_enable;
  logic [TRN_PLD_SURV_AW-1:0] trace_read_addr;
  logic trace_bit_valid;
  logic trace_bit;
  logic trace_bit_last;

  trn_pld_vit_trace u_trace (
      .clk              (clk),
      .rst_n            (rst_n),
      .trace_clear      (trace_clear),
      .trace_start      (trace_start),
      .trace_step       (trace_step),
      .trace_state      (trace_state),
      .trace_first      (trace_first),
      .trace_last       (trace_last),
      .trace_final      (trace_final),
      .trace_busy       (trace_busy),
      .trace_read_enable(trace_read_enable),
      .trace_read_addr  (trace_read_addr),
      .trace_read_data  (trace_read_data),
      .trace_bit_valid  (trace_bit_valid),
      .trace_bit        (trace_bit),
      .trace_bit_last   (trace_bit_last)
  );

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Size each traceback as the decoder does
  int   start_reads;
  int   start_bits;
  logic start_taken;

  assign start_reads = int'(trace_step) - int'(trace_first);
  assign start_bits  = int'(trace_last) - int'(trace_first) + 1;
  assign start_taken = trace_start && !trace_clear;

  always_comb begin
    if (rst_n && start_taken) begin
      assume (!trace_busy);
      assume (trace_step > trace_first);
      assume (trace_last >= trace_first);
      if (trace_final) begin
        assume (start_reads >= FinalReadsMin && start_reads <= FinalReadsMax);
        assume (start_bits == start_reads - (TailBits - 1));
      end else begin
        assume (start_reads == BlockReads);
        assume (start_bits == BlockBits);
      end
    end
  end

  // Follow the traceback from its start
  logic active;
  logic final_run;
  logic [7:0] age;
  logic [7:0] reads;
  logic [7:0] bits;
  logic [StepW-1:0] start_step;
  logic [7:0] done_age;

  assign done_age = reads + bits + 8'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      final_run <= 1'b0;
      age <= '0;
      reads <= '0;
      bits <= '0;
      start_step <= '0;
    end else if (trace_clear) begin
      active <= 1'b0;
      age <= '0;
    end else if (trace_start) begin
      active <= 1'b1;
      final_run <= trace_final;
      age <= 8'd1;
      reads <= 8'(start_reads);
      bits <= 8'(start_bits);
      start_step <= trace_step;
    end else if (active) begin
      active <= (age < done_age);
      age <= age + 1'b1;
    end
  end

  // Check the schedule of reads, bits and busy
  logic expect_read;
  logic expect_data;
  logic expect_drain;
  logic expect_bit;
  logic [StepW-1:0] expect_step;

  assign expect_read  = active && age >= 8'd1 && age <= reads;
  assign expect_data  = active && age >= 8'd2 && age <= reads + 8'd1;
  assign expect_drain = active && age >= reads + 8'd2 && age <= reads + bits + 8'd1;
  assign expect_bit   = active && age >= reads + 8'd3 && age <= done_age;
  assign expect_step  = start_step - StepW'(age) + 1'b1;

  always_comb begin
    if (rst_n && !init_cycle) begin
      a_read_window : assert (trace_read_enable == expect_read);
      a_read_address : assert (!expect_read || trace_read_addr == expect_step[TRN_PLD_SURV_AW-1:0]);
      a_bit_window : assert (trace_bit_valid == expect_bit);
      a_bit_last : assert (trace_bit_last == (expect_bit && final_run && age == done_age));
      a_busy_window : assert (trace_busy == (expect_read || expect_data || expect_drain));
      a_final_bound : assert (!trace_bit_last || int'(age) <= FinalLastBit);
      a_block_first_bit :
      assert (!(active && !final_run && int'(age) == BlockFirstBit) || trace_bit_valid);
      a_block_busy : assert (!(trace_busy && !final_run) || int'(age) <= BlockBusy);
    end
  end

  // Hold the engine registers in step with the schedule, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle && active) begin
      a_age_range : assert (age >= 8'd1 && age <= done_age);
      a_reads_range :
      assert (final_run ? (int'(reads) >= FinalReadsMin && int'(reads) <= FinalReadsMax)
                                        : int'(reads) == BlockReads);
      a_bits_size :
      assert (final_run ? int'(bits) == int'(reads) - (TailBits - 1) : int'(bits) == BlockBits);
      a_final_held : assert (u_trace.final_trace == final_run);
      a_count_held : assert (u_trace.bit_count == bits[TRN_PLD_TB_COUNT_W-1:0]);
      a_stop_held : assert (u_trace.stop_step == start_step - StepW'(reads) + 1'b1);
      a_data_valid : assert (u_trace.data_valid_s1 == expect_data);
      a_draining : assert (u_trace.draining == expect_drain);
      a_read_step : assert (!expect_read || u_trace.read_step == expect_step);
      a_data_step : assert (!expect_data || u_trace.data_step_s1 == expect_step + 1'b1);
      a_drain_count :
      assert (!expect_drain ||
          u_trace.drain_count == TRN_PLD_TB_COUNT_W'(reads + bits + 8'd2 - age));
    end
    if (rst_n && !init_cycle && !active) begin
      a_idle :
      assert (!u_trace.reading && !u_trace.data_valid_s1 && !u_trace.draining && !trace_bit_valid);
    end
  end

  // Reach both kinds of traceback and the shortest final one to its end
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_block_read : cover (trace_read_enable && !final_run);
      c_final_longest : cover (trace_read_enable && final_run && int'(reads) == FinalReadsMax);
      c_final_last : cover (trace_bit_last && int'(reads) == FinalReadsMin);
    end
  end

endmodule

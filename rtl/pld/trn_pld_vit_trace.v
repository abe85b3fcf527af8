// Viterbi traceback and bit ordering

module trn_pld_vit_trace (
    clk,
    rst_n,
    trace_clear,
    trace_start,
    trace_step,
    trace_state,
    trace_first,
    trace_last,
    trace_final,
    trace_busy,
    trace_read_enable,
    trace_read_addr,
    trace_read_data,
    trace_bit_valid,
    trace_bit,
    trace_bit_last
);

  `include "trn_pld_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire trace_clear;
  input wire trace_start;
  input wire [TRN_PLD_STEP_W-1:0] trace_step;
  input wire [TRN_PLD_STATE_W-1:0] trace_state;
  input wire [TRN_PLD_STEP_W-1:0] trace_first;
  input wire [TRN_PLD_STEP_W-1:0] trace_last;
  input wire trace_final;
  output wire trace_busy;
  output wire trace_read_enable;
  output wire [TRN_PLD_SURV_AW-1:0] trace_read_addr;
  input wire [TRN_PLD_STATES-1:0] trace_read_data;
  output reg trace_bit_valid;
  output reg trace_bit;
  output reg trace_bit_last;

  reg reading;
  reg [TRN_PLD_STEP_W-1:0] read_step;
  reg [TRN_PLD_STEP_W-1:0] stop_step;
  reg [TRN_PLD_STEP_W-1:0] keep_step;
  reg [TRN_PLD_TB_COUNT_W-1:0] bit_count;
  reg final_trace;
  reg data_valid_s1;
  reg [TRN_PLD_STEP_W-1:0] data_step_s1;
  reg [TRN_PLD_STATE_W-1:0] trace_state_s1;
  reg [TRN_PLD_TB_ORDER-1:0] order;
  reg draining;
  reg [TRN_PLD_TB_COUNT_W-1:0] drain_count;

  wire [TRN_PLD_STATE_W-1:0] state_prev;
  wire data_keep;
  wire data_end;

  assign trace_busy = reading || data_valid_s1 || draining;
  assign trace_read_enable = reading;
  assign trace_read_addr = read_step[TRN_PLD_SURV_AW-1:0];

  // Step one state back through the returned word
  assign state_prev = {trace_state_s1[TRN_PLD_STATE_W-2:0], trace_read_data[trace_state_s1]};
  assign data_keep = (data_step_s1 <= keep_step);
  assign data_end = (data_step_s1 == stop_step);

  // Issue one survivor read per cycle from the start step down
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
      data_valid_s1 <= 1'b0;
      draining <= 1'b0;
    end else if (trace_clear) begin
      reading <= 1'b0;
      data_valid_s1 <= 1'b0;
      draining <= 1'b0;
    end else begin
      if (trace_start) begin
        reading <= 1'b1;
      end else if (reading && (read_step == stop_step)) begin
        reading <= 1'b0;
      end
      data_valid_s1 <= reading;
      if (data_valid_s1 && data_end) begin
        draining <= 1'b1;
      end else if (draining && (drain_count == {{(TRN_PLD_TB_COUNT_W - 1) {1'b0}}, 1'b1})) begin
        draining <= 1'b0;
      end
    end
  end

  // Hold the traceback window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_step <= {TRN_PLD_STEP_W{1'b0}};
      stop_step <= {TRN_PLD_STEP_W{1'b0}};
      keep_step <= {TRN_PLD_STEP_W{1'b0}};
      bit_count <= {TRN_PLD_TB_COUNT_W{1'b0}};
      final_trace <= 1'b0;
      data_step_s1 <= {TRN_PLD_STEP_W{1'b0}};
    end else if (trace_start) begin
      read_step <= trace_step;
      stop_step <= trace_first + 1'b1;
      keep_step <= trace_last + 1'b1;
      bit_count <= trace_last[TRN_PLD_TB_COUNT_W-1:0] - trace_first[TRN_PLD_TB_COUNT_W-1:0] + 1'b1;
      final_trace <= trace_final;
    end else if (reading) begin
      read_step <= read_step - 1'b1;
      data_step_s1 <= read_step;
    end
  end

  // Follow the survivor path and gather the kept bits, oldest ending on top
  always @(posedge clk) begin
    if (trace_start) begin
      trace_state_s1 <= trace_state;
    end else if (data_valid_s1) begin
      trace_state_s1 <= state_prev;
    end
    if (data_valid_s1 && data_keep) begin
      order <= {state_prev[TRN_PLD_STATE_W-1], order[TRN_PLD_TB_ORDER-1:1]};
    end else if (draining) begin
      order <= {order[TRN_PLD_TB_ORDER-2:0], 1'b0};
    end
  end

  // Count the bits still to release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count <= {TRN_PLD_TB_COUNT_W{1'b0}};
    end else if (data_valid_s1 && data_end) begin
      drain_count <= bit_count;
    end else if (draining) begin
      drain_count <= drain_count - 1'b1;
    end
  end

  // Release the bits in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_bit_valid <= 1'b0;
      trace_bit <= 1'b0;
      trace_bit_last <= 1'b0;
    end else if (trace_clear) begin
      trace_bit_valid <= 1'b0;
      trace_bit <= 1'b0;
      trace_bit_last <= 1'b0;
    end else begin
      trace_bit_valid <= draining;
      trace_bit <= draining && order[TRN_PLD_TB_ORDER-1];
      trace_bit_last <= draining && final_trace &&
          (drain_count == {{(TRN_PLD_TB_COUNT_W - 1) {1'b0}}, 1'b1});
    end
  end

endmodule

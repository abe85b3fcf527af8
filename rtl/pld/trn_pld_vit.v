// Viterbi decoder

module trn_pld_vit (
    clk,
    rst_n,
    vit_start,
    vit_stop,
    vit_soft_valid,
    vit_soft_a,
    vit_soft_b,
    vit_end_valid,
    vit_end_step,
    vit_bit_valid,
    vit_bit,
    vit_bit_last
);

  `include "trn_pld_defs.vh"

  localparam integer PATH_W = TRN_PLD_STATES * TRN_PLD_METRIC_W;
  localparam [TRN_PLD_STEP_W-1:0] FIRST_STEP = TRN_PLD_TB_FIRST_STEP[TRN_PLD_STEP_W-1:0];
  localparam [TRN_PLD_STEP_W-1:0] LAST_OFFSET = TRN_PLD_TB_DEPTH[TRN_PLD_STEP_W-1:0];
  localparam [TRN_PLD_STEP_W-1:0] BLOCK = TRN_PLD_TB_BLOCK[TRN_PLD_STEP_W-1:0];
  localparam [TRN_PLD_STEP_W-1:0] TAIL = TRN_PLD_TAIL_BITS[TRN_PLD_STEP_W-1:0];
  localparam [TRN_PLD_TB_BLOCK_W-1:0] BLOCK_END = {TRN_PLD_TB_BLOCK_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire vit_start;
  input wire vit_stop;
  input wire vit_soft_valid;
  input wire [TRN_PLD_SOFT_W-1:0] vit_soft_a;
  input wire [TRN_PLD_SOFT_W-1:0] vit_soft_b;
  input wire vit_end_valid;
  input wire [TRN_PLD_STEP_W-1:0] vit_end_step;
  output wire vit_bit_valid;
  output wire vit_bit;
  output wire vit_bit_last;

  reg [TRN_PLD_VIT_STATE_W-1:0] state;
  reg [TRN_PLD_STEP_W-1:0] step_count;
  reg end_known;
  reg [TRN_PLD_STEP_W-1:0] end_step;
  reg [TRN_PLD_STEP_W-1:0] end_limit;
  reg written_any;
  reg [TRN_PLD_STEP_W-1:0] written_step;
  reg [TRN_PLD_STEP_W-1:0] next_first;
  reg soft_valid_s0;
  reg [TRN_PLD_STEP_W-1:0] step_s0;
  reg [TRN_PLD_SOFT_W-1:0] soft_a_s0;
  reg [TRN_PLD_SOFT_W-1:0] soft_b_s0;

  wire clear;
  wire soft_accept;
  wire valid_s2;
  wire [TRN_PLD_STEP_W-1:0] step_s2;
  wire [PATH_W-1:0] path_s2;
  wire [TRN_PLD_STATES-1:0] decision_s2;
  wire block_end_s2;
  wire best_busy;
  wire best_valid_s5;
  wire [TRN_PLD_STEP_W-1:0] best_step_s5;
  wire [TRN_PLD_STATE_W-1:0] best_state_s5;
  wire final_go;
  wire trace_start;
  wire [TRN_PLD_STEP_W-1:0] trace_step;
  wire [TRN_PLD_STATE_W-1:0] trace_state;
  wire [TRN_PLD_STEP_W-1:0] trace_first;
  wire [TRN_PLD_STEP_W-1:0] trace_last;
  wire trace_busy;
  wire trace_read_enable;
  wire [TRN_PLD_SURV_AW-1:0] trace_read_addr;
  wire [TRN_PLD_STATES-1:0] trace_read_data;

  assign clear = vit_start || vit_stop;

  // Take soft pairs up to step max(E, 63) once the end is known
  assign soft_accept = vit_soft_valid && (state == TRN_PLD_VIT_RUN) && !clear &&
      (!end_known || (step_count <= end_limit));

  // Start a block traceback at every step 16*j + 63
  assign block_end_s2 = valid_s2 && (step_s2[TRN_PLD_TB_BLOCK_W-1:0] == BLOCK_END) &&
      (step_s2 >= FIRST_STEP);

  // Start the final traceback once nothing else can still use the engine
  assign final_go = (state == TRN_PLD_VIT_RUN) && !clear && end_known && written_any &&
      (written_step >= end_limit) && !best_busy && !trace_busy;

  assign trace_start = best_valid_s5 || final_go;
  assign trace_step = best_valid_s5 ? best_step_s5 : end_step;
  assign trace_state = best_valid_s5 ? best_state_s5 : {TRN_PLD_STATE_W{1'b0}};
  assign trace_first = best_valid_s5 ? (best_step_s5 - FIRST_STEP) : next_first;
  assign trace_last = best_valid_s5 ? (best_step_s5 - LAST_OFFSET) : (end_step - TAIL);

  // Run the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TRN_PLD_VIT_IDLE;
    end else if (vit_start) begin
      state <= TRN_PLD_VIT_RUN;
    end else if (vit_stop) begin
      state <= TRN_PLD_VIT_IDLE;
    end else begin
      case (state)
        TRN_PLD_VIT_RUN: begin
          if (final_go) begin
            state <= TRN_PLD_VIT_FINAL;
          end
        end
        TRN_PLD_VIT_FINAL: begin
          if (vit_bit_last) begin
            state <= TRN_PLD_VIT_IDLE;
          end
        end
        default: begin
          state <= TRN_PLD_VIT_IDLE;
        end
      endcase
    end
  end

  // Count the steps and take the end step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count <= {TRN_PLD_STEP_W{1'b0}};
      end_known  <= 1'b0;
      end_step   <= {TRN_PLD_STEP_W{1'b0}};
      end_limit  <= {TRN_PLD_STEP_W{1'b0}};
    end else if (clear) begin
      step_count <= {TRN_PLD_STEP_W{1'b0}};
      end_known  <= 1'b0;
      end_step   <= {TRN_PLD_STEP_W{1'b0}};
      end_limit  <= {TRN_PLD_STEP_W{1'b0}};
    end else begin
      if (soft_accept) begin
        step_count <= step_count + 1'b1;
      end
      if (vit_end_valid && (state == TRN_PLD_VIT_RUN) && !end_known) begin
        end_known <= 1'b1;
        end_step  <= vit_end_step;
        end_limit <= (vit_end_step > FIRST_STEP) ? vit_end_step : FIRST_STEP;
      end
    end
  end

  // Register the soft pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_valid_s0 <= 1'b0;
    end else begin
      soft_valid_s0 <= soft_accept;
    end
  end

  always @(posedge clk) begin
    if (soft_accept) begin
      step_s0   <= step_count;
      soft_a_s0 <= vit_soft_a;
      soft_b_s0 <= vit_soft_b;
    end
  end

  // Track the newest survivor word and the first bit not yet decoded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_any  <= 1'b0;
      written_step <= {TRN_PLD_STEP_W{1'b0}};
      next_first   <= {TRN_PLD_STEP_W{1'b0}};
    end else if (clear) begin
      written_any  <= 1'b0;
      written_step <= {TRN_PLD_STEP_W{1'b0}};
      next_first   <= {TRN_PLD_STEP_W{1'b0}};
    end else begin
      if (valid_s2) begin
        written_any  <= 1'b1;
        written_step <= step_s2;
      end
      if (best_valid_s5) begin
        next_first <= best_step_s5 - FIRST_STEP + BLOCK;
      end
    end
  end

  // Branch metrics and ACS array
  trn_pld_vit_metric u_metric (
      .clk               (clk),
      .rst_n             (rst_n),
      .metric_clear      (clear),
      .metric_valid_s0   (soft_valid_s0),
      .metric_step_s0    (step_s0),
      .metric_soft_a_s0  (soft_a_s0),
      .metric_soft_b_s0  (soft_b_s0),
      .metric_valid_s2   (valid_s2),
      .metric_step_s2    (step_s2),
      .metric_path_s2    (path_s2),
      .metric_decision_s2(decision_s2)
  );

  // Best state at each block step
  trn_pld_vit_best u_best (
      .clk          (clk),
      .rst_n        (rst_n),
      .best_clear   (clear),
      .best_valid_s2(block_end_s2),
      .best_step_s2 (step_s2),
      .best_path_s2 (path_s2),
      .best_busy    (best_busy),
      .best_valid_s5(best_valid_s5),
      .best_step_s5 (best_step_s5),
      .best_state_s5(best_state_s5)
  );

  // Survivor words, one per step
  trn_rf_128x64 u_survivor (
      .clk  (clk),
      .we   (valid_s2),
      .waddr(step_s2[TRN_PLD_SURV_AW-1:0]),
      .wdata(decision_s2),
      .re   (trace_read_enable),
      .raddr(trace_read_addr),
      .rdata(trace_read_data)
  );

  // Traceback engine
  trn_pld_vit_trace u_trace (
      .clk              (clk),
      .rst_n            (rst_n),
      .trace_clear      (clear),
      .trace_start      (trace_start),
      .trace_step       (trace_step),
      .trace_state      (trace_state),
      .trace_first      (trace_first),
      .trace_last       (trace_last),
      .trace_final      (final_go),
      .trace_busy       (trace_busy),
      .trace_read_enable(trace_read_enable),
      .trace_read_addr  (trace_read_addr),
      .trace_read_data  (trace_read_data),
      .trace_bit_valid  (vit_bit_valid),
      .trace_bit        (vit_bit),
      .trace_bit_last   (vit_bit_last)
  );

endmodule

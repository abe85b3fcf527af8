// Leaky search sum formal wrapper

module trn_pac_leak_formal (
    input logic clk,
    input logic [2:0] leak_shift,
    input logic [55:0] c_s6,
    input logic [17:0] scale_s6,
    input logic [7:0] y_i_s6,
    input logic [7:0] y_q_s6,
    input logic [19:0] mag_s6,
    input logic srch_s6,
    input logic first_s6,
    input logic read_s6
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  localparam int Stages = 3;

  logic [TRN_CIR_W-1:0] cs_i_s8;
  logic [TRN_CIR_W-1:0] cs_q_s8;
  logic [TRN_MF_W-1:0] y_i_s8;
  logic [TRN_MF_W-1:0] y_q_s8;
  logic [TRN_CIR_DATA_W-1:0] new_s9;
  logic sat_s9;

  trn_pac_lane u_lane (
      .clk(clk),
      .leak_shift(leak_shift),
      .c_s6(c_s6),
      .scale_s6(scale_s6),
      .y_i_s6(y_i_s6),
      .y_q_s6(y_q_s6),
      .mag_s6(mag_s6),
      .srch_s6(srch_s6),
      .first_s6(first_s6),
      .read_s6(read_s6),
      .cs_i_s8(cs_i_s8),
      .cs_q_s8(cs_q_s8),
      .y_i_s8(y_i_s8),
      .y_q_s8(y_q_s8),
      .new_s9(new_s9),
      .sat_s9(sat_s9)
  );

  // Count the cycles until the pipeline holds only constrained words
  logic [1:0] fill = 2'd0;
  always_ff @(posedge clk) if (fill != 2'(Stages)) fill <= fill + 1'b1;

  // Keep the leak shift of the attempt, as trn_pac loads it at seq_start
  logic [2:0] leak_held;
  always_ff @(posedge clk) leak_held <= leak_shift;
  always_comb if (fill != 2'd0) assume (leak_shift == leak_held);

  // Read a stored sum within its bound, at unit scale, as search does
  logic [28:0] bound;
  assign bound = (29'd1 << (TRN_MAG_W + int'(leak_shift))) - 1'b1;

  always_comb begin
    if (srch_s6) begin
      assume (scale_s6 == TRN_PAC_SCALE_ONE);
      assume (c_s6[TRN_CIR_DATA_W-1:TRN_CIR_W] == '0);
      assume ({1'b0, c_s6[TRN_CIR_W-1:0]} <= bound);
    end
  end

  // Form the exact update beside the pipeline
  logic [28:0] exact_s6;
  logic [28:0] exact_pipe[Stages];
  logic srch_pipe[Stages];
  logic first_pipe[Stages];
  logic [19:0] mag_pipe[Stages];

  assign exact_s6 = {1'b0, c_s6[TRN_CIR_W-1:0]} - ({1'b0, c_s6[TRN_CIR_W-1:0]} >> leak_shift) +
      29'(mag_s6);

  always_ff @(posedge clk) begin
    exact_pipe[0] <= exact_s6;
    srch_pipe[0]  <= srch_s6;
    first_pipe[0] <= first_s6;
    mag_pipe[0]   <= mag_s6;
    for (int stage = 1; stage < Stages; stage++) begin
      exact_pipe[stage] <= exact_pipe[stage-1];
      srch_pipe[stage]  <= srch_pipe[stage-1];
      first_pipe[stage] <= first_pipe[stage-1];
      mag_pipe[stage]   <= mag_pipe[stage-1];
    end
  end

  // Every updated sum is exact, stays within the bound and sets no saturation
  always_comb begin
    if (fill == 2'(Stages) && srch_pipe[Stages-1]) begin
      if (first_pipe[Stages-1]) begin
        a_first_exact : assert (new_s9 == 56'(mag_pipe[Stages-1]) && !sat_s9);
      end else begin
        a_sum_exact : assert (new_s9 == 56'(exact_pipe[Stages-1]));
        a_sum_bound : assert ({1'b0, new_s9[TRN_CIR_W-1:0]} <= bound);
        a_sum_below_max : assert (new_s9[TRN_CIR_W-1:0] != TRN_PAC_ESUM_MAX);
        a_no_saturation : assert (!sat_s9);
      end
    end
  end

  // Reach the largest sum of the largest leak shift
  always_comb begin
    if (fill == 2'(Stages)) begin
      c_largest :
      cover (srch_pipe[Stages-1] && !first_pipe[Stages-1] && leak_shift == 3'd7 &&
                         new_s9[TRN_CIR_W-1:0] == 28'h7FF_FFFF);
      c_first : cover (srch_pipe[Stages-1] && first_pipe[Stages-1] && new_s9 != '0);
    end
  end

endmodule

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
    input logic read_s6,
    input logic seq_start,
    input logic coh_start,
    input logic [31:0] start_origin,
    input logic [10:0] start_len,
    input logic acq_srch_restart,
    input logic [31:0] acq_srch_origin
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  localparam int Stages = 3;
  localparam int LeadOutputs = 3 * 32;
  localparam logic [31:0] SearchSpan = 32'h4000_0000;
  localparam logic [31:0] ArmSpan = 32'h0010_0000;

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

`ifdef TRN_COVER
  // Keep the free tap update at unit scale, and still once its covers can be reached, so that
  // the cover search of the restarts stays short
  logic [2:0] cover_age = 3'd0;
  always_ff @(posedge clk) if (cover_age != 3'd7) cover_age <= cover_age + 1'b1;
  always_comb begin
    assume (scale_s6 == TRN_PAC_SCALE_ONE && c_s6[TRN_CIR_DATA_W-1:TRN_CIR_W] == '0);
    if (cover_age == 3'd7) assume (c_s6 == '0 && mag_s6 == '0 && !srch_s6 && leak_shift == 3'd7);
  end
`endif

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

  // The search passes of trn_pac with restarts. The lemma above takes any stored sum within
  // its bound, this part shows which passes write a magnitude without reading.

  // Start in reset
  logic init_cycle = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  assign rst_n = !init_cycle;

  // Advance the outputs by three a cycle and search until the coherent start
  logic [TRN_INDEX_W-1:0] in_index;
  logic search;
  logic [TRN_PAC_LEN_W-1:0] pass_len;
  logic [TRN_INDEX_W-1:0] pass_start;
  logic [TRN_INDEX_W-1:0] pass_end;
  logic boundary;
  logic step;

  assign boundary = search && $signed(in_index + 32'd2 - pass_end) >= 0;
  assign step = boundary && !coh_start;

  always_ff @(posedge clk) in_index <= in_index + 32'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search <= 1'b0;
      pass_len <= 11'd1024;
      pass_start <= '0;
      pass_end <= '0;
    end else if (seq_start) begin
      search <= 1'b1;
      pass_len <= start_len;
      pass_start <= start_origin;
      pass_end <= start_origin + 32'(start_len);
    end else if (search) begin
      if (coh_start) search <= 1'b0;
      if (step) begin
        pass_start <= pass_end;
        pass_end   <= pass_end + 32'(pass_len);
      end
    end
  end

`ifdef TRN_COVER
  // Start the cover search from index 0 with the shortest pass
  always_comb begin
    if (init_cycle) assume (in_index == '0);
    if (seq_start) assume (start_len == 11'd128);
  end
`endif

  // Arm with a first output ahead of the stream, in the frame format
  always_comb begin
    if (seq_start) begin
      assume (start_len >= 11'd128 && start_len <= 11'd1024);
      assume (start_origin - (in_index + 32'd3) <= ArmSpan);
    end
  end

  // Follow the search origin O_s as the search section defines it
  logic ref_pending;
  logic [TRN_INDEX_W-1:0] ref_pending_origin;
  logic [TRN_INDEX_W-1:0] ref_origin;
  logic [TRN_INDEX_W-1:0] attempt_origin;
  logic restart_taken;

  assign restart_taken = acq_srch_restart && search && !seq_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pending <= 1'b0;
      ref_pending_origin <= '0;
      ref_origin <= '0;
      attempt_origin <= '0;
    end else if (seq_start) begin
      ref_pending <= 1'b0;
      ref_origin <= start_origin;
      attempt_origin <= start_origin;
    end else if (!search) begin
      ref_pending <= 1'b0;
    end else if (restart_taken) begin
      ref_pending <= 1'b1;
      ref_pending_origin <= acq_srch_origin;
    end else if (ref_pending && $signed(in_index + 32'd2 - ref_pending_origin) >= 0) begin
      ref_pending <= 1'b0;
      ref_origin  <= ref_pending_origin;
    end
  end

  // Send restarts as the acquisition unit does: one at a time, 32 cycles ahead of the origin,
  // on a pass boundary of the attempt, in attempts shorter than 2^30 outputs
  always_comb begin
    if (rst_n && restart_taken) begin
      assume (!ref_pending);
      assume ($signed(acq_srch_origin - (in_index + 32'd3)) >= LeadOutputs);
      assume ($signed(acq_srch_origin - pass_end - (step ? 32'(pass_len) : 32'd0)) >= 0);
    end
    if (rst_n && ref_pending && boundary && (ref_pending_origin - pass_end) < 32'(pass_len)) begin
      assume (ref_pending_origin == pass_end);
    end
    if (rst_n && search) begin
      assume ((in_index - attempt_origin) < SearchSpan ||
              (attempt_origin - in_index) <= ArmSpan + 32'd3);
    end
  end

  logic srch_first;
  logic srch_restart;

  trn_pac_restart u_restart (
      .clk(clk),
      .rst_n(rst_n),
      .seq_start(seq_start),
      .search(search),
      .step(step),
      .acq_srch_restart(acq_srch_restart),
      .acq_srch_origin(acq_srch_origin),
      .pass_end(pass_end),
      .srch_first(srch_first),
      .srch_restart(srch_restart)
  );

  // Pass 0 of every origin, and only that pass, writes the magnitudes without reading. The
  // lanes of a pass take srch_first, and the lanes of the next pass in its boundary cycle
  // take srch_restart.
  always_comb begin
    if (rst_n && search) begin
      a_pass_first : assert (srch_first == (pass_start == ref_origin));
      a_next_first :
      assert (!boundary || srch_restart == (ref_pending && ref_pending_origin == pass_end));
    end
  end

  // Hold the pass and origin state in step, so that induction closes
  always_comb begin
    if (rst_n && search) begin
      a_held_range : assert (pass_len >= 11'd128 && pass_len <= 11'd1024);
      a_held_len : assert (pass_end - pass_start == 32'(pass_len));
      a_held_end : assert ((pass_end - in_index) <= 32'(pass_len) + ArmSpan + 32'd3);
      a_held_origins :
      assert ($signed(
          ref_origin - attempt_origin
      ) >= 0 && $signed(
          pass_start - attempt_origin
      ) >= 0);
      a_held_later :
      assert (srch_first || ((pass_start - ref_origin) >= 32'(pass_len) &&
                             (pass_start - ref_origin) < SearchSpan));
      a_held_pending : assert (u_restart.restart_pending == ref_pending);
      a_held_origin : assert (!ref_pending || u_restart.restart_origin == ref_pending_origin);
      a_held_ahead : assert (!ref_pending || $signed(ref_pending_origin - pass_end) >= 0);
      a_held_marked : assert (!srch_restart || (ref_pending && ref_pending_origin == pass_end));
      a_held_lead :
      assert (!ref_pending || srch_restart == (ref_pending_origin == pass_end) ||
              (ref_pending_origin - in_index) >= 32'd8);
    end
  end

  // Reach the pass that starts at a restart origin
  always_comb begin
    if (rst_n) begin
      c_restart : cover (step && srch_restart);
    end
  end

endmodule

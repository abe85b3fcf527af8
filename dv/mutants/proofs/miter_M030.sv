// Search sum saturation of one lane against its M030 mutant

// depth: 8
// engine: smtbmc yices
module miter_M030 (
    clk,
    leak_shift,
    c_s6,
    scale_s6,
    y_i_s6,
    y_q_s6,
    mag_s6,
    srch_s6,
    first_s6,
    read_s6
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire [2:0] leak_shift;
  input wire [TRN_CIR_DATA_W-1:0] c_s6;
  input wire [TRN_PAC_SCALE_W-1:0] scale_s6;
  input wire [TRN_MF_W-1:0] y_i_s6;
  input wire [TRN_MF_W-1:0] y_q_s6;
  input wire [TRN_MAG_W-1:0] mag_s6;
  input wire srch_s6;
  input wire first_s6;
  input wire read_s6;

  wire [TRN_CIR_W-1:0] gold_cs_i;
  wire [TRN_CIR_W-1:0] gold_cs_q;
  wire [TRN_MF_W-1:0] gold_y_i;
  wire [TRN_MF_W-1:0] gold_y_q;
  wire [TRN_CIR_DATA_W-1:0] gold_new;
  wire gold_sat;
  wire [TRN_CIR_W-1:0] mutant_cs_i;
  wire [TRN_CIR_W-1:0] mutant_cs_q;
  wire [TRN_MF_W-1:0] mutant_y_i;
  wire [TRN_MF_W-1:0] mutant_y_q;
  wire [TRN_CIR_DATA_W-1:0] mutant_new;
  wire mutant_sat;

  trn_pac_lane gold (
      .clk       (clk),
      .leak_shift(leak_shift),
      .c_s6      (c_s6),
      .scale_s6  (scale_s6),
      .y_i_s6    (y_i_s6),
      .y_q_s6    (y_q_s6),
      .mag_s6    (mag_s6),
      .srch_s6   (srch_s6),
      .first_s6  (first_s6),
      .read_s6   (read_s6),
      .cs_i_s8   (gold_cs_i),
      .cs_q_s8   (gold_cs_q),
      .y_i_s8    (gold_y_i),
      .y_q_s8    (gold_y_q),
      .new_s9    (gold_new),
      .sat_s9    (gold_sat)
  );

  trn_pac_lane_mutant mutant (
      .clk       (clk),
      .leak_shift(leak_shift),
      .c_s6      (c_s6),
      .scale_s6  (scale_s6),
      .y_i_s6    (y_i_s6),
      .y_q_s6    (y_q_s6),
      .mag_s6    (mag_s6),
      .srch_s6   (srch_s6),
      .first_s6  (first_s6),
      .read_s6   (read_s6),
      .cs_i_s8   (mutant_cs_i),
      .cs_q_s8   (mutant_cs_q),
      .y_i_s8    (mutant_y_i),
      .y_q_s8    (mutant_y_q),
      .new_s9    (mutant_new),
      .sat_s9    (mutant_sat)
  );

  // A search pass reads a sum of at most 2^27 - 1 at the unit scale
  always @(*) begin
    if (srch_s6 && !first_s6) begin
      assume (scale_s6 == TRN_PAC_SCALE_ONE);
      assume (c_s6[TRN_CIR_W-1] == 1'b0);
    end
  end

  // Track the search flag to the written word
  reg [2:0] filled = 3'd0;
  reg srch_s7;
  reg srch_s8;
  reg srch_s9;
  always @(posedge clk) begin
    if (filled != 3'd4) filled <= filled + 3'd1;
    srch_s7 <= srch_s6;
    srch_s8 <= srch_s7;
    srch_s9 <= srch_s8;
  end

  // Compare every output once the pipeline holds only constrained inputs, and
  // check that a written search sum keeps the bound the next pass assumes
  always @(*) begin
    if (filled == 3'd4) begin
      assert (gold_cs_i == mutant_cs_i);
      assert (gold_cs_q == mutant_cs_q);
      assert (gold_y_i == mutant_y_i);
      assert (gold_y_q == mutant_y_q);
      assert (gold_new == mutant_new);
      assert (gold_sat == mutant_sat);
      if (srch_s9) assert (gold_new[TRN_CIR_W-1] == 1'b0);
    end
  end

endmodule

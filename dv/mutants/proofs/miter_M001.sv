// DC removal rail against its M001 mutant

// depth: 3
// engine: smtbmc bitwuzla
module miter_M001 (
    input wire clk,
    input wire rst_n,
    input wire [17:0] x_s1,
    input wire [2:0] arm_s1,
    input wire dc_en,
    input wire [3:0] dc_shift
);

  wire [32:0] gold_d;
  wire [32:0] mutant_d;

  trn_fe_dc_rail gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_s1    (x_s1),
      .arm_s1  (arm_s1),
      .dc_en   (dc_en),
      .dc_shift(dc_shift),
      .d_s3    (gold_d)
  );

  trn_fe_dc_rail_mutant mutant (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_s1    (x_s1),
      .arm_s1  (arm_s1),
      .dc_en   (dc_en),
      .dc_shift(dc_shift),
      .d_s3    (mutant_d)
  );

  // Count the cycles since the last reset, which may come at any time
  reg init = 1'b1;
  reg [1:0] after = 2'd0;
  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) after <= 2'd0;
    else if (after != 2'd3) after <= after + 2'd1;
  end
  always @(*) if (init) assume (!rst_n);

  // The outputs may differ only in the first cycle after a reset. The rest of
  // the state is equal at all times, which makes the check inductive.
  always @(*) begin
    if (!init) begin
      assert (gold.shift_sel == mutant.shift_sel);
      assert (gold.dc_on == mutant.dc_on);
      assert (gold.dc_est == mutant.dc_est);
      assert (gold.x_s2 == mutant.x_s2);
      if (rst_n && (after >= 2'd1)) assert (gold.est_s2 == mutant.est_s2);
      if (after >= 2'd2) assert (gold_d == mutant_d);
    end
  end

endmodule

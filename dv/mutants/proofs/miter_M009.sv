// Multiplier against its M009 mutant

// depth: 24
// engine: smtbmc yices
module miter_M009 (
    input wire clk,
    input wire rst_n,
    input wire mul_clear,
    input wire mul_start,
    input wire [7:0] mul_a,
    input wire [39:0] mul_b
);

  wire gold_done;
  wire mutant_done;
  wire [47:0] gold_prod;
  wire [47:0] mutant_prod;

  trn_fpt_mul gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .mul_clear(mul_clear),
      .mul_start(mul_start),
      .mul_a    (mul_a),
      .mul_b    (mul_b),
      .mul_done (gold_done),
      .mul_prod (gold_prod)
  );

  trn_fpt_mul_mutant mutant (
      .clk      (clk),
      .rst_n    (rst_n),
      .mul_clear(mul_clear),
      .mul_start(mul_start),
      .mul_a    (mul_a),
      .mul_b    (mul_b),
      .mul_done (mutant_done),
      .mul_prod (mutant_prod)
  );

  // Start both from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n);

  // Compare every output after the first cycle
  always @(*) begin
    if (!init) begin
      assert (gold_done == mutant_done);
      assert (gold_prod == mutant_prod);
    end
  end

endmodule

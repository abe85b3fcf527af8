// Metric divider against its M029 mutant

// depth: 3
// engine: smtbmc yices
module miter_M029 (
    clk,
    rst_n,
    flush,
    start,
    num,
    den,
    negative
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [TRN_PAC_X_W-1:0] num;
  input wire [TRN_PAC_E_W-1:0] den;
  input wire negative;

  wire gold_done;
  wire mutant_done;
  wire [TRN_PAC_R_W-1:0] gold_ratio;
  wire [TRN_PAC_R_W-1:0] mutant_ratio;

  trn_pac_div gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (start),
      .num     (num),
      .den     (den),
      .negative(negative),
      .done    (gold_done),
      .ratio   (gold_ratio)
  );

  trn_pac_div_mutant mutant (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (start),
      .num     (num),
      .den     (den),
      .negative(negative),
      .done    (mutant_done),
      .ratio   (mutant_ratio)
  );

  // Start both from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n);

  // Quotient bits already shifted in since the start
  localparam integer STEPS = TRN_PAC_R_W - 1;
  wire [STEPS-1:0] written = ({STEPS{1'b1}} >> gold.count);

  // Compare every output after the first cycle, with the state that makes
  // the check inductive: all else equal, and the quotients equal in every bit
  // written since the start
  always @(*) begin
    if (!init) begin
      assert (gold_done == mutant_done);
      assert (gold_ratio == mutant_ratio);
      assert (gold.busy == mutant.busy);
      assert (gold.count == mutant.count);
      assert (gold.remainder == mutant.remainder);
      assert (gold.divisor == mutant.divisor);
      assert (gold.over == mutant.over);
      assert (gold.zero == mutant.zero);
      assert (gold.sign == mutant.sign);
      if (gold.busy) begin
        assert (gold.count <= STEPS);
        assert (((gold.quotient ^ mutant.quotient) & written) == {STEPS{1'b0}});
      end
    end
  end

endmodule

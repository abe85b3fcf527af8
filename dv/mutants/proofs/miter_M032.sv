// AES core against its M032 mutant

// depth: 3
// engine: abc pdr
module miter_M032 (
    input wire clk,
    input wire rst_n,
    input wire aes_clear,
    input wire aes_start,
    input wire [127:0] aes_key,
    input wire [127:0] aes_text
);

  wire gold_busy;
  wire gold_done;
  wire [127:0] gold_result;
  wire mutant_busy;
  wire mutant_done;
  wire [127:0] mutant_result;

  trn_sts_aes gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .aes_clear (aes_clear),
      .aes_start (aes_start),
      .aes_key   (aes_key),
      .aes_text  (aes_text),
      .aes_busy  (gold_busy),
      .aes_done  (gold_done),
      .aes_result(gold_result)
  );

  trn_sts_aes_mutant mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .aes_clear (aes_clear),
      .aes_start (aes_start),
      .aes_key   (aes_key),
      .aes_text  (aes_text),
      .aes_busy  (mutant_busy),
      .aes_done  (mutant_done),
      .aes_result(mutant_result)
  );

  // Start from a reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n);

  // The round counter is read only while the core is busy, and every start loads it, so the
  // reset value never reaches an output. The rest of the state is equal at all times.
  always @(*) begin
    if (!init) begin
      assert (gold.state == mutant.state);
      assert (gold.round_key == mutant.round_key);
      assert (gold.rcon == mutant.rcon);
      assert (gold_busy == mutant_busy);
      assert (gold_done == mutant_done);
      if (gold_busy) assert (gold.round == mutant.round);
      assert (gold_result == mutant_result);
    end
  end

endmodule

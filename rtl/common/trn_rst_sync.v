// Reset synchronizer

module trn_rst_sync (
    clk,
    rst_n,
    rst_n_sync
);

  input wire clk;
  input wire rst_n;
  output wire rst_n_sync;

  reg sync_s1;
  reg sync_s2;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_s1 <= 1'b0;
      sync_s2 <= 1'b0;
    end else begin
      sync_s1 <= 1'b1;
      sync_s2 <= sync_s1;
    end
  end

  assign rst_n_sync = sync_s2;

endmodule

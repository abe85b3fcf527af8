// Sequence unit cover points

module trn_sts_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic sts_done
);

  // The runner names the counter offset of each attempt's frame in a plusarg,
  // because the receiver cannot tell a frame sent under another counter
  int attempt = 0;
  int counter_offset = 0;
  always @(posedge clk) begin
    if (rst_n && seq_start) begin
      if (!$value$plusargs($sformatf("counter_offset_%0d=%%d", attempt), counter_offset)) counter_offset = 0;
      attempt <= attempt + 1;
    end
  end

  c_sts_counter_plus_one :
  cover property (@(posedge clk) disable iff (!rst_n) sts_done && counter_offset == 1);
  c_sts_counter_minus_one :
  cover property (@(posedge clk) disable iff (!rst_n) sts_done && counter_offset == -1);

endmodule

bind trn_sts trn_sts_cover u_trn_sts_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .sts_done(sts_done)
);

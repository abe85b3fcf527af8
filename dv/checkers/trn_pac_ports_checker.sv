// CIR read port checker

module trn_pac_ports_checker (
    input logic clk,
    input logic rst_n,
    input logic read_set,
    input logic [7:0] bank_busy,
    input logic [7:0] port_rd,
    input logic [7:0] port_addr,
    input logic fpt_take,
    input logic pld_take,
    input logic win_take,
    input logic [2:0] win_bank,
    input logic [2:0] win_bank_out,
    input logic pac_rd_valid,
    input logic pac_pld_rd_valid,
    input logic pac_win_valid
);

  localparam int Latency = 3;

  int unsigned since_reset;
  logic settled;

  // Count the cycles since reset, because the read pipes restart there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < Latency) begin
      since_reset <= since_reset + 1;
    end
  end

  assign settled = (since_reset >= Latency);

  // One reader per cycle, on banks the pipeline leaves free, in the set the ports own
  a_ports_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fpt_take, pld_take, win_take}));
  a_ports_banks_free :
  assert property (@(posedge clk) disable iff (!rst_n) (port_rd & bank_busy) == 8'd0);
  a_ports_set :
  assert property (@(posedge clk) disable iff (!rst_n) port_rd != 8'd0 |-> port_addr[7] == read_set);

  // Each read returns alone, exactly three cycles after it was taken
  a_ports_fpt_valid :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pac_rd_valid == $past(
      fpt_take, Latency
  ));
  a_ports_pld_valid :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pac_pld_rd_valid == $past(
      pld_take, Latency
  ));
  a_ports_win_valid :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pac_win_valid == $past(
      win_take, Latency
  ));
  a_ports_win_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && pac_win_valid |-> win_bank_out == $past(
      win_bank, Latency
  ));
  a_ports_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pac_rd_valid, pac_pld_rd_valid, pac_win_valid}
  ));

endmodule

bind trn_pac_ports trn_pac_ports_checker u_trn_pac_ports_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_set(read_set),
    .bank_busy(bank_busy),
    .port_rd(port_rd),
    .port_addr(port_addr),
    .fpt_take(fpt_take),
    .pld_take(pld_take),
    .win_take(win_take),
    .win_bank(win_bank),
    .win_bank_out(win_bank_out),
    .pac_rd_valid(pac_rd_valid),
    .pac_pld_rd_valid(pac_pld_rd_valid),
    .pac_win_valid(pac_win_valid)
);

// SEC-DED decoder checker

module trn_secded_checker (
    input logic clk,
    input logic rst_n,
    input logic code_valid,
    input logic [62:0] code,
    input logic data_valid,
    input logic [55:0] data,
    input logic single_error,
    input logic double_error
);

  `include "trn_common.vh"

  logic [62:0] stored;
  logic [62:0] recoded;
  int distance;

  // Keep the stored word until its result comes
  always_ff @(posedge clk) begin
    if (code_valid) begin
      stored <= code;
    end
  end

  // Encode the decoded data from the check-bit table
  function automatic logic [62:0] encode(input logic [55:0] value);
    logic [5:0] check;
    check[0] = ^(value & TRN_SECDED_MASK0);
    check[1] = ^(value & TRN_SECDED_MASK1);
    check[2] = ^(value & TRN_SECDED_MASK2);
    check[3] = ^(value & TRN_SECDED_MASK3);
    check[4] = ^(value & TRN_SECDED_MASK4);
    check[5] = ^(value & TRN_SECDED_MASK5);
    return {^{value, check}, check, value};
  endfunction

  assign recoded  = encode(data);
  assign distance = $countones(recoded ^ stored);

  // Flags come alone and only with data
  a_secded_flags_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(single_error && double_error));
  a_secded_flags_valid :
  assert property (@(posedge clk) disable iff (!rst_n) single_error || double_error |-> data_valid);

  // A clean word passes as stored, a corrected word lies one bit from its code word
  a_secded_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !single_error && !double_error |-> distance == 0);
  a_secded_single :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && single_error |-> distance == 1);

endmodule

bind trn_secded_dec trn_secded_checker u_trn_secded_checker (
    .clk(clk),
    .rst_n(rst_n),
    .code_valid(code_valid),
    .code(code[62:0]),
    .data_valid(data_valid),
    .data(data),
    .single_error(single_error),
    .double_error(double_error)
);

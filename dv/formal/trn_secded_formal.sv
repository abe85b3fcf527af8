// SEC-DED formal wrapper

module trn_secded_formal (
    input logic clk,
    input logic rst_n,
    input logic code_valid,
    input logic [55:0] data_in,
    input logic [1:0] errors,
    input logic [5:0] first_bit,
    input logic [5:0] second_bit
);

  `include "trn_common.vh"

  localparam int CodeBits = 63;

  logic [TRN_SECDED_WORD_W-1:0] code;
  logic [TRN_SECDED_WORD_W-1:0] flip_mask;
  logic [TRN_SECDED_WORD_W-1:0] stored;
  logic data_valid;
  logic [TRN_SECDED_DATA_W-1:0] data_out;
  logic single_error;
  logic double_error;

  trn_secded_enc u_enc (
      .data(data_in),
      .code(code)
  );

  trn_secded_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .code_valid(code_valid),
      .code(stored),
      .data_valid(data_valid),
      .data(data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Flip none, one or two distinct bits of the 63 code bits
  always_comb begin
    assume (errors != 2'd3);
    assume (int'(first_bit) < CodeBits);
    assume (int'(second_bit) < CodeBits);
    assume (errors != 2'd2 || first_bit != second_bit);
  end

  always_comb begin
    flip_mask = '0;
    if (errors >= 2'd1) flip_mask[first_bit] = 1'b1;
    if (errors == 2'd2) flip_mask[second_bit] = 1'b1;
  end

  assign stored = code ^ flip_mask;

  // Remember what was presented
  logic [55:0] expect_data;
  logic [1:0] expect_errors;
  logic [5:0] expect_bit;
  logic expect_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= code_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (code_valid) begin
      expect_data   <= data_in;
      expect_errors <= errors;
      expect_bit    <= first_bit;
    end
  end

  // Check the decoded word against the word encoded
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_valid : assert (data_valid == expect_valid);
      a_clean_data : assert (!(data_valid && expect_errors == 2'd0) || data_out == expect_data);
      a_clean_flags :
      assert (!(data_valid && expect_errors == 2'd0) || (!single_error && !double_error));
      a_single_data : assert (!(data_valid && expect_errors == 2'd1) || data_out == expect_data);
      a_single_flags :
      assert (!(data_valid && expect_errors == 2'd1) || (single_error && !double_error));
      a_double_flags :
      assert (!(data_valid && expect_errors == 2'd2) || (double_error && !single_error));
      a_flags_valid : assert (data_valid || (!single_error && !double_error));
    end
  end

  // Reach each kind of word, with an error on a data bit and on the parity bit
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_clean : cover (data_valid && expect_errors == 2'd0);
      c_single_data : cover (single_error && int'(expect_bit) < TRN_SECDED_DATA_W);
      c_single_parity : cover (single_error && int'(expect_bit) == CodeBits - 1);
      c_double : cover (double_error);
    end
  end

endmodule

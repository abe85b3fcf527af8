// Saturating restoring divider

module trn_fpt_div (
    clk,
    rst_n,
    div_clear,
    div_start,
    div_num,
    div_den,
    div_done,
    div_quo
);

  `include "trn_fpt_defs.vh"

  localparam integer NUM_W = TRN_FPT_NUM_W;
  localparam integer DEN_W = TRN_FPT_DEN_W;
  localparam integer QUO_W = TRN_FPT_QUO_W;
  localparam integer SHIFT_W = DEN_W + QUO_W;
  localparam integer COUNT_W = $clog2(QUO_W + 1);

  input wire clk;
  input wire rst_n;
  input wire div_clear;
  input wire div_start;
  input wire [NUM_W-1:0] div_num;
  input wire [DEN_W-1:0] div_den;
  output reg div_done;
  output reg [QUO_W-1:0] div_quo;

  reg busy_r;
  reg check_r;
  reg [COUNT_W-1:0] count_r;
  reg [NUM_W-1:0] rest_r;
  reg [SHIFT_W-1:0] shift_r;

  wire [SHIFT_W:0] diff;
  wire fits;

  // Trial subtraction of the shifted divisor
  assign diff = {1'b0, {(SHIFT_W - NUM_W) {1'b0}}, rest_r} - {1'b0, shift_r};
  assign fits = !diff[SHIFT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_r   <= 1'b0;
      check_r  <= 1'b0;
      count_r  <= {COUNT_W{1'b0}};
      rest_r   <= {NUM_W{1'b0}};
      shift_r  <= {SHIFT_W{1'b0}};
      div_done <= 1'b0;
      div_quo  <= {QUO_W{1'b0}};
    end else if (div_clear) begin
      busy_r   <= 1'b0;
      div_done <= 1'b0;
    end else if (div_start) begin
      busy_r   <= 1'b1;
      check_r  <= 1'b1;
      count_r  <= QUO_W[COUNT_W-1:0];
      rest_r   <= div_num;
      shift_r  <= {div_den, {QUO_W{1'b0}}};
      div_done <= 1'b0;
      div_quo  <= {QUO_W{1'b0}};
    end else if (busy_r) begin
      shift_r <= shift_r >> 1;

      // Saturate when the quotient needs more than QUO_W bits
      if (check_r) begin
        check_r <= 1'b0;
        if (fits) begin
          busy_r   <= 1'b0;
          div_done <= 1'b1;
          div_quo  <= {QUO_W{1'b1}};
        end
      end else begin
        if (fits) begin
          rest_r <= diff[NUM_W-1:0];
        end
        div_quo <= {div_quo[QUO_W-2:0], fits};
        count_r <= count_r - 1'b1;
        if (count_r == 1) begin
          busy_r   <= 1'b0;
          div_done <= 1'b1;
        end
      end
    end else begin
      div_done <= 1'b0;
    end
  end

endmodule

// SFD correlator

module trn_pac_sfd (
    clk,
    rst_n,
    clear,
    sfd16,
    pattern,
    corr_thr,
    mismatch_max,
    timeout,
    push,
    push_ratio,
    push_dec,
    push_erased,
    push_pass,
    declare,
    reject,
    expire,
    busy
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire sfd16;
  input wire [2*TRN_SFD_MAX-1:0] pattern;
  input wire [7:0] corr_thr;
  input wire [3:0] mismatch_max;
  input wire [11:0] timeout;
  input wire push;
  input wire [TRN_PAC_R_W-1:0] push_ratio;
  input wire [1:0] push_dec;
  input wire push_erased;
  input wire [TRN_PAC_PASS_W-1:0] push_pass;
  output reg declare;
  output reg reject;
  output reg expire;
  output wire busy;

  localparam integer C_W = TRN_PAC_R_W + 5;

  reg signed [TRN_PAC_R_W-1:0] hist_ratio[0:TRN_SFD_MAX-1];
  reg [1:0] hist_dec[0:TRN_SFD_MAX-1];
  reg [TRN_SFD_MAX-1:0] hist_erased;
  reg [TRN_PAC_PASS_W-1:0] pass_s1;
  reg eval_s1;
  reg signed [C_W-1:0] corr_s2;
  reg [4:0] mismatch_s2;
  reg [TRN_PAC_PASS_W-1:0] pass_s2;
  reg eval_s2;
  reg eval_s3;
  reg [12:0] corr_need;

  reg signed [C_W-1:0] corr_sum;
  reg [4:0] mismatch_sum;
  reg [4:0] nonzero;
  reg [1:0] symbol;
  reg [4:0] length;
  integer slot_0;
  integer slot_1;

  // Keep the latest results, newest in slot 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_0 = 0; slot_0 < TRN_SFD_MAX; slot_0 = slot_0 + 1) begin
        hist_ratio[slot_0] <= {TRN_PAC_R_W{1'b0}};
        hist_dec[slot_0]   <= 2'b00;
      end
      hist_erased <= {TRN_SFD_MAX{1'b0}};
      eval_s1 <= 1'b0;
      pass_s1 <= {TRN_PAC_PASS_W{1'b0}};
    end else begin
      eval_s1 <= push & ~clear;
      if (push) begin
        hist_ratio[0] <= push_ratio;
        hist_dec[0] <= push_dec;
        hist_erased[0] <= push_erased;
        for (slot_0 = 1; slot_0 < TRN_SFD_MAX; slot_0 = slot_0 + 1) begin
          hist_ratio[slot_0] <= hist_ratio[slot_0-1];
          hist_dec[slot_0] <= hist_dec[slot_0-1];
          hist_erased[slot_0] <= hist_erased[slot_0-1];
        end
        pass_s1 <= push_pass;
      end
    end
  end

  // Correlate with the pattern, slot m holds pattern value N_sfd - 1 - m
  always @(*) begin
    length = sfd16 ? 5'd16 : 5'd8;
    corr_sum = {C_W{1'b0}};
    mismatch_sum = 5'd0;
    nonzero = 5'd0;
    symbol = 2'b00;
    for (slot_1 = 0; slot_1 < TRN_SFD_MAX; slot_1 = slot_1 + 1) begin
      if (slot_1 < length) begin
        symbol = pattern[2*({27'd0, length}-1-slot_1)+:2];
        if (symbol == TRN_TERN_PLUS) begin
          nonzero = nonzero + 5'd1;
          if (!hist_erased[slot_1]) begin
            corr_sum = corr_sum + {{(C_W - TRN_PAC_R_W) {hist_ratio[slot_1][TRN_PAC_R_W-1]}}, hist_ratio[slot_1]};
          end
        end else if (symbol == TRN_TERN_MINUS) begin
          nonzero = nonzero + 5'd1;
          if (!hist_erased[slot_1]) begin
            corr_sum = corr_sum - {{(C_W - TRN_PAC_R_W) {hist_ratio[slot_1][TRN_PAC_R_W-1]}}, hist_ratio[slot_1]};
          end
        end
        if (!hist_erased[slot_1] && (hist_dec[slot_1] != tern_value(symbol))) begin
          mismatch_sum = mismatch_sum + 5'd1;
        end
      end
    end
  end

  // Decision value of a pattern code
  function automatic [1:0] tern_value;
    input [1:0] code;
    begin
      if ((code == TRN_TERN_PLUS) || (code == TRN_TERN_MINUS)) begin
        tern_value = code;
      end else begin
        tern_value = 2'b00;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_s2 <= {C_W{1'b0}};
      mismatch_s2 <= 5'd0;
      pass_s2 <= {TRN_PAC_PASS_W{1'b0}};
      eval_s2 <= 1'b0;
      corr_need <= 13'd0;
    end else begin
      corr_s2 <= corr_sum;
      mismatch_s2 <= mismatch_sum;
      pass_s2 <= pass_s1;
      eval_s2 <= eval_s1 & ~clear;
      corr_need <= corr_thr * nonzero;
    end
  end

  // Declare, reject or time out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declare <= 1'b0;
      reject  <= 1'b0;
      expire  <= 1'b0;
      eval_s3 <= 1'b0;
    end else begin
      declare <= 1'b0;
      reject  <= 1'b0;
      expire  <= 1'b0;
      eval_s3 <= eval_s2 & ~clear;
      if (eval_s2 && !clear) begin
        if ((pass_s2 >= {11'd0, length} - 16'd1) && (corr_s2 >= $signed({2'b00, corr_need}))) begin
          if (mismatch_s2 <= {1'b0, mismatch_max}) begin
            declare <= 1'b1;
          end else begin
            reject <= 1'b1;
            expire <= (pass_s2 == {4'd0, timeout});
          end
        end else begin
          expire <= (pass_s2 == {4'd0, timeout});
        end
      end
    end
  end

  // A pushed result is still being evaluated
  assign busy = eval_s1 | eval_s2 | eval_s3;

endmodule

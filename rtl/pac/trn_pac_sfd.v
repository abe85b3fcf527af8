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
    push_slow,
    push_strong,
    declare,
    reject,
    expire,
    negative,
    slow,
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
  input wire push_slow;
  input wire push_strong;
  output reg declare;
  output reg reject;
  output reg expire;
  output reg negative;
  output reg slow;
  output wire busy;

  localparam integer C_W = TRN_PAC_R_W + 5;

  reg signed [TRN_PAC_R_W-1:0] hist_ratio[0:TRN_SFD_MAX-1];
  reg [1:0] hist_dec[0:TRN_SFD_MAX-1];
  reg [TRN_SFD_MAX-1:0] hist_erased;
  reg [TRN_PAC_PASS_W-1:0] pass_s1;
  reg eval_s1;
  reg slow_s1;
  reg strong_s1;
  reg signed [C_W-1:0] corr_s2;
  reg [4:0] mismatch_s2;
  reg [TRN_PAC_PASS_W-1:0] pass_s2;
  reg eval_s2;
  reg slow_s2;
  reg negative_s2;
  reg eval_s3;
  reg [12:0] corr_need;

  // History slot of the earliest pattern value that is not +1, 0 when there is none
  reg [3:0] negative_slot;
  wire found_s2;
  wire candidate_s2;
  wire timeout_s2;

  reg signed [C_W-1:0] corr_sum;
  reg [4:0] mismatch_sum;
  reg [4:0] nonzero;
  reg [4:0] length;
  reg [TRN_SFD_MAX-1:0] slot_plus;
  reg [TRN_SFD_MAX-1:0] slot_minus;
  reg [TRN_SFD_MAX-1:0] slot_zero;
  reg [TRN_SFD_MAX-1:0] miss;
  reg signed [C_W-1:0] term[0:TRN_SFD_MAX-1];
  reg signed [C_W-1:0] pair_sum[0:7];
  reg signed [C_W-1:0] quad_sum[0:3];
  integer slot_0;
  integer slot_1;
  integer slot_2;
  integer slot_3;

  // Keep the latest results, newest in slot 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_0 = 0; slot_0 < TRN_SFD_MAX; slot_0 = slot_0 + 1) begin
        hist_ratio[slot_0] <= {TRN_PAC_R_W{1'b0}};
        hist_dec[slot_0]   <= 2'b00;
      end
      hist_erased <= {TRN_SFD_MAX{1'b0}};
      eval_s1 <= 1'b0;
      slow_s1 <= 1'b0;
      strong_s1 <= 1'b0;
      pass_s1 <= {TRN_PAC_PASS_W{1'b0}};
    end else begin
      eval_s1 <= push & ~clear;
      if (push) begin
        slow_s1 <= push_slow;
        strong_s1 <= push_strong;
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

  // Register the pattern value of every slot, slot m holds pattern value N_sfd - 1 - m
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_plus  <= {TRN_SFD_MAX{1'b0}};
      slot_minus <= {TRN_SFD_MAX{1'b0}};
      slot_zero  <= {TRN_SFD_MAX{1'b0}};
      nonzero    <= 5'd0;
      negative_slot <= 4'd0;
    end else begin
      nonzero <= 5'd0;
      for (slot_1 = 0; slot_1 < TRN_SFD_MAX; slot_1 = slot_1 + 1) begin
        slot_plus[slot_1] <= (slot_1 < length) && (slot_code(
            pattern, length, slot_1
        ) == TRN_TERN_PLUS);
        slot_minus[slot_1] <= (slot_1 < length) && (slot_code(
            pattern, length, slot_1
        ) == TRN_TERN_MINUS);
        slot_zero[slot_1] <= (slot_1 < length) && (tern_value(
            slot_code(pattern, length, slot_1)
        ) == 2'b00);
      end
      nonzero <= nonzero_count(pattern, length);
      negative_slot <= last_not_plus(pattern, length);
    end
  end

  // Pattern code of a slot
  function automatic [1:0] slot_code;
    input [2*TRN_SFD_MAX-1:0] codes;
    input [4:0] count;
    input integer slot;
    begin
      slot_code = 2'b00;
      if (slot < count) begin
        slot_code = codes[2*({27'd0, count}-1-slot)+:2];
      end
    end
  endfunction

  // Find the highest slot that does not hold a +1
  function automatic [3:0] last_not_plus;
    input [2*TRN_SFD_MAX-1:0] codes;
    input [4:0] count;
    integer slot;
    begin
      last_not_plus = 4'd0;
      for (slot = 0; slot < TRN_SFD_MAX; slot = slot + 1) begin
        if ((slot < count) && (slot_code(codes, count, slot) != TRN_TERN_PLUS)) begin
          last_not_plus = slot[3:0];
        end
      end
    end
  endfunction

  // Count the nonzero pattern values
  function automatic [4:0] nonzero_count;
    input [2*TRN_SFD_MAX-1:0] codes;
    input [4:0] count;
    integer slot;
    begin
      nonzero_count = 5'd0;
      for (slot = 0; slot < TRN_SFD_MAX; slot = slot + 1) begin
        if ((slot < count) && (tern_value(codes[2*slot+:2]) != 2'b00)) begin
          nonzero_count = nonzero_count + 5'd1;
        end
      end
    end
  endfunction

  // Sign each slot's result by its pattern value
  always @(*) begin
    length = sfd16 ? 5'd16 : 5'd8;
    for (slot_2 = 0; slot_2 < TRN_SFD_MAX; slot_2 = slot_2 + 1) begin
      term[slot_2] = {C_W{1'b0}};
      if (!hist_erased[slot_2] && slot_plus[slot_2]) begin
        term[slot_2] = {
          {(C_W - TRN_PAC_R_W) {hist_ratio[slot_2][TRN_PAC_R_W-1]}}, hist_ratio[slot_2]
        };
      end else if (!hist_erased[slot_2] && slot_minus[slot_2]) begin
        term[slot_2] = -{{(C_W - TRN_PAC_R_W) {hist_ratio[slot_2][TRN_PAC_R_W-1]}}, hist_ratio[slot_2]};
      end
      miss[slot_2] = !hist_erased[slot_2] &&
          ((slot_plus[slot_2] && (hist_dec[slot_2] != TRN_TERN_PLUS)) ||
           (slot_minus[slot_2] && (hist_dec[slot_2] != TRN_TERN_MINUS)) ||
           (slot_zero[slot_2] && (hist_dec[slot_2] != 2'b00)));
    end
  end

  // Add the signed results as a balanced tree
  always @(*) begin
    for (slot_3 = 0; slot_3 < 8; slot_3 = slot_3 + 1) begin
      pair_sum[slot_3] = term[2*slot_3] + term[2*slot_3+1];
    end
    for (slot_3 = 0; slot_3 < 4; slot_3 = slot_3 + 1) begin
      quad_sum[slot_3] = pair_sum[2*slot_3] + pair_sum[2*slot_3+1];
    end
    corr_sum = (quad_sum[0] + quad_sum[1]) + (quad_sum[2] + quad_sum[3]);
    mismatch_sum = 5'd0;
    for (slot_3 = 0; slot_3 < TRN_SFD_MAX; slot_3 = slot_3 + 1) begin
      mismatch_sum = mismatch_sum + {4'd0, miss[slot_3]};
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
      slow_s2 <= 1'b0;
      negative_s2 <= 1'b0;
      corr_need <= 13'd0;
    end else begin
      corr_s2 <= corr_sum;
      mismatch_s2 <= mismatch_sum;
      pass_s2 <= pass_s1;
      eval_s2 <= eval_s1 & ~clear;
      slow_s2 <= slow_s1;

      // Check the pass that lies A passes back for the negative rule, strong detections only
      negative_s2 <= strong_s1 && (pass_s1 >= {12'd0, negative_slot}) &&
          (hist_dec[negative_slot] == TRN_TERN_MINUS) && !hist_erased[negative_slot];
      corr_need <= corr_thr * nonzero;
    end
  end

  // Candidate, declaration and timeout of the evaluated pass
  assign candidate_s2 = (pass_s2 >= {11'd0, length} - 16'd1) && (corr_s2 >= $signed(
      {2'b00, corr_need}
  ));
  assign found_s2 = candidate_s2 && (mismatch_s2 <= {1'b0, mismatch_max});
  assign timeout_s2 = (pass_s2 == {4'd0, timeout});

  // Declare, reject or time out, and end the attempt by the preamble check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declare <= 1'b0;
      reject <= 1'b0;
      expire <= 1'b0;
      negative <= 1'b0;
      slow <= 1'b0;
      eval_s3 <= 1'b0;
    end else begin
      declare  <= 1'b0;
      reject   <= 1'b0;
      expire   <= 1'b0;
      negative <= 1'b0;
      slow     <= 1'b0;
      eval_s3  <= eval_s2 & ~clear;
      if (eval_s2 && !clear) begin
        if (found_s2) begin
          declare <= 1'b1;
        end else begin
          reject   <= candidate_s2;
          expire   <= timeout_s2 | negative_s2 | slow_s2;
          negative <= negative_s2;
          slow     <= slow_s2;
        end
      end
    end
  end

  // A pushed result is still being evaluated
  assign busy = eval_s1 | eval_s2 | eval_s3;

endmodule

// Front-end DC removal, one rail

module trn_fe_dc_rail (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [17:0] x_s1,
    input  wire [ 2:0] arm_s1,
    input  wire        dc_en,
    input  wire [ 3:0] dc_shift,
    output reg  [32:0] d_s3
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer W = TRN_FE_CS_W;
  localparam integer E = TRN_FE_DC_W;

  // Add three vectors in carry-save form, cin into the carry LSB
  function automatic [2*W-1:0] csa;
    input [W-1:0] a;
    input [W-1:0] b;
    input [W-1:0] c;
    input cin;
    reg [W-1:0] sum;
    reg [W-2:0] carry;
    begin
      sum   = a ^ b ^ c;
      carry = (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]);
      csa   = {carry, cin, sum};
    end
  endfunction

  // Find the carry out of the low 4 + sel bits of a carry-save pair
  function automatic low_carry;
    input [10:0] a;
    input [10:0] b;
    input [2:0] sel;
    reg [11:0] low;
    reg [10:0] mask;
    begin
      mask = 11'h7ff >> (3'd7 - sel);
      low = {1'b0, a[10:0] & mask} + {1'b0, b[10:0] & mask};
      low_carry = low[4'd4+{1'b0, sel}];
    end
  endfunction

  // Run one recursion step on a carry-save pair
  function automatic [2*W-1:0] dc_step;
    input [W-1:0] sum;
    input [W-1:0] carry;
    input [W-1:0] sample;
    input [2:0] sel;
    reg [2*W-1:0] first;
    reg [2*W-1:0] second;
    begin
      first = csa(sum, carry, ~(sum >> (4 + sel)), 1'b1);
      second = csa(first[W-1:0], first[2*W-1:W], ~(carry >> (4 + sel)), 1'b0);
      dc_step =
          csa(second[W-1:0], second[2*W-1:W], sample, ~low_carry(sum[10:0], carry[10:0], sel));
    end
  endfunction

  // Clamp the shift to 4..11 and hold it in a register, because the loop
  // has no time left for the configuration port
  reg [2:0] shift_sel;
  reg dc_on;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_sel <= 3'd0;
      dc_on <= 1'b0;
    end else begin
      dc_on <= dc_en;
      if (dc_shift < TRN_FE_DC_SHIFT_MIN[3:0]) shift_sel <= 3'd0;
      else if (dc_shift > TRN_FE_DC_SHIFT_MAX[3:0]) shift_sel <= 3'd7;
      else shift_sel <= dc_shift[2:0] - 3'd4;
    end
  end

  // Scale the inputs by 2^(12 - k)
  reg [3*W-1:0] scaled;
  integer lane;
  always @* begin
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      scaled[lane*W+:W] = {{(W - TRN_ADC_W) {x_s1[lane*TRN_ADC_W+TRN_ADC_W-1]}},
                           x_s1[lane*TRN_ADC_W+:TRN_ADC_W]} << (4'd8 - {1'b0, shift_sel});
    end
  end

  reg [E-1:0] dc_est;

  // Take the lane 0 estimate, exact
  wire [E-1:0] est0 = (dc_on && !arm_s1[0]) ? dc_est : {E{1'b0}};
  wire signed [W-1:0] wide0 = {{(W - E) {est0[E-1]}}, est0};
  wire [W-1:0] floor0 = wide0 >>> (4 + shift_sel);

  // Chain steps 1 to 3, each floor taken from the carry-save halves
  wire [2*W-1:0] step1 = csa(wide0, ~floor0, scaled[0+:W], 1'b1);
  wire keep1 = dc_on && !arm_s1[1];
  wire [W-1:0] sum1 = keep1 ? step1[W-1:0] : {W{1'b0}};
  wire [W-1:0] car1 = keep1 ? step1[2*W-1:W] : {W{1'b0}};

  wire [2*W-1:0] step2 = dc_step(sum1, car1, scaled[W+:W], shift_sel);
  wire keep2 = dc_on && !arm_s1[2];
  wire [W-1:0] sum2 = keep2 ? step2[W-1:0] : {W{1'b0}};
  wire [W-1:0] car2 = keep2 ? step2[2*W-1:W] : {W{1'b0}};

  // Keep only the low bits of the last step, the only exact ones
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*W-1:0] step3 = dc_step(sum2, car2, scaled[2*W+:W], shift_sel);
  /* verilator lint_on UNUSEDSIGNAL */

  // Resolve the low bits, which are exact
  wire [E-1:0] est1 = sum1[E-1:0] + car1[E-1:0];
  wire [E-1:0] est2 = sum2[E-1:0] + car2[E-1:0];
  wire [E-1:0] est3 = step3[E-1:0] + step3[W+E-1:W];

  reg [3*E-1:0] est_s2;
  reg [17:0] x_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_est <= {E{1'b0}};
      est_s2 <= {3 * E{1'b0}};
      x_s2   <= 18'd0;
    end else begin
      dc_est <= dc_on ? est3 : {E{1'b0}};
      est_s2 <= {est2, est1, est0};
      x_s2   <= x_s1;
    end
  end

  // Form d = (x << 4) - (dc >>> 8)
  reg [32:0] d_next;
  reg [TRN_FE_D_W-1:0] lane_x;
  reg [TRN_FE_D_W-1:0] lane_dc;
  integer out_lane;
  always @* begin
    d_next = 33'd0;
    for (out_lane = 0; out_lane < TRN_LANES; out_lane = out_lane + 1) begin
      lane_dc = est_s2[out_lane*E+TRN_FE_DC_OUT_SHIFT+:TRN_FE_D_W];
      lane_x = {x_s2[out_lane*TRN_ADC_W+TRN_ADC_W-1], x_s2[out_lane*TRN_ADC_W+:TRN_ADC_W], 4'd0};
      d_next[out_lane*TRN_FE_D_W+:TRN_FE_D_W] = lane_x - lane_dc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_s3 <= 33'd0;
    else d_s3 <= d_next;
  end

endmodule

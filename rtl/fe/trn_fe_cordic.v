// Front-end derotation CORDIC, one lane

module trn_fe_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] in_i_s4,
    input  wire [ 7:0] in_q_s4,
    input  wire [15:0] angle_s4,
    output reg  [ 7:0] out_i_s12,
    output reg  [ 7:0] out_q_s12
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"
  `include "trn_fe_tables.vh"

  localparam integer W = TRN_FE_ROT_W;
  localparam integer STAGES = TRN_FE_ROT_ITER / 2;
  localparam integer PW = TRN_FE_ROT_PROD_W;

  // Rotate by -atan(2^-i) when z is not negative
  function automatic [3*W-1:0] rotate;
    input [W-1:0] x;
    input [W-1:0] y;
    input [W-1:0] z;
    input integer i;
    reg signed [W-1:0] xs;
    reg signed [W-1:0] ys;
    reg [W-1:0] x_part;
    reg [W-1:0] y_part;
    reg [W-1:0] step;
    begin
      xs = x;
      ys = y;
      x_part = xs >>> i;
      y_part = ys >>> i;
      step = TRN_FE_ATAN_TABLE[16*i+:16];
      if (!z[W-1]) rotate = {z - step, y - x_part, x + y_part};
      else rotate = {z + step, y + x_part, x - y_part};
    end
  endfunction

  // Split off the quadrant
  wire [ 1:0] quadrant = angle_s4[15:14] + {1'b0, angle_s4[13]};
  wire [15:0] residual = angle_s4 - {quadrant, 14'd0};

  reg  [ 7:0] turn_i;
  reg  [ 7:0] turn_q;
  always @* begin
    case (quadrant)
      2'd0: begin
        turn_i = in_i_s4;
        turn_q = in_q_s4;
      end
      2'd1: begin
        turn_i = in_q_s4;
        turn_q = -in_i_s4;
      end
      2'd2: begin
        turn_i = -in_i_s4;
        turn_q = -in_q_s4;
      end
      default: begin
        turn_i = -in_q_s4;
        turn_q = in_i_s4;
      end
    endcase
  end

  wire [W-1:0] x_start = {{(W - TRN_SMP_W - TRN_FE_ROT_FRAC) {turn_i[7]}}, turn_i, 6'd0};
  wire [W-1:0] y_start = {{(W - TRN_SMP_W - TRN_FE_ROT_FRAC) {turn_q[7]}}, turn_q, 6'd0};

  // Iterate twice per stage, s5 to s10
  reg [W-1:0] x_pipe[0:STAGES-1];
  reg [W-1:0] y_pipe[0:STAGES-1];
  reg [W-1:0] z_pipe[0:STAGES-1];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [W-1:0] x_in;
      wire [W-1:0] y_in;
      wire [W-1:0] z_in;
      if (stage == 0) begin : g_first
        assign x_in = x_start;
        assign y_in = y_start;
        assign z_in = residual;
      end else begin : g_later
        assign x_in = x_pipe[stage-1];
        assign y_in = y_pipe[stage-1];
        assign z_in = z_pipe[stage-1];
      end
      wire [3*W-1:0] first = rotate(x_in, y_in, z_in, 2 * stage);
      wire [3*W-1:0] second = rotate(first[0+:W], first[W+:W], first[2*W+:W], 2 * stage + 1);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          x_pipe[stage] <= {W{1'b0}};
          y_pipe[stage] <= {W{1'b0}};
          z_pipe[stage] <= {W{1'b0}};
        end else begin
          x_pipe[stage] <= second[0+:W];
          y_pipe[stage] <= second[W+:W];
          z_pipe[stage] <= second[2*W+:W];
        end
      end
    end
  endgenerate

  // Compensate the gain, s11
  reg signed [PW-1:0] prod_i_s11;
  reg signed [PW-1:0] prod_q_s11;
  wire signed [TRN_FE_ROT_GAIN_W:0] gain = TRN_FE_ROT_GAIN[TRN_FE_ROT_GAIN_W:0];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_i_s11 <= {PW{1'b0}};
      prod_q_s11 <= {PW{1'b0}};
    end else begin
      prod_i_s11 <= $signed(x_pipe[STAGES-1]) * gain;
      prod_q_s11 <= $signed(y_pipe[STAGES-1]) * gain;
    end
  end

  // Round half up and clip, s12
  function automatic [7:0] round_clip;
    input signed [PW-1:0] product;
    reg signed [PW-1:0] rounded;
    begin
      rounded = (product + 27'sd32768) >>> 16;
      if (rounded > 27'sd127) round_clip = TRN_FE_OUT_MAX[7:0];
      else if (rounded < -27'sd127) round_clip = -TRN_FE_OUT_MAX[7:0];
      else round_clip = rounded[7:0];
    end
  endfunction

  wire [7:0] out_i_next = round_clip(prod_i_s11);
  wire [7:0] out_q_next = round_clip(prod_q_s11);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_i_s12 <= 8'd0;
      out_q_s12 <= 8'd0;
    end else begin
      out_i_s12 <= out_i_next;
      out_q_s12 <= out_q_next;
    end
  end

endmodule

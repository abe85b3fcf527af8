// Front-end NCO phase capture

module trn_fe_mid (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire        active,
    input  wire        mid_valid,
    input  wire [31:0] mid_index,
    input  wire [31:0] index_s4,
    input  wire [47:0] angle_s4,
    output wire        mid_valid_s12,
    output wire [15:0] mid_phase_s12
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer AW = TRN_ANGLE_W;
  localparam integer DELAY = TRN_FE_LAT - 4;

  // Hold the request until its sample reaches the NCO output
  reg wait_valid;
  reg [31:0] wait_index;
  wire [31:0] offset = wait_index - index_s4;
  wire hit = wait_valid && (offset < 32'd3);
  wire passed = wait_valid && offset[31];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
      wait_index <= 32'd0;
    end else if (start || stop) begin
      wait_valid <= 1'b0;
    end else if (mid_valid && active) begin
      wait_valid <= 1'b1;
      wait_index <= mid_index;
    end else if (hit || passed) begin
      wait_valid <= 1'b0;
    end
  end

  // Pick the lane of the request
  reg [AW-1:0] lane_angle;
  always @* begin
    case (offset[1:0])
      2'd0: lane_angle = angle_s4[0+:AW];
      2'd1: lane_angle = angle_s4[AW+:AW];
      default: lane_angle = angle_s4[2*AW+:AW];
    endcase
  end

  // Carry the phase beside its sample to the outputs
  reg [DELAY-1:0] valid_pipe;
  reg [DELAY*AW-1:0] phase_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {DELAY{1'b0}};
      phase_pipe <= {DELAY * AW{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DELAY-2:0], hit && active && !start && !stop};
      phase_pipe <= {phase_pipe[(DELAY-1)*AW-1:0], lane_angle};
    end
  end

  assign mid_valid_s12 = valid_pipe[DELAY-1] && active && !stop;
  assign mid_phase_s12 = phase_pipe[DELAY*AW-1-:AW];

endmodule

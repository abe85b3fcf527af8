// Iterative vectoring CORDIC

module trn_acq_cordic (
    clk,
    rst_n,
    clear,
    start,
    x_in,
    y_in,
    done,
    angle,
    magnitude
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  localparam integer LAST_ITERATION = ACQ_CORDIC_ITER - 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [ACQ_CORDIC_W-1:0] x_in;
  input wire [ACQ_CORDIC_W-1:0] y_in;
  output reg done;
  output wire [TRN_ANGLE_W-1:0] angle;
  output wire [ACQ_CORDIC_W-1:0] magnitude;

  reg busy;
  reg [ACQ_CORDIC_W-1:0] x;
  reg [ACQ_CORDIC_W-1:0] y;
  reg [TRN_ANGLE_W-1:0] z;
  reg [ACQ_ITER_W-1:0] iteration;
  wire [ACQ_CORDIC_W-1:0] x_shifted;
  wire [ACQ_CORDIC_W-1:0] y_shifted;
  wire [TRN_ANGLE_W-1:0] step_angle;

  trn_acq_atan_rom atan_rom (
      .iteration(iteration),
      .angle    (step_angle)
  );

  assign x_shifted = $signed(x) >>> iteration;
  assign y_shifted = $signed(y) >>> iteration;

  // Rotate toward the positive x axis, one iteration per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      x <= {ACQ_CORDIC_W{1'b0}};
      y <= {ACQ_CORDIC_W{1'b0}};
      z <= {TRN_ANGLE_W{1'b0}};
      iteration <= {ACQ_ITER_W{1'b0}};
    end else if (clear) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else if (start) begin
      // Turn the left half plane by half a turn
      busy <= 1'b1;
      done <= 1'b0;
      iteration <= {ACQ_ITER_W{1'b0}};
      if (x_in[ACQ_CORDIC_W-1]) begin
        x <= -x_in;
        y <= -y_in;
        z <= {1'b1, {(TRN_ANGLE_W - 1) {1'b0}}};
      end else begin
        x <= x_in;
        y <= y_in;
        z <= {TRN_ANGLE_W{1'b0}};
      end
    end else if (busy) begin
      if (!y[ACQ_CORDIC_W-1]) begin
        x <= x + y_shifted;
        y <= y - x_shifted;
        z <= z + step_angle;
      end else begin
        x <= x - y_shifted;
        y <= y + x_shifted;
        z <= z - step_angle;
      end
      iteration <= iteration + 1'b1;
      if (iteration == LAST_ITERATION[ACQ_ITER_W-1:0]) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end else begin
      done <= 1'b0;
    end
  end

  assign angle = z;
  assign magnitude = x;

endmodule

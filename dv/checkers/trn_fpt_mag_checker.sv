// First-path magnitude checker

module trn_fpt_mag_checker #(
    parameter int TAPS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic grp_valid,
    input logic [TAPS*56-1:0] grp_data,
    input logic mag_valid,
    input logic [TAPS*38-1:0] mag_data
);

  localparam int Latency = 6;
  localparam real GainHigh = 1191.61;

  // The lower bound takes the gain rounded down, because 0.99805 times 1191.61 lies just above
  // the smallest ratio that the fold and the four steps reach.
  localparam real GainLow = 0.99805 * 1191.60;

  // Check every lane against the amplitude of its tap
  function automatic bit within_bounds(logic [TAPS*56-1:0] data, logic [TAPS*38-1:0] mags);
    real amplitude;
    real magnitude;
    longint part_i;
    longint part_q;
    bit ok = 1'b1;
    for (int lane = 0; lane < TAPS; lane++) begin
      part_i = longint'($signed(data[lane*56+:28]));
      part_q = longint'($signed(data[lane*56+28+:28]));
      amplitude = $sqrt(real'(part_i * part_i) + real'(part_q * part_q));
      magnitude = real'(mags[lane*38+:38]);
      if (magnitude > GainHigh * amplitude + 0.5 || magnitude < GainLow * amplitude - 0.5) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_magnitude_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) mag_valid |-> within_bounds(
      $past(grp_data, Latency), mag_data
  ));

  a_magnitude_latency :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> ##Latency mag_valid);

  c_full_scale :
  cover property (@(posedge clk) disable iff (!rst_n) mag_valid && mag_data[37:36] != 2'b00);

endmodule

bind trn_fpt_mag trn_fpt_mag_checker #(
    .TAPS(TAPS)
) u_fpt_mag_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grp_valid(grp_valid),
    .grp_data(grp_data),
    .mag_valid(mag_valid),
    .mag_data(mag_data)
);

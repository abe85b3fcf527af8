// Accumulator lane search sum checker

module trn_pac_lane_checker (
    input logic clk,
    input logic [2:0] leak_shift,
    input logic [55:0] c_s6,
    input logic [17:0] scale_s6,
    input logic [19:0] mag_s6,
    input logic srch_s6,
    input logic first_s6,
    input logic [55:0] new_s9,
    input logic sat_s9
);

  localparam logic [17:0] ScaleOne = 18'd16384;
  localparam int Latency = 3;
  localparam int MagBits = 20;

  logic [28:0] bound;
  logic [28:0] exact;
  logic update;
  int unsigned warm;

  // Skip the cycles before the pipeline holds reset values
  always_ff @(posedge clk) if (warm < Latency + 1) warm <= warm + 1;

  // Bound and exact value of a search update, E - (E >> k) + mag
  assign bound  = (29'd1 << (MagBits + int'(leak_shift))) - 1'b1;
  assign exact  = {1'b0, c_s6[27:0]} - ({1'b0, c_s6[27:0]} >> leak_shift) + 29'(mag_s6);
  assign update = srch_s6 && !first_s6;

  // A stored search sum read back is within its bound, at unit scale
  a_leak_stored_bound :
  assert property (@(posedge clk) warm > Latency && update |->
      scale_s6 == ScaleOne && c_s6[55:28] == 28'd0 && {1'b0, c_s6[27:0]} <= bound);

  // Every search update is exact and never saturates, unless a reset reloaded the leak shift under it
  logic [2:0] leak_history[Latency];
  logic leak_steady;

  always_ff @(posedge clk) begin
    leak_history[0] <= leak_shift;
    for (int stage = 1; stage < Latency; stage++) leak_history[stage] <= leak_history[stage-1];
  end

  assign leak_steady = (leak_history[0] == leak_history[1]) && (leak_history[1] == leak_history[2]);

  a_leak_exact :
  assert property (@(posedge clk) warm > Latency && leak_steady && $past(
      update, Latency
  ) |-> new_s9 == 56'($past(
      exact, Latency
  )) && !sat_s9);
  a_leak_first :
  assert property (@(posedge clk) warm > Latency && $past(
      srch_s6 && first_s6, Latency
  ) |-> new_s9 == 56'($past(
      mag_s6, Latency
  )) && !sat_s9);

endmodule

bind trn_pac_lane trn_pac_lane_checker u_trn_pac_lane_checker (
    .clk(clk),
    .leak_shift(leak_shift),
    .c_s6(c_s6),
    .scale_s6(scale_s6),
    .mag_s6(mag_s6),
    .srch_s6(srch_s6),
    .first_s6(first_s6),
    .new_s9(new_s9),
    .sat_s9(sat_s9)
);

// Accumulator held-set checker

module trn_pac_hold_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_cir_hold,
    input logic read_set,
    input logic [1:0] mode,
    input logic [92:0] issue_lanes
);

  localparam int LaneW = 31;
  localparam int LaneValid = 0;
  localparam int LaneWrite = 2;
  localparam int LaneWriteSet = 9;
  localparam logic [1:0] ModeOff = 2'd0;
  localparam logic [1:0] ModeSearch = 2'd1;

  logic [2:0] write_held;

  // Find issued lanes that would write the held set
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      write_held[lane] = issue_lanes[LaneW*lane+LaneValid] && issue_lanes[LaneW*lane+LaneWrite] &&
          issue_lanes[LaneW*lane+LaneWriteSet] == read_set;
    end
  end

  // While the CIR is held the unit searches in the other set and keeps the committed one
  a_hold_issue :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cir_hold |-> write_held == 3'd0);
  a_hold_set :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cir_hold && $past(
      seq_cir_hold
  ) |-> read_set == $past(
      read_set
  ));
  a_hold_search :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cir_hold |-> mode inside {ModeOff, ModeSearch});

endmodule

bind trn_pac trn_pac_hold_checker u_trn_pac_hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_cir_hold(seq_cir_hold),
    .read_set(read_set),
    .mode(u_ctrl.u_pass.mode),
    .issue_lanes(u_ctrl.u_issue.ld_s1)
);

// Sequencer abort bound formal checker

module trn_seq_fsm_abort_formal (
    input logic clk,
    input logic rst_n,
    input logic cmd_abort,
    input logic running,
    input logic [3:0] fsm_state
);

  `include "trn_defs.vh"

  localparam int AbortLimit = 16;

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Count the cycles from an abort until the state is idle
  int unsigned abort_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age <= 0;
    end else if (cmd_abort && running) begin
      abort_age <= 1;
    end else if (abort_age != 0 && fsm_state != TRN_ST_IDLE) begin
      abort_age <= abort_age + 1;
    end else begin
      abort_age <= 0;
    end
  end

  always_comb begin
    if (rst_n && !init_cycle) begin
      a_abort_bound : assert (abort_age <= AbortLimit);
      a_abort_report : assert (abort_age != 1 || fsm_state == TRN_ST_REPORT);
      a_abort_short : assert (abort_age <= 2);
    end
  end

  // Reach an abort that ends in idle
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_abort_idle : cover (abort_age == 2 && fsm_state == TRN_ST_IDLE);
    end
  end

endmodule

bind trn_seq_fsm trn_seq_fsm_abort_formal u_abort_formal (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_abort(cmd_abort),
    .running(running),
    .fsm_state(fsm_state)
);

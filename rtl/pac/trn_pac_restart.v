// Search restart origin

module trn_pac_restart (
    clk,
    rst_n,
    seq_start,
    search,
    step,
    acq_srch_restart,
    acq_srch_origin,
    pass_end,
    srch_first,
    srch_restart
);

  `include "trn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire search;
  input wire step;
  input wire acq_srch_restart;
  input wire [TRN_INDEX_W-1:0] acq_srch_origin;
  input wire [TRN_INDEX_W-1:0] pass_end;
  output reg srch_first;
  output reg srch_restart;

  reg restart_pending;
  reg [TRN_INDEX_W-1:0] restart_origin;

  // Mark the current search pass as pass 0 of its origin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_first <= 1'b0;
    end else if (seq_start) begin
      srch_first <= 1'b1;
    end else if (step) begin
      srch_first <= srch_restart;
    end
  end

  // Find the pass that starts at the restart origin. The origin is a pass boundary of the
  // attempt, so one registered compare with the pass end marks it long before the boundary.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
      restart_origin  <= {TRN_INDEX_W{1'b0}};
      srch_restart    <= 1'b0;
    end else if (seq_start || !search) begin
      restart_pending <= 1'b0;
      srch_restart    <= 1'b0;
    end else if (acq_srch_restart) begin
      restart_pending <= 1'b1;
      restart_origin  <= acq_srch_origin;
      srch_restart    <= 1'b0;
    end else if (step && srch_restart) begin
      restart_pending <= 1'b0;
      srch_restart    <= 1'b0;
    end else begin
      srch_restart <= restart_pending & (restart_origin == pass_end);
    end
  end

endmodule

// Acquisition cover points

module trn_acq_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic acq_detect,
    input logic acq_srch_restart
);

  // Count the search restarts of the attempt
  int restarts;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restarts <= 0;
    else if (seq_start) restarts <= 0;
    else if (acq_srch_restart && restarts < 255) restarts <= restarts + 1;
  end

  // Candidates that fail the preamble test and restart the search
  c_acq_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && !seq_start);
  c_acq_restart_twice :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && !seq_start && restarts >= 1);

  // A candidate that passes after a restart
  c_acq_detect_after_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_detect && !seq_start && restarts >= 1);

endmodule

bind trn_acq trn_acq_cover u_trn_acq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .acq_detect(acq_detect),
    .acq_srch_restart(acq_srch_restart)
);

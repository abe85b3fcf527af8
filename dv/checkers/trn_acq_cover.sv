// Acquisition cover points

module trn_acq_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic [3:0] cfg_acq_cfo_symbols,
    input logic acq_detect,
    input logic acq_coh_start,
    input logic acq_coh_strong,
    input logic acq_srch_restart,
    input logic acq_testing
);

  // Count the search restarts of the attempt
  int restarts;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restarts <= 0;
    else if (seq_start) restarts <= 0;
    else if (acq_srch_restart && restarts < 255) restarts <= restarts + 1;
  end

  // Note the end of a test without a detection
  logic testing_before;
  logic detect_before;
  logic clear_before;
  logic test_failed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      testing_before <= 1'b0;
      detect_before  <= 1'b0;
      clear_before   <= 1'b0;
    end else begin
      testing_before <= acq_testing;
      detect_before  <= acq_detect;
      clear_before   <= seq_start || seq_stop;
    end
  end
  assign test_failed = testing_before && !acq_testing && !detect_before && !clear_before;

  // Search restarts at the candidates
  c_acq_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && !seq_start);
  c_acq_restart_twice :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && !seq_start && restarts >= 1);

  // A candidate that passes after a restart
  c_acq_detect_after_restart :
  cover property (@(posedge clk) disable iff (!rst_n) acq_detect && !seq_start && restarts >= 1);

  // A candidate that replaces the one under test
  c_acq_replace :
  cover property (@(posedge clk) disable iff (!rst_n) acq_srch_restart && $past(
      acq_testing
  ) && !seq_start);

  // A weak candidate that passes untested
  c_acq_weak_detect :
  cover property (@(posedge clk) disable iff (!rst_n) acq_coh_start && !acq_coh_strong);

  // A strong candidate that fails the quarter test of one symbol
  c_acq_quarter_fail :
  cover property (@(posedge clk) disable iff (!rst_n) test_failed && cfg_acq_cfo_symbols <= 4'd1);

endmodule

bind trn_acq trn_acq_cover u_trn_acq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .cfg_acq_cfo_symbols(cfg_acq_cfo_symbols),
    .acq_detect(acq_detect),
    .acq_coh_start(acq_coh_start),
    .acq_coh_strong(acq_coh_strong),
    .acq_srch_restart(acq_srch_restart),
    .acq_testing(acq_testing)
);

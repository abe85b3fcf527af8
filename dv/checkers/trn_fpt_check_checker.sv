// STS first-path run and cross-check checker

module trn_fpt_check_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic pre_done,
    input logic sts_done,
    input logic eng_start,
    input logic eng_done,
    input logic chk_done,
    input logic chk_error,
    input logic [3:0] chk_error_code,
    input logic [2:0] state
);

  localparam logic [2:0] StRun = 3'd3;
  localparam logic [3:0] CodeStsQuality = 4'd5;
  localparam logic [3:0] CodePathMismatch = 4'd6;
  localparam logic [3:0] CodePreQuality = 4'd11;
  localparam int RunLimit = 8192;

  logic pre_seen;
  logic sts_seen;
  logic started;
  logic ended;
  int unsigned run_age;

  // Track the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_seen <= 1'b0;
      sts_seen <= 1'b0;
      started <= 1'b0;
      ended <= 1'b0;
    end else if (seq_start) begin
      pre_seen <= 1'b0;
      sts_seen <= 1'b0;
      started <= 1'b0;
      ended <= 1'b0;
    end else begin
      if (pre_done) pre_seen <= 1'b1;
      if (sts_done) sts_seen <= 1'b1;
      if (eng_start) started <= 1'b1;
      if (chk_done || chk_error) ended <= 1'b1;
    end
  end

  // Count cycles of the engine run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age <= 0;
    end else if (state != StRun) begin
      run_age <= 0;
    end else begin
      run_age <= run_age + 1;
    end
  end

  a_start_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> pre_seen && sts_seen);

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !started);

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done |-> state == StRun);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_done || chk_error) |-> !ended && !(chk_done && chk_error) &&
      (started || chk_error && chk_error_code == CodePreQuality));

  a_error_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_error |-> chk_error_code == CodeStsQuality || chk_error_code == CodePathMismatch ||
      chk_error_code == CodePreQuality);

  a_quality_before_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_error && chk_error_code == CodePreQuality |-> !started);

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) run_age < RunLimit);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> !chk_done && !chk_error && !eng_start);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) chk_done);
  c_quality :
  cover property (@(posedge clk) disable iff (!rst_n) chk_error && chk_error_code == CodeStsQuality);
  c_path :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_error && chk_error_code == CodePathMismatch);

endmodule

bind trn_fpt_check trn_fpt_check_checker u_fpt_check_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .pre_done(pre_done),
    .sts_done(sts_done),
    .eng_start(run_sts_start),
    .eng_done(run_sts_done),
    .chk_done(chk_done),
    .chk_error(chk_error),
    .chk_error_code(chk_error_code),
    .state(state)
);

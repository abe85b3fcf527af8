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
    input logic [2:0] state,
    input logic [15:0] limit,
    input logic [7:0] mult,
    input logic [39:0] distance,
    input logic signed [19:0] sts_fine,
    input logic path_start,
    input logic [7:0] path_tap,
    input logic path_done,
    input logic [37:0] path_mag,
    input logic [47:0] path_ref
);

  localparam logic [2:0] StRun = 3'd3;
  localparam logic [2:0] StDecide = 3'd5;
  localparam logic [2:0] StLocate = 3'd6;
  localparam logic [2:0] StPath = 3'd7;
  localparam longint WindowEnd = 255 * 64;
  localparam int PathLimit = 1024;
  localparam logic [3:0] CodeStsQuality = 4'd5;
  localparam logic [3:0] CodePathMismatch = 4'd6;
  localparam logic [3:0] CodePreQuality = 4'd11;
  localparam int RunLimit = 8192;

  logic pre_seen;
  logic sts_seen;
  logic started;
  logic ended;
  int unsigned run_age;
  int unsigned path_age;
  logic path_read;
  longint path_level;
  longint path_floor;

  // Place the preamble timestamp in the STS window, in 1/64 tap
  longint difference;
  longint position;
  logic late;
  logic early;
  logic in_window;
  logic path_found;

  assign difference = longint'($signed(distance));
  assign position = longint'(sts_fine) - difference;
  assign late = difference > longint'(limit);
  assign early = difference < -longint'(limit);
  assign in_window = position >= 0 && position < WindowEnd;
  assign path_found = mult != 0 && in_window && path_read && path_level * 256 > path_floor;

  // Keep the path taps and reference sum of the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_read  <= 1'b0;
      path_level <= 0;
      path_floor <= 0;
    end else if (seq_start) begin
      path_read <= 1'b0;
    end else if (path_done) begin
      path_read  <= 1'b1;
      path_level <= longint'(path_mag);
      path_floor <= longint'(mult) * longint'(path_ref);
    end
  end

  // Count cycles of the path reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_age <= 0;
    end else if (state != StPath) begin
      path_age <= 0;
    end else begin
      path_age <= path_age + 1;
    end
  end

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

  // Path test
  a_path_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StLocate && !seq_stop && !seq_start
      |=> path_start == (late && in_window && mult != 0) &&
      (!path_start || longint'(path_tap) == position / 64));

  a_path_start_state :
  assert property (@(posedge clk) disable iff (!rst_n) path_start |-> state == StPath);

  a_path_done_state :
  assert property (@(posedge clk) disable iff (!rst_n) path_done |-> state == StPath);

  a_path_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) path_age < PathLimit);

  a_done_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_done |-> !early && (!late || path_found));

  a_mismatch_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_error && chk_error_code == CodePathMismatch |-> early || late && !path_found);

  a_decide_after_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StDecide && late && in_window && mult != 0 |-> path_read);

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) run_age < RunLimit);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> !chk_done && !chk_error && !eng_start);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) chk_done);
  c_quality :
  cover property (@(posedge clk) disable iff (!rst_n) chk_error && chk_error_code == CodeStsQuality);
  c_path_found :
  cover property (@(posedge clk) disable iff (!rst_n) chk_done && late);
  c_path_missed :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_error && chk_error_code == CodePathMismatch && late && path_read);
  c_path_outside :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_error && chk_error_code == CodePathMismatch && late && !in_window);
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
    .state(state),
    .limit(limit),
    .mult(mult),
    .distance(distance),
    .sts_fine(run_sts_fine),
    .path_start(run_path_start),
    .path_tap(run_path_tap),
    .path_done(run_path_done),
    .path_mag(run_path_mag),
    .path_ref(run_path_ref)
);

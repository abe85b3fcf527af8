// Sequence unit checker

module trn_sts_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic [31:0] fe_index,
    input logic fe_slip_valid,
    input logic [31:0] fe_slip_index,
    input logic pac_sfd,
    input logic [2:0] state,
    input logic [31:0] sfd_index,
    input logic in_slip,
    input logic [31:0] in_index,
    input logic [1:0] in_slip_lane,
    input logic pos_run,
    input logic [31:0] pos_lane0,
    input logic pol_shift,
    input logic pol_ready,
    input logic [16:0] pol_valid,
    input logic [2:0] sign_act,
    input logic [11:0] sign_rows,
    input logic read_first,
    input logic fpt_sts_rd_req,
    input logic [3:0] fpt_sts_rd_row,
    input logic seq_sts_win_req,
    input logic [7:0] seq_sts_win_tap,
    input logic sts_rd_valid,
    input logic sts_win_valid,
    input logic sts_trk_valid,
    input logic [31:0] sts_trk_re,
    input logic [31:0] sts_trk_im,
    input logic [31:0] sts_trk_index,
    input logic sts_mid_valid,
    input logic [31:0] sts_mid_index,
    input logic sts_key_used,
    input logic sts_done,
    input logic [5:0] blocks,
    input logic [15:0] sts_drift_ref,
    input logic [31:0] sts_drift_sum,
    input logic [15:0] sts_drift_count
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StWait = 3'd1;
  localparam logic [2:0] StLoad = 3'd2;
  localparam logic [2:0] StArm = 3'd3;
  localparam logic [2:0] StRun = 3'd4;
  localparam logic [2:0] StDone = 3'd5;
  localparam int FeLatencySamples = 36;
  localparam int PinLeadSamples = 192;
  localparam int WindowLimit = 24000;
  localparam int FirstPosition = -128;

  logic done_seen;
  logic key_seen;
  logic trk_seen;
  logic [31:0] last_trk_index;
  int unsigned run_age;

  // Track the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
      key_seen <= 1'b0;
      trk_seen <= 1'b0;
      last_trk_index <= '0;
    end else if (seq_start) begin
      done_seen <= 1'b0;
      key_seen <= 1'b0;
      trk_seen <= 1'b0;
    end else begin
      if (sts_done) done_seen <= 1'b1;
      if (sts_key_used) key_seen <= 1'b1;
      if (sts_trk_valid) begin
        trk_seen <= 1'b1;
        last_trk_index <= sts_trk_index;
      end
    end
  end

  // Count cycles in the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age <= 0;
    end else if (state != StRun) begin
      run_age <= 0;
    end else begin
      run_age <= run_age + 1;
    end
  end

  // Slips and the window reference
  a_slip_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_slip_valid |-> (fe_slip_index - fe_index) < 32'd3);

  a_slip_after_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_slip && (state == StLoad || state == StArm || state == StRun)
      |-> $signed(in_index + {30'd0, in_slip_lane} - sfd_index) >= 0);

  a_window_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pos_run) |-> $signed(pos_lane0) < FirstPosition);

  // Polarities and adders
  a_block_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pol_shift && pol_valid[0] |-> pol_ready);

  a_rows_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sign_act[0] && sign_act[1] |-> sign_rows[3:0] != sign_rows[7:4]) and
      (sign_act[0] && sign_act[2] |-> sign_rows[3:0] != sign_rows[11:8]) and
      (sign_act[1] && sign_act[2] |-> sign_rows[7:4] != sign_rows[11:8]));

  a_window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) run_age < WindowLimit);

  // Read ports
  a_read_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) read_first |-> sign_act == 3'b000);

  a_row_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpt_sts_rd_req && !sts_rd_valid && !seq_stop && !seq_start
      |=> fpt_sts_rd_req && $stable(fpt_sts_rd_row));

  a_tap_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sts_win_req && !sts_win_valid |=> seq_sts_win_req && $stable(seq_sts_win_tap));

  a_row_answer :
  assert property (@(posedge clk) disable iff (!rst_n) sts_rd_valid |-> fpt_sts_rd_req);

  a_tap_answer :
  assert property (@(posedge clk) disable iff (!rst_n) sts_win_valid |-> seq_sts_win_req);

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(sts_rd_valid && sts_win_valid));

  // Events
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) sts_done |-> !done_seen);

  a_key_once :
  assert property (@(posedge clk) disable iff (!rst_n) sts_key_used |-> !key_seen);

  // The key is spent at the SFD that places the window, and at no other time
  a_key_at_sfd :
  assert property (@(posedge clk) disable iff (!rst_n) sts_key_used == $past(
      pac_sfd && state == StWait && !seq_start && !seq_stop
  ));

  a_trk_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_trk_valid |-> $signed(sts_trk_index - fe_index) >= FeLatencySamples + PinLeadSamples);

  a_trk_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_trk_valid && trk_seen |-> $signed(sts_trk_index - last_trk_index) > 0);

  a_trk_normalised :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_trk_valid |-> $signed(sts_trk_re) < 2 ** 30 && $signed(sts_trk_re) >= -(2 ** 30) &&
      $signed(sts_trk_im) < 2 ** 30 && $signed(sts_trk_im) >= -(2 ** 30));

  a_mid_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_mid_valid |-> $signed(sts_mid_index - fe_index) >= FeLatencySamples + PinLeadSamples);

  // Drift events, at most one per pass of 128 samples or more, frozen once the window is done.
  // The count of an attempt stays until the next SFD, so the bound uses its own blocks only
  // while its window runs or is done.
  a_drift_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StRun || state == StDone |-> int'(sts_drift_count) <= 16 * int'(blocks) + 1);

  a_drift_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StDone && $past(state) == StDone |-> $stable({sts_drift_ref, sts_drift_sum, sts_drift_count}));

  a_stop_no_accumulation :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop || seq_start |=> sign_act == 3'b000 && !pol_shift);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> state == StIdle && !sts_done && !sts_trk_valid && !sts_mid_valid);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) sts_done);
  c_slip_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) in_slip && state == StRun);
  c_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) sts_trk_valid);
  c_stop_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) seq_stop && state == StRun);
  c_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      (fpt_sts_rd_req || seq_sts_win_req) && state == StRun);
  c_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) state == StWait && seq_stop);

endmodule

bind trn_sts trn_sts_checker u_sts_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .fe_index(fe_index),
    .fe_slip_valid(fe_slip_valid),
    .fe_slip_index(fe_slip_index),
    .pac_sfd(pac_sfd),
    .state(ctl_state),
    .sfd_index(u_ctrl.sfd_index),
    .in_slip(u_ctrl.in_slip),
    .in_index(u_ctrl.in_index),
    .in_slip_lane(u_ctrl.in_slip_lane),
    .pos_run(pos_run),
    .pos_lane0(pos_lane0),
    .pol_shift(pol_shift),
    .pol_ready(pol_ready),
    .pol_valid(pol_valid),
    .sign_act(sign_act),
    .sign_rows(sign_rows),
    .read_first(u_window.read_first),
    .fpt_sts_rd_req(fpt_sts_rd_req),
    .fpt_sts_rd_row(fpt_sts_rd_row),
    .seq_sts_win_req(seq_sts_win_req),
    .seq_sts_win_tap(seq_sts_win_tap),
    .sts_rd_valid(sts_rd_valid),
    .sts_win_valid(sts_win_valid),
    .sts_trk_valid(sts_trk_valid),
    .sts_trk_re(sts_trk_re),
    .sts_trk_im(sts_trk_im),
    .sts_trk_index(sts_trk_index),
    .sts_mid_valid(sts_mid_valid),
    .sts_mid_index(sts_mid_index),
    .sts_key_used(sts_key_used),
    .sts_done(sts_done),
    .blocks(ctl_blocks),
    .sts_drift_ref(sts_drift_ref),
    .sts_drift_sum(sts_drift_sum),
    .sts_drift_count(sts_drift_count)
);

// Accumulator checker

module trn_pac_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic seq_cir_hold,
    input logic [2:0] lane_rd,
    input logic [8:0] lane_rd_bank,
    input logic [23:0] lane_rd_addr,
    input logic [2:0] lane_wr,
    input logic [8:0] lane_wr_bank,
    input logic [23:0] lane_wr_addr,
    input logic [7:0] port_rd,
    input logic [7:0] bank_busy,
    input logic read_set,
    input logic port_set,
    input logic dec_missing,
    input logic commit,
    input logic peak_par,
    input logic cur_par,
    input logic met_dec_plus,
    input logic met_res_valid,
    input logic [9:0] met_res_ratio,
    input logic [1:0] met_res_dec,
    input logic [7:0] plus_thr,
    input logic [2:0] pac_srch_valid,
    input logic pac_sfd,
    input logic pac_done,
    input logic pac_error,
    input logic [3:0] pac_error_code,
    input logic pac_freeze,
    input logic pac_trk_valid,
    input logic [9:0] pac_peak_tap,
    input logic [15:0] pac_symbols,
    input logic [10:0] pass_len,
    input logic tag_scale_load,
    input logic level_pending,
    input logic fpt_rd_req,
    input logic pac_rd_valid,
    input logic seq_win_req,
    input logic pac_win_valid
);

  localparam logic [3:0] ErrRam = 4'd4;

  logic [7:0] access_banks[6];
  logic [5:0] access_on;
  logic bank_clash;
  logic error_seen;
  logic done_seen;
  logic freeze_seen;
  logic started;
  logic port_hit;

  // Collect the banks of the cycle
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      access_on[lane] = lane_rd[lane];
      access_banks[lane] = 8'(1) << lane_rd_bank[3*lane+:3];
      access_on[3+lane] = lane_wr[lane];
      access_banks[3+lane] = 8'(1) << lane_wr_bank[3*lane+:3];
    end
    bank_clash = 1'b0;
    for (int first = 0; first < 6; first++) begin
      for (int second = first + 1; second < 6; second++) begin
        if (access_on[first] && access_on[second] && ((access_banks[first] & access_banks[second]) != 0)) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  // A pipeline write into the set the ports read
  always_comb begin
    port_hit = 1'b0;
    for (int lane = 0; lane < 3; lane++) begin
      if (lane_wr[lane] && lane_wr_addr[8*lane+7] == port_set) port_hit = 1'b1;
    end
  end

  // Track the outcome of the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen <= 1'b0;
      done_seen <= 1'b0;
      freeze_seen <= 1'b0;
      started <= 1'b0;
    end else if (seq_start) begin
      error_seen <= 1'b0;
      done_seen <= 1'b0;
      freeze_seen <= 1'b0;
      started <= 1'b1;
    end else begin
      if (pac_error) error_seen <= 1'b1;
      if (pac_done) done_seen <= 1'b1;
      if (pac_freeze) freeze_seen <= 1'b1;
    end
  end

  // Reads and writes of one cycle use different banks
  a_bank_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash);

  // The banks are free for the first-path port from pac_done on
  a_done_free :
  assert property (@(posedge clk) disable iff (!rst_n) pac_done |-> bank_busy == 8'd0);

  // A write into the set the ports read moves them to the other set in the next cycle
  a_port_set_whole :
  assert property (@(posedge clk) disable iff (!rst_n) port_hit |=> port_set != $past(port_set));

  // A port read uses only banks the pipeline leaves free
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (port_rd & bank_busy) == 8'd0);

  // The decision of a pass is known at its end
  a_decision_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_missing);

  // A committed pass hands over its own peak
  a_peak_pass :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (peak_par == cur_par));

  // The fast decision and the divided ratio agree
  a_ratio_decision :
  assert property (@(posedge clk) disable iff (!rst_n) met_res_valid && !$past(
      met_res_valid
  ) |-> ((met_res_dec == 2'b01) == ($signed(
      met_res_ratio
  ) > $signed(
      {2'b00, plus_thr}
  ))));

  // A held CIR is never written
  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cir_hold |-> ((lane_wr[0] == 1'b0 || lane_wr_addr[7] != read_set) &&
                        (lane_wr[1] == 1'b0 || lane_wr_addr[15] != read_set) &&
                        (lane_wr[2] == 1'b0 || lane_wr_addr[23] != read_set)));

  // Returned search sums have no gap between lanes
  a_srch_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) pac_srch_valid != 3'b101);

  // At most one outcome per attempt, a first-path read after pac_done may still fail
  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      pac_error |-> !error_seen && (!done_seen || pac_error_code == ErrRam));
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) pac_done |-> !error_seen && !done_seen);

  // One freeze per attempt
  a_one_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) pac_freeze |-> !freeze_seen);

  // A measured level is in the pending scale before the next pass loads it
  a_level_folded :
  assert property (@(posedge clk) disable iff (!rst_n) tag_scale_load |-> !level_pending);

  // The peak tap stays at P/4 until four symbols are committed
  a_peak_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && pac_symbols < 16'd4 |-> pac_peak_tap == {1'b0, pass_len[10:2]});

  // Nothing follows an error
  a_quiet_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_seen && !seq_start |-> !pac_sfd && !pac_done && !pac_freeze && !pac_trk_valid);

  // The attempt stops with seq_stop
  a_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> !pac_sfd && !pac_done && !pac_error && !pac_freeze && !pac_trk_valid);

  // Read data answers a held request
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) pac_rd_valid |-> $past(fpt_rd_req, 3));
  a_win_held :
  assert property (@(posedge clk) disable iff (!rst_n) pac_win_valid |-> $past(seq_win_req, 3));

  // The window port answers within six cycles of a request
  a_win_latency :
  assert property (@(posedge clk) disable iff (!rst_n) seq_win_req && !$past(
      seq_win_req
  ) |-> ##[3:6] pac_win_valid);

endmodule

bind trn_pac trn_pac_checker u_pac_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_start     (seq_start),
    .seq_stop      (seq_stop),
    .seq_cir_hold  (seq_cir_hold),
    .lane_rd       (lane_rd),
    .lane_rd_bank  (lane_rd_bank),
    .lane_rd_addr  (lane_rd_addr),
    .lane_wr       (lane_wr),
    .lane_wr_bank  (lane_wr_bank),
    .lane_wr_addr  (lane_wr_addr),
    .port_rd       (port_rd),
    .bank_busy     (bank_busy),
    .read_set      (read_set),
    .port_set      (port_set),
    .dec_missing   (dec_missing),
    .commit        (u_ctrl.commit),
    .peak_par      (rmw_peak_par),
    .cur_par       (u_ctrl.cur_par),
    .met_dec_plus  (met_dec_plus),
    .met_res_valid (met_res_valid),
    .met_res_ratio (met_res_ratio),
    .met_res_dec   (met_res_dec),
    .plus_thr      (sfd_plus),
    .pac_srch_valid(pac_srch_valid),
    .pac_sfd       (pac_sfd),
    .pac_done      (pac_done),
    .pac_error     (pac_error),
    .pac_error_code(pac_error_code),
    .pac_freeze    (pac_freeze),
    .pac_trk_valid (pac_trk_valid),
    .pac_peak_tap  (pac_peak_tap),
    .pac_symbols   (pac_symbols),
    .pass_len      (pass_len),
    .tag_scale_load(tag_scale_load),
    .level_pending (u_tagq.level_pending),
    .fpt_rd_req    (fpt_rd_req),
    .pac_rd_valid  (pac_rd_valid),
    .seq_win_req   (seq_win_req),
    .pac_win_valid (pac_win_valid)
);

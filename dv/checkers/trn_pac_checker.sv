// Accumulator checker

module trn_pac_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic seq_cir_hold,
    input logic [31:0] seq_arm_index,
    input logic [31:0] acq_mf_index,
    input logic acq_coh_start,
    input logic acq_coh_strong,
    input logic acq_srch_restart,
    input logic [31:0] acq_srch_origin,
    input logic [1:0] mode,
    input logic [31:0] in_index,
    input logic [92:0] issue_lanes,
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
    input logic attempt,
    input logic boundary,
    input logic erased_now,
    input logic cur_wait,
    input logic level_hit,
    input logic sfd_clear,
    input logic sfd_push,
    input logic [1:0] sfd_push_dec,
    input logic sfd_push_erased,
    input logic sfd_declare,
    input logic sfd_negative,
    input logic sfd_slow,
    input logic [15:0] sfd_push_pass,
    input logic sfd16,
    input logic [31:0] sfd_pattern,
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

  localparam logic [3:0] ErrSfdTimeout = 4'd2;
  localparam logic [3:0] ErrRam = 4'd4;
  localparam logic [1:0] ModeSearch = 2'd1;
  localparam logic [1:0] ModeCoherent = 2'd2;
  localparam int LaneW = 31;
  localparam int LaneValid = 0;
  localparam int LaneRead = 1;
  localparam int LaneSearch = 3;
  localparam int LaneFirst = 4;
  localparam int LaneTap = 20;
  localparam int RestartLead = 3 * 32;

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

  // Follow the search origin of every output
  logic [31:0] arm_index;
  logic restarted;
  logic [31:0] active_origin;
  logic restart_waiting;
  logic [31:0] restart_origin;
  logic restart_taken;
  logic [31:0] first_output;
  logic [31:0] current_origin;
  logic [2:0] lane_first_bad;
  logic [2:0] lane_tap_bad;

  assign restart_taken  = acq_srch_restart && mode == ModeSearch && !seq_start;
  assign first_output   = arm_index + 32'(pass_len);
  assign current_origin = restarted ? active_origin : first_output;

  always_comb begin
    lane_first_bad = '0;
    lane_tap_bad   = '0;
    for (int lane = 0; lane < 3; lane++) begin
      logic [31:0] output_index;
      logic [31:0] output_origin;
      logic [31:0] offset;
      output_index = in_index + 32'(lane);
      output_origin = (restart_waiting && $signed(output_index - restart_origin) >= 0) ?
          restart_origin : current_origin;
      offset = output_index - output_origin;
      if (!seq_start && mode == ModeSearch && issue_lanes[LaneW*lane+LaneValid] &&
          issue_lanes[LaneW*lane+LaneSearch] && pass_len != 11'd0) begin
        lane_first_bad[lane] = issue_lanes[LaneW*lane+LaneFirst] != (offset < 32'(pass_len)) ||
            issue_lanes[LaneW*lane+LaneRead] != (offset >= 32'(pass_len));
        lane_tap_bad[lane] = 32'(issue_lanes[LaneW*lane+LaneTap+:10]) != offset % 32'(pass_len);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_index <= '0;
      restarted <= 1'b0;
      active_origin <= '0;
      restart_waiting <= 1'b0;
      restart_origin <= '0;
    end else if (seq_start) begin
      arm_index <= seq_arm_index;
      restarted <= 1'b0;
      restart_waiting <= 1'b0;
    end else if (mode != ModeSearch) begin
      restart_waiting <= 1'b0;
    end else if (restart_taken) begin
      restart_waiting <= 1'b1;
      restart_origin  <= acq_srch_origin;
    end else if (restart_waiting && $signed(in_index + 32'd2 - restart_origin) >= 0) begin
      restart_waiting <= 1'b0;
      restarted <= 1'b1;
      active_origin <= restart_origin;
    end
  end

  // A restart origin lies a whole number of passes after the first output, 32 cycles ahead,
  // and comes only after the output of the previous restart origin
  a_restart_grid :
  assert property (@(posedge clk) disable iff (!rst_n) restart_taken |-> $signed(
      acq_srch_origin - first_output
  ) > 0 && (acq_srch_origin - first_output) % 32'(pass_len) == 32'd0);
  a_restart_lead :
  assert property (@(posedge clk) disable iff (!rst_n) restart_taken |-> $signed(
      acq_srch_origin - acq_mf_index
  ) >= RestartLead);
  a_restart_single :
  assert property (@(posedge clk) disable iff (!rst_n) restart_taken |-> !restart_waiting);

  // Pass 0 of a search origin writes without reading, and positions follow the first output
  a_srch_origin_first :
  assert property (@(posedge clk) disable iff (!rst_n) lane_first_bad == 3'd0);
  a_srch_position :
  assert property (@(posedge clk) disable iff (!rst_n) lane_tap_bad == 3'd0);

  // Follow the passes up to the SFD
  logic check_on;
  logic sfd_seen;
  logic [15:0] sfd_length;
  logic coh_begin;

  assign sfd_length = sfd16 ? 16'd16 : 16'd8;
  assign coh_begin  = acq_coh_start && mode == ModeSearch && !seq_cir_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_on <= 1'b0;
      sfd_seen <= 1'b0;
    end else begin
      if (seq_start) begin
        check_on <= 1'b0;
      end else if (coh_begin) begin
        check_on <= acq_coh_strong;
      end
      if (seq_start) begin
        sfd_seen <= 1'b0;
      end else if (pac_sfd) begin
        sfd_seen <= 1'b1;
      end
    end
  end

  // Find the lag A of the negative rule, from the first pattern value that is not +1
  logic [15:0] negative_lag;

  always_comb begin
    negative_lag = '0;
    for (int position = 15; position >= 0; position--) begin
      if (16'(position) < sfd_length && sfd_pattern[2*position+:2] != 2'b01) begin
        negative_lag = sfd_length - 16'd1 - 16'(position);
      end
    end
  end

  // A pass of d = -1 that is not erased ends a strong attempt A passes later, unless the SFD
  // comes first, so only the first such pass of an attempt matters
  logic negative_pending;
  logic [15:0] negative_pass;
  logic negative_push;
  logic negative_due;
  logic [2:0] negative_stage;
  logic negative_now;

  assign negative_push = sfd_push && sfd_push_dec == 2'b11 && !sfd_push_erased && check_on;
  assign negative_due = sfd_push && (negative_pending ? sfd_push_pass == negative_pass :
      negative_push && negative_lag == 16'd0);
  assign negative_now = negative_stage[2] && !sfd_declare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      negative_pending <= 1'b0;
      negative_pass <= '0;
      negative_stage <= '0;
    end else begin
      if (sfd_clear || coh_begin) begin
        negative_pending <= 1'b0;
      end else if (negative_push && !negative_pending) begin
        negative_pending <= 1'b1;
        negative_pass <= sfd_push_pass + negative_lag;
      end

      // Follow the due pass through the SFD detector
      negative_stage[0] <= negative_due && !sfd_clear;
      negative_stage[1] <= negative_stage[0] && !sfd_clear;
      negative_stage[2] <= negative_stage[1] && !sfd_clear;
    end
  end

  a_negative_rule :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_negative == negative_now);
  a_negative_strong :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_negative |-> check_on);
  a_negative_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfd_negative && attempt && !error_seen && !pac_error && !seq_start && !seq_stop |=>
      pac_error && (pac_error_code == ErrSfdTimeout || pac_error_code == ErrRam));

  // Count the passes that are not erased, level or wait passes, and check the commits of a
  // strong detection at the counted pass that brings the count to 2 * N_sfd
  logic pass_wait;
  logic pass_short;
  logic [5:0] counted;
  logic count_pass;
  logic count_reached;
  logic [2:0] slow_stage;
  logic slow_now;

  assign count_pass = sfd_push && !sfd_push_erased && !level_hit && !pass_wait;
  assign count_reached = count_pass && 16'(counted) + 16'd1 == 2 * sfd_length;
  assign slow_now = slow_stage[2] && !sfd_declare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_wait <= 1'b0;
      pass_short <= 1'b0;
      counted <= '0;
      slow_stage <= '0;
    end else begin
      // Note the wait pass and the commits with that of the ending pass
      if (boundary && mode == ModeCoherent && !sfd_seen) begin
        pass_wait  <= cur_wait;
        pass_short <= (pac_symbols + 16'(commit)) < sfd_length;
      end

      if (sfd_clear || coh_begin) begin
        counted <= '0;
      end else if (count_pass && counted != 6'h3F) begin
        counted <= counted + 6'd1;
      end

      // Follow the checked pass through the SFD detector
      slow_stage[0] <= count_reached && check_on && pass_short && !sfd_clear;
      slow_stage[1] <= slow_stage[0] && !sfd_clear;
      slow_stage[2] <= slow_stage[1] && !sfd_clear;
    end
  end

  a_slow_rule :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_slow == slow_now);
  a_slow_strong :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_slow |-> check_on);
  a_slow_count :
  assert property (@(posedge clk) disable iff (!rst_n) sfd_slow |-> pac_symbols < sfd_length);
  a_slow_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfd_slow && attempt && !error_seen && !pac_error && !seq_start && !seq_stop |=>
      pac_error && (pac_error_code == ErrSfdTimeout || pac_error_code == ErrRam));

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
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_start       (seq_start),
    .seq_stop        (seq_stop),
    .seq_cir_hold    (seq_cir_hold),
    .seq_arm_index   (seq_arm_index),
    .acq_mf_index    (acq_mf_index),
    .acq_coh_start   (acq_coh_start),
    .acq_coh_strong  (acq_coh_strong),
    .acq_srch_restart(acq_srch_restart),
    .acq_srch_origin (acq_srch_origin),
    .mode            (u_ctrl.u_pass.mode),
    .in_index        (in_index),
    .issue_lanes     (u_ctrl.u_issue.ld_s1),
    .lane_rd         (lane_rd),
    .lane_rd_bank    (lane_rd_bank),
    .lane_rd_addr    (lane_rd_addr),
    .lane_wr         (lane_wr),
    .lane_wr_bank    (lane_wr_bank),
    .lane_wr_addr    (lane_wr_addr),
    .port_rd         (port_rd),
    .bank_busy       (bank_busy),
    .read_set        (read_set),
    .port_set        (port_set),
    .dec_missing     (dec_missing),
    .commit          (u_ctrl.commit),
    .attempt         (u_ctrl.attempt),
    .boundary        (u_ctrl.boundary),
    .erased_now      (u_ctrl.erased_now),
    .cur_wait        (u_ctrl.cur_wait),
    .level_hit       (u_ctrl.level_hit),
    .sfd_clear       (sfd_clear),
    .sfd_push        (sfd_push),
    .sfd_push_dec    (sfd_push_dec),
    .sfd_push_erased (sfd_push_erased),
    .sfd_declare     (sfd_declare),
    .sfd_negative    (sfd_negative),
    .sfd_slow        (sfd_slow),
    .sfd_push_pass   (sfd_push_pass),
    .sfd16           (sfd16),
    .sfd_pattern     (sfd_pattern),
    .peak_par        (rmw_peak_par),
    .cur_par         (u_ctrl.cur_par),
    .met_dec_plus    (met_dec_plus),
    .met_res_valid   (met_res_valid),
    .met_res_ratio   (met_res_ratio),
    .met_res_dec     (met_res_dec),
    .plus_thr        (sfd_plus),
    .pac_srch_valid  (pac_srch_valid),
    .pac_sfd         (pac_sfd),
    .pac_done        (pac_done),
    .pac_error       (pac_error),
    .pac_error_code  (pac_error_code),
    .pac_freeze      (pac_freeze),
    .pac_trk_valid   (pac_trk_valid),
    .pac_peak_tap    (pac_peak_tap),
    .pac_symbols     (pac_symbols),
    .pass_len        (pass_len),
    .tag_scale_load  (tag_scale_load),
    .level_pending   (u_tagq.level_pending),
    .fpt_rd_req      (fpt_rd_req),
    .pac_rd_valid    (pac_rd_valid),
    .seq_win_req     (seq_win_req),
    .pac_win_valid   (pac_win_valid)
);

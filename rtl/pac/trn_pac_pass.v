// Accumulator passes and committed state

module trn_pac_pass (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    seq_arm_index,
    seq_cir_hold,
    pass_len,
    start_len,
    in_index,
    in_time,
    acq_coh_start,
    acq_coh_origin,
    acq_srch_restart,
    acq_srch_origin,
    acq_coh_strong,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    fe_drift_valid,
    fe_drift_frac,
    fe_drift_index,
    tag_scale,
    tag_fold_hit,
    tag_before_end,
    met_dec_valid,
    met_dec_plus,
    rmw_par_busy,
    rmw_srch_sat,
    rmw_peak_tap,
    sfd_found,
    level_hit,
    band_full,
    ram_error,
    expire_now,
    false_now,
    undo_error,
    undo_stop,
    post_scale_load,
    post_finish,
    post_drain_done,
    post_sat,
    sat_hit,
    attempt,
    mode,
    stream_mode,
    v_diff,
    u_diff,
    boundary,
    test_end,
    has_ref,
    erased_now,
    commit,
    commit_taken,
    take_late,
    next_shift,
    next_count,
    next_set,
    srch_first,
    srch_restart,
    coh_strong,
    cur_par,
    cur_read,
    cur_rset,
    cur_wset,
    cur_shift,
    cur_fwd,
    cur_level,
    cur_wait,
    cur_test_last,
    pending_shift,
    sfd_shift,
    pass_count,
    ref_count,
    pass_start,
    pass_end,
    pass_time,
    pass_drift,
    tag_fold_run,
    tag_fold_limit,
    tag_fold_floor,
    tag_end_index,
    tag_scale_load,
    tag_scale_value,
    met_pass_start,
    met_pass_par,
    met_peak,
    rmw_keep,
    rmw_keep_par,
    rmw_scale_even,
    rmw_scale_odd,
    read_set,
    port_set,
    pac_peak_tap,
    pac_symbols,
    pac_saturated,
    pac_slips,
    pac_drift_sum
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_INDEX_W-1:0] seq_arm_index;
  input wire seq_cir_hold;
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  input wire [TRN_PAC_LEN_W-1:0] start_len;
  input wire [TRN_INDEX_W-1:0] in_index;
  input wire [TRN_TIME_W-1:0] in_time;
  input wire acq_coh_start;
  input wire [TRN_INDEX_W-1:0] acq_coh_origin;
  input wire acq_srch_restart;
  input wire [TRN_INDEX_W-1:0] acq_srch_origin;
  input wire acq_coh_strong;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire fe_drift_valid;
  input wire [TRN_PAC_DRIFT_W-1:0] fe_drift_frac;
  input wire [TRN_INDEX_W-1:0] fe_drift_index;
  input wire [TRN_PAC_SCALE_W-1:0] tag_scale;
  input wire tag_fold_hit;
  input wire tag_before_end;
  input wire met_dec_valid;
  input wire met_dec_plus;
  input wire [1:0] rmw_par_busy;
  input wire rmw_srch_sat;
  input wire [TRN_POS_W-1:0] rmw_peak_tap;
  input wire sfd_found;
  input wire level_hit;
  input wire band_full;
  input wire ram_error;
  input wire expire_now;
  input wire false_now;
  input wire undo_error;
  input wire undo_stop;
  input wire post_scale_load;
  input wire post_finish;
  input wire post_drain_done;
  input wire post_sat;
  input wire sat_hit;
  output reg attempt;
  output reg [TRN_MODE_W-1:0] mode;
  output wire stream_mode;
  output wire [TRN_INDEX_W-1:0] v_diff;
  output wire [TRN_INDEX_W-1:0] u_diff;
  output wire boundary;
  output wire test_end;
  output wire has_ref;
  output wire erased_now;
  output wire commit;
  output wire commit_taken;
  output wire take_late;
  output wire next_shift;
  output wire [TRN_PAC_N_W-1:0] next_count;
  output wire next_set;
  output wire srch_first;
  output wire srch_restart;
  output reg coh_strong;
  output reg cur_par;
  output reg cur_read;
  output reg cur_rset;
  output reg cur_wset;
  output reg cur_shift;
  output reg cur_fwd;
  output reg cur_level;
  output reg cur_wait;
  output reg cur_test_last;
  output wire pending_shift;
  output wire sfd_shift;
  output reg [TRN_PAC_PASS_W-1:0] pass_count;
  output wire [TRN_PAC_N_W-1:0] ref_count;
  output reg [TRN_INDEX_W-1:0] pass_start;
  output reg [TRN_INDEX_W-1:0] pass_end;
  output reg [TRN_TIME_W-1:0] pass_time;
  output reg [TRN_PAC_DRIFT_W-1:0] pass_drift;
  output reg tag_fold_run;
  output reg [TRN_INDEX_W-1:0] tag_fold_limit;
  output reg [TRN_INDEX_W-1:0] tag_fold_floor;
  output reg [TRN_INDEX_W-1:0] tag_end_index;
  output reg tag_scale_load;
  output reg [TRN_PAC_SCALE_W-1:0] tag_scale_value;
  output reg met_pass_start;
  output reg met_pass_par;
  output reg [TRN_POS_W-1:0] met_peak;
  output wire rmw_keep;
  output wire rmw_keep_par;
  output reg [TRN_PAC_SCALE_W-1:0] rmw_scale_even;
  output reg [TRN_PAC_SCALE_W-1:0] rmw_scale_odd;
  output wire read_set;
  output wire port_set;
  output wire [TRN_POS_W-1:0] pac_peak_tap;
  output wire [TRN_PAC_N_W-1:0] pac_symbols;
  output wire pac_saturated;
  output wire [TRN_PAC_SLIPS_W-1:0] pac_slips;
  output wire [TRN_PAC_DRIFT_SUM_W-1:0] pac_drift_sum;

  // Pass state
  reg [TRN_INDEX_W-1:0] origin;
  reg pass_begun;
  reg erased_hit;
  reg level_due;

  // Search pass boundary
  wire srch_step;

  // Last drift event
  reg [TRN_PAC_DRIFT_W-1:0] drift_hold_frac;
  reg [TRN_INDEX_W-1:0] drift_hold_index;

  // Slip queue
  wire slip_head_valid;
  wire [TRN_INDEX_W-1:0] slip_head_index;
  wire slip_head_late;
  reg slip_pop;

  // Boundary decisions
  wire [TRN_INDEX_W-1:0] u_last;
  wire [TRN_INDEX_W-1:0] v_last;
  wire first_begin;
  wire coh_boundary;
  wire [TRN_INDEX_W-1:0] slip_minus_end;
  wire [TRN_INDEX_W-1:0] slip_minus_origin;
  wire slip_stale;
  wire slip_due;
  wire plus;
  wire take_early;
  wire [TRN_INDEX_W-1:0] next_start;
  wire [TRN_PAC_SCALE_W-1:0] next_scale;
  wire [1:0] lead_lanes;
  wire [TRN_POS_W-1:0] quarter_tap;
  wire [TRN_POS_W-1:0] start_quarter;
  wire [TRN_POS_W-1:0] peak;
  wire peak_follows;
  wire base_shift;
  wire level_next;
  wire [TRN_PAC_DRIFT_W-1:0] drift_first;
  wire [TRN_PAC_DRIFT_W-1:0] drift_next;

  assign stream_mode = (mode == TRN_MODE_SEARCH) || (mode == TRN_MODE_COHERENT);
  assign v_diff = in_index - pass_start;
  assign u_diff = in_index - pass_end;
  assign u_last = u_diff + 32'd2;
  assign v_last = v_diff + 32'd2;
  assign boundary = stream_mode & ~u_last[TRN_INDEX_W-1];
  assign coh_boundary = boundary & (mode == TRN_MODE_COHERENT);
  assign srch_step = boundary & (mode == TRN_MODE_SEARCH) & ~acq_coh_start;
  assign first_begin = (mode == TRN_MODE_COHERENT) & ~pass_begun & ~v_last[TRN_INDEX_W-1];
  assign test_end = coh_boundary & sfd_found & cur_test_last;

  // Slip at the boundary
  assign slip_minus_end = slip_head_index - pass_end;
  assign slip_minus_origin = slip_head_index - origin;
  assign slip_stale = slip_head_valid & slip_minus_origin[TRN_INDEX_W-1];
  assign slip_due = slip_head_valid & ~slip_stale & slip_minus_end[TRN_INDEX_W-1];

  // Commit decision of the ending pass
  assign has_ref = cur_read;
  assign plus = has_ref ? (met_dec_valid & met_dec_plus) : 1'b1;
  assign erased_now = erased_hit | tag_before_end;
  assign commit = coh_boundary & ~sfd_found & plus & ~erased_now & ~cur_wait;
  assign take_late = coh_boundary & ~sfd_found & slip_due & slip_head_late;
  assign take_early = coh_boundary & ~sfd_found & slip_due & ~slip_head_late;
  assign next_shift = (cur_shift & ~commit) | take_early;
  assign next_start = pass_end + {31'd0, take_late};
  assign next_scale = commit ? TRN_PAC_SCALE_ONE : tag_scale;
  assign lead_lanes = (pass_end[1:0] - in_index[1:0]) + {1'b0, take_late};
  assign commit_taken = commit & ~seq_start & ~seq_stop & ~ram_error & ~expire_now & ~false_now;

  // Level due for the next pass, a level pass found later in that pass clears it
  assign level_next = (level_due | (erased_now & has_ref) | band_full) & ~commit;

  // Acquisition peak of the pass length and of the length armed
  assign quarter_tap = {1'b0, pass_len[TRN_PAC_LEN_W-1:2]};
  assign start_quarter = {1'b0, start_len[TRN_PAC_LEN_W-1:2]};

  // Drift fraction at the start of pass 0 and of the next pass
  assign drift_first = (drift_hold_index == pass_start) ? drift_hold_frac : {TRN_PAC_DRIFT_W{1'b0}};
  assign drift_next = (drift_hold_index == next_start) ? drift_hold_frac : {TRN_PAC_DRIFT_W{1'b0}};

  trn_pac_slipq u_slipq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (seq_start | ~attempt),
      .push      (fe_slip_valid & (mode == TRN_MODE_COHERENT)),
      .push_index(fe_slip_index),
      .push_late (fe_slip_late),
      .pop       (slip_pop),
      .head_valid(slip_head_valid),
      .head_index(slip_head_index),
      .head_late (slip_head_late)
  );

  // Keep the strength of the detection at coherent start, for the preamble check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_strong <= 1'b0;
    end else if (seq_start) begin
      coh_strong <= 1'b0;
    end else if ((mode == TRN_MODE_SEARCH) && acq_coh_start && !seq_cir_hold) begin
      coh_strong <= acq_coh_strong;
    end
  end

  trn_pac_restart u_restart (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_start       (seq_start),
      .search          (mode == TRN_MODE_SEARCH),
      .step            (srch_step),
      .acq_srch_restart(acq_srch_restart),
      .acq_srch_origin (acq_srch_origin),
      .pass_end        (pass_end),
      .srch_first      (srch_first),
      .srch_restart    (srch_restart)
  );

  trn_pac_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_start      (seq_start),
      .seq_stop       (seq_stop),
      .ram_error      (ram_error),
      .expire_now     (expire_now),
      .false_now      (false_now),
      .undo_error     (undo_error),
      .undo_stop      (undo_stop),
      .mode           (mode),
      .start_quarter  (start_quarter),
      .coh_boundary   (coh_boundary),
      .sfd_found      (sfd_found),
      .test_last      (cur_test_last),
      .commit         (commit),
      .commit_taken   (commit_taken),
      .take_late      (take_late),
      .cur_par        (cur_par),
      .cur_wset       (cur_wset),
      .cur_shift      (cur_shift),
      .next_shift     (next_shift),
      .pass_drift     (pass_drift),
      .rmw_par_busy   (rmw_par_busy),
      .rmw_srch_sat   (rmw_srch_sat),
      .rmw_peak_tap   (rmw_peak_tap),
      .post_drain_done(post_drain_done),
      .post_sat       (post_sat),
      .sat_hit        (sat_hit),
      .next_count     (next_count),
      .next_set       (next_set),
      .peak           (peak),
      .peak_follows   (peak_follows),
      .base_shift     (base_shift),
      .pending_shift  (pending_shift),
      .ref_count      (ref_count),
      .read_set       (read_set),
      .port_set       (port_set),
      .rmw_keep       (rmw_keep),
      .rmw_keep_par   (rmw_keep_par),
      .pac_peak_tap   (pac_peak_tap),
      .pac_symbols    (pac_symbols),
      .pac_saturated  (pac_saturated),
      .pac_slips      (pac_slips),
      .pac_drift_sum  (pac_drift_sum)
  );

  // Shift of the SFD pass after its commit, without the slip taken at the test pass
  assign sfd_shift = base_shift;

  // Drop stale slips and the one taken at a boundary
  always @(*) begin
    slip_pop = 1'b0;
    if (mode == TRN_MODE_COHERENT) begin
      if (slip_stale) begin
        slip_pop = 1'b1;
      end else if (boundary && !sfd_found && slip_due) begin
        slip_pop = 1'b1;
      end
    end
  end

  // Attempt, pass boundaries and commits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt <= 1'b0;
      mode <= TRN_MODE_OFF;
      pass_start <= {TRN_INDEX_W{1'b0}};
      pass_end <= {TRN_INDEX_W{1'b0}};
      origin <= {TRN_INDEX_W{1'b0}};
      pass_time <= {TRN_TIME_W{1'b0}};
      pass_drift <= {TRN_PAC_DRIFT_W{1'b0}};
      pass_begun <= 1'b0;
      cur_par <= 1'b0;
      cur_read <= 1'b0;
      cur_rset <= 1'b0;
      cur_wset <= 1'b0;
      cur_shift <= 1'b0;
      cur_fwd <= 1'b0;
      cur_level <= 1'b0;
      cur_wait <= 1'b0;
      cur_test_last <= 1'b0;
      level_due <= 1'b0;
      erased_hit <= 1'b0;
      pass_count <= {TRN_PAC_PASS_W{1'b0}};
      tag_fold_run <= 1'b0;
      tag_fold_limit <= {TRN_INDEX_W{1'b0}};
      tag_fold_floor <= {TRN_INDEX_W{1'b0}};
      tag_end_index <= {TRN_INDEX_W{1'b0}};
      tag_scale_load <= 1'b0;
      tag_scale_value <= TRN_PAC_SCALE_ONE;
      rmw_scale_even <= TRN_PAC_SCALE_ONE;
      rmw_scale_odd <= TRN_PAC_SCALE_ONE;
      met_pass_start <= 1'b0;
      met_pass_par <= 1'b0;
      met_peak <= {TRN_POS_W{1'b0}};
    end else begin
      tag_scale_load <= 1'b0;
      met_pass_start <= 1'b0;

      if (seq_start) begin
        // Start the attempt in search
        attempt <= 1'b1;
        mode <= TRN_MODE_SEARCH;
        pass_start <= seq_arm_index + {21'd0, start_len};
        pass_end <= seq_arm_index + {20'd0, start_len, 1'b0};
        cur_par <= 1'b0;
        pass_begun <= 1'b0;
        pass_count <= {TRN_PAC_PASS_W{1'b0}};
        erased_hit <= 1'b0;
        cur_test_last <= 1'b0;
        tag_fold_run <= 1'b0;
      end else if (seq_stop) begin
        // End the attempt, a pass with reads still to decode does not commit
        attempt <= 1'b0;
        mode <= TRN_MODE_OFF;
        tag_fold_run <= 1'b0;
      end else if (ram_error) begin
        mode <= TRN_MODE_OFF;
        tag_fold_run <= 1'b0;
      end else if (expire_now || false_now) begin
        mode <= TRN_MODE_OFF;
        tag_fold_run <= 1'b0;
      end else begin
        // Coherent start
        if ((mode == TRN_MODE_SEARCH) && acq_coh_start && !seq_cir_hold) begin
          mode <= TRN_MODE_COHERENT;
          origin <= acq_coh_origin;
          pass_start <= acq_coh_origin;
          pass_end <= acq_coh_origin + {21'd0, pass_len};
          pass_begun <= 1'b0;
          cur_par <= 1'b0;
          cur_read <= 1'b0;
          cur_rset <= read_set;
          cur_wset <= ~read_set;
          cur_shift <= 1'b0;
          cur_fwd <= 1'b0;
          cur_level <= 1'b0;
          cur_wait <= 1'b0;
          level_due <= 1'b0;
          erased_hit <= 1'b0;
          pass_count <= {TRN_PAC_PASS_W{1'b0}};
          tag_scale_load <= 1'b1;
          tag_scale_value <= TRN_PAC_SCALE_ONE;
          tag_fold_run <= 1'b1;
          tag_fold_limit <= acq_coh_origin;
          tag_fold_floor <= acq_coh_origin - {21'd0, pass_len};
          tag_end_index <= acq_coh_origin + {21'd0, pass_len};
          met_pass_start <= 1'b1;
          met_pass_par <= 1'b0;
          met_peak <= quarter_tap;
        end

        // Tags folded during a pass erase it
        if ((mode == TRN_MODE_COHERENT) && tag_fold_hit) begin
          erased_hit <= 1'b1;
        end

        // Time base of tap 0 of pass 0
        if (first_begin) begin
          pass_begun <= 1'b1;
          pass_time  <= in_time + {32'd0, (pass_start[1:0] - in_index[1:0]), 6'd0};
          pass_drift <= drift_first;
        end

        // Search pass boundary
        if (srch_step) begin
          pass_start <= pass_end;
          pass_end <= pass_end + {21'd0, pass_len};
          cur_par <= ~cur_par;
        end

        // Coherent pass boundary
        if (coh_boundary && sfd_found && cur_test_last) begin
          // The last test pass ends, fold the tags up to its end
          mode <= TRN_MODE_FROZEN;
          tag_fold_limit <= pass_end - 1'b1;
        end else if (coh_boundary) begin
          pass_start <= next_start;
          pass_end <= next_start + {21'd0, pass_len};
          pass_time <= in_time + {32'd0, lead_lanes, 6'd0};
          pass_drift <= drift_next;
          pass_count <= (pass_count == {TRN_PAC_PASS_W{1'b1}}) ? pass_count : pass_count + 1'b1;
          cur_par <= ~cur_par;
          cur_read <= (next_count != {TRN_PAC_N_W{1'b0}});
          cur_rset <= next_set;
          cur_wset <= ~next_set;
          cur_shift <= next_shift;
          cur_fwd <= commit & cur_shift & ~next_shift;
          cur_level <= level_next;
          cur_wait <= 1'b0;
          cur_test_last <= sfd_found;
          level_due <= level_next;
          erased_hit <= 1'b0;
          tag_scale_load <= 1'b1;
          tag_scale_value <= next_scale;
          tag_fold_limit <= next_start;
          tag_fold_floor <= pass_start;
          tag_end_index <= next_start + {21'd0, pass_len};
          if (cur_par) begin
            rmw_scale_even <= next_scale;
          end else begin
            rmw_scale_odd <= next_scale;
          end
          met_pass_start <= 1'b1;
          met_pass_par <= ~cur_par;
          met_peak <= peak_follows ? rmw_peak_tap : peak;
        end

        // A level pass makes the running pass its wait pass
        if (level_hit) begin
          level_due <= 1'b0;
          cur_level <= 1'b0;
          cur_wait  <= 1'b1;
        end

        // Load the final scale for the rescale pass
        if (post_scale_load) begin
          if (cur_par) begin
            rmw_scale_even <= tag_scale;
          end else begin
            rmw_scale_odd <= tag_scale;
          end
        end

        // Leave the attempt once the CIR is final
        if (post_finish) begin
          mode <= TRN_MODE_OFF;
          tag_fold_run <= 1'b0;
        end

      end
    end
  end

  // Hold the last drift event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_hold_frac  <= {TRN_PAC_DRIFT_W{1'b0}};
      drift_hold_index <= {TRN_INDEX_W{1'b0}};
    end else if (fe_drift_valid) begin
      drift_hold_frac  <= fe_drift_frac;
      drift_hold_index <= fe_drift_index;
    end
  end

endmodule

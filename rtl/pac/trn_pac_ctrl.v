// Accumulator pass control

module trn_pac_ctrl (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    seq_arm_index,
    seq_cir_hold,
    pass_len,
    start_len,
    false_thr,
    in_index,
    in_time,
    in_i,
    in_q,
    in_mag,
    acq_coh_start,
    acq_coh_origin,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    tag_scale,
    tag_fold_hit,
    tag_fold_busy,
    tag_before_end,
    tag_clear,
    tag_fold_run,
    tag_fold_limit,
    tag_fold_floor,
    tag_end_index,
    tag_scale_load,
    tag_scale_value,
    met_dec_valid,
    met_dec_plus,
    met_res_valid,
    met_res_par,
    met_res_ratio,
    met_res_dec,
    met_trk_re,
    met_trk_im,
    met_pass_start,
    met_pass_par,
    met_peak,
    met_ref_count,
    rmw_active,
    rmw_ram_double,
    rmw_double_par,
    rmw_read_wait,
    rmw_par_busy,
    rmw_ram_single,
    rmw_srch_sat,
    rmw_pass_sat,
    rmw_peak_tap,
    rmw_peak_par,
    rmw_flush,
    rmw_keep,
    rmw_keep_par,
    rmw_scale_even,
    rmw_scale_odd,
    rmw_sat_clear,
    ld_s2,
    ly_s2,
    index_s2,
    sfd_declare,
    sfd_reject,
    sfd_expire,
    sfd_busy,
    sfd_clear,
    sfd_push,
    sfd_push_ratio,
    sfd_push_dec,
    sfd_push_erased,
    sfd_push_pass,
    port_double,
    port_single,
    read_set,
    port_set,
    dec_missing,
    pac_sfd,
    pac_sfd_index,
    pac_sfd_time,
    pac_done,
    pac_error,
    pac_error_code,
    pac_peak_tap,
    pac_symbols,
    pac_slip_pending,
    pac_saturated,
    pac_slips,
    pac_corrected,
    pac_reject,
    pac_freeze,
    pac_freeze_index,
    pac_trk_valid,
    pac_trk_re,
    pac_trk_im,
    pac_trk_index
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
  input wire [7:0] false_thr;
  input wire [TRN_INDEX_W-1:0] in_index;
  input wire [TRN_TIME_W-1:0] in_time;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_i;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_q;
  input wire [TRN_MAG_W*TRN_LANES-1:0] in_mag;
  input wire acq_coh_start;
  input wire [TRN_INDEX_W-1:0] acq_coh_origin;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  input wire [TRN_PAC_SCALE_W-1:0] tag_scale;
  input wire tag_fold_hit;
  input wire tag_fold_busy;
  input wire tag_before_end;
  output wire tag_clear;
  output reg tag_fold_run;
  output reg [TRN_INDEX_W-1:0] tag_fold_limit;
  output reg [TRN_INDEX_W-1:0] tag_fold_floor;
  output reg [TRN_INDEX_W-1:0] tag_end_index;
  output reg tag_scale_load;
  output reg [TRN_PAC_SCALE_W-1:0] tag_scale_value;
  input wire met_dec_valid;
  input wire met_dec_plus;
  input wire met_res_valid;
  input wire met_res_par;
  input wire [TRN_PAC_R_W-1:0] met_res_ratio;
  input wire [1:0] met_res_dec;
  input wire [TRN_INDEX_W-1:0] met_trk_re;
  input wire [TRN_INDEX_W-1:0] met_trk_im;
  output reg met_pass_start;
  output reg met_pass_par;
  output reg [TRN_POS_W-1:0] met_peak;
  output wire [TRN_PAC_N_W-1:0] met_ref_count;
  input wire rmw_active;
  input wire rmw_ram_double;
  input wire [1:0] rmw_double_par;
  input wire [1:0] rmw_read_wait;
  input wire [1:0] rmw_par_busy;
  input wire rmw_ram_single;
  input wire rmw_srch_sat;
  input wire [1:0] rmw_pass_sat;
  input wire [TRN_POS_W-1:0] rmw_peak_tap;
  // Only the bound checker compares the peak parity
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rmw_peak_par;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rmw_flush;
  output wire rmw_keep;
  output reg rmw_keep_par;
  output reg [TRN_PAC_SCALE_W-1:0] rmw_scale_even;
  output reg [TRN_PAC_SCALE_W-1:0] rmw_scale_odd;
  output reg [1:0] rmw_sat_clear;
  output reg [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  output reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  output reg [TRN_INDEX_W-1:0] index_s2;
  input wire sfd_declare;
  input wire sfd_reject;
  input wire sfd_expire;
  input wire sfd_busy;
  output wire sfd_clear;
  output reg sfd_push;
  output reg [TRN_PAC_R_W-1:0] sfd_push_ratio;
  output reg [1:0] sfd_push_dec;
  output reg sfd_push_erased;
  output reg [TRN_PAC_PASS_W-1:0] sfd_push_pass;
  input wire port_double;
  input wire port_single;
  output reg read_set;
  output wire port_set;
  output reg dec_missing;
  output reg pac_sfd;
  output reg [TRN_INDEX_W-1:0] pac_sfd_index;
  output reg [TRN_TIME_W-1:0] pac_sfd_time;
  output reg pac_done;
  output reg pac_error;
  output reg [TRN_CODE_W-1:0] pac_error_code;
  output reg [TRN_POS_W-1:0] pac_peak_tap;
  output reg [TRN_PAC_N_W-1:0] pac_symbols;
  output wire [1:0] pac_slip_pending;
  output reg pac_saturated;
  output reg [TRN_PAC_SLIPS_W-1:0] pac_slips;
  output wire pac_corrected;
  output reg pac_reject;
  output reg pac_freeze;
  output reg [TRN_INDEX_W-1:0] pac_freeze_index;
  output reg pac_trk_valid;
  output reg [TRN_INDEX_W-1:0] pac_trk_re;
  output reg [TRN_INDEX_W-1:0] pac_trk_im;
  output reg [TRN_INDEX_W-1:0] pac_trk_index;

  // Post-SFD steps
  localparam [2:0] POST_TEST = 3'd0;
  localparam [2:0] POST_FOLD = 3'd1;
  localparam [2:0] POST_ISSUE = 3'd2;
  localparam [2:0] POST_DRAIN = 3'd3;
  localparam [2:0] POST_IDLE = 3'd4;
  localparam [2:0] POST_FLUSH = 3'd5;

  localparam integer SAT_DELAY = 12;
  localparam [TRN_PAC_SLIPS_W-1:0] SLIPS_MAX = 8'sd127;
  localparam [TRN_PAC_SLIPS_W-1:0] SLIPS_MIN = -8'sd128;

  // Attempt and mode
  reg attempt;
  reg [1:0] mode;
  reg [2:0] post;
  reg error_sent;
  reg flush_hold;

  // Pass state
  reg [TRN_INDEX_W-1:0] pass_start;
  reg [TRN_INDEX_W-1:0] pass_end;
  reg [TRN_INDEX_W-1:0] origin;
  reg [TRN_TIME_W-1:0] pass_time;
  reg pass_begun;
  reg srch_first;
  reg cur_par;
  reg cur_read;
  reg cur_rset;
  reg cur_wset;
  reg cur_shift;
  reg cur_fwd;
  reg erased_hit;
  reg [TRN_PAC_PASS_W-1:0] pass_count;
  reg [TRN_PAC_N_W-1:0] ref_count;
  reg [TRN_POS_W-1:0] peak;
  reg pending_shift;
  reg sfd_found;
  reg freeze_sent;

  // Writes of the last commit still in flight
  reg keep_valid;

  // RAM error held back until the results of the pass before it are out
  reg error_wait;

  // State before the last pass boundary, restored when that pass read an uncorrectable word
  reg prev_read_set;
  reg [TRN_PAC_N_W-1:0] prev_count;
  reg [TRN_POS_W-1:0] prev_peak;
  reg prev_shift;
  reg [TRN_PAC_SLIPS_W-1:0] prev_slips;

  // Pass result waiting for its metric
  reg rec_valid;
  reg rec_test;
  reg rec_ref;
  reg rec_erased;
  reg rec_par;
  reg [TRN_PAC_PASS_W-1:0] rec_pass;
  reg [TRN_INDEX_W-1:0] rec_start;
  reg [TRN_INDEX_W-1:0] rec_end;
  reg [TRN_TIME_W-1:0] rec_time;

  // SFD candidate
  reg [TRN_INDEX_W-1:0] cand_start;
  reg [TRN_INDEX_W-1:0] cand_end;
  reg [TRN_TIME_W-1:0] cand_time;

  // Rescale issue
  reg [TRN_PAC_LEN_W-1:0] resc_tap;
  reg resc_par;

  // Saturation check after the last lane of a pass
  reg [SAT_DELAY-1:0] sat_valid_pipe;
  reg [SAT_DELAY-1:0] sat_commit_pipe;
  reg [SAT_DELAY-1:0] sat_par_pipe;

  // Slip queue
  wire slip_head_valid;
  wire [TRN_INDEX_W-1:0] slip_head_index;
  wire slip_head_late;
  reg slip_pop;

  // Stage 1 lane build
  reg [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s1;
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s1;
  reg [TRN_PAC_LD_W-1:0] lane_field;
  reg [TRN_INDEX_W-1:0] lane_v;
  reg [TRN_INDEX_W-1:0] lane_u;
  reg [TRN_POS_W-1:0] lane_tap;
  reg [TRN_PAC_LEN_W-1:0] resc_lane;
  integer lane_1;

  // Boundary decisions
  wire stream_mode;
  wire [TRN_INDEX_W-1:0] v_diff;
  wire [TRN_INDEX_W-1:0] u_diff;
  wire [TRN_INDEX_W-1:0] u_last;
  wire [TRN_INDEX_W-1:0] v_last;
  wire boundary;
  wire first_begin;
  wire test_end;
  wire [TRN_INDEX_W-1:0] slip_minus_end;
  wire [TRN_INDEX_W-1:0] slip_minus_origin;
  wire slip_stale;
  wire slip_due;
  wire has_ref;
  wire plus;
  wire erased_now;
  wire commit;
  wire take_late;
  wire take_early;
  wire shift_after_commit;
  wire next_shift;
  wire [TRN_INDEX_W-1:0] next_start;
  wire [TRN_PAC_N_W-1:0] next_count;
  wire next_set;
  wire [TRN_PAC_SCALE_W-1:0] next_scale;
  wire [1:0] lead_lanes;
  wire [TRN_POS_W-1:0] quarter_tap;
  wire [TRN_POS_W-1:0] start_quarter;
  wire peak_follows;

  // Result step
  wire step;
  wire signed [TRN_PAC_R_W-1:0] step_ratio;
  wire [1:0] step_dec;
  wire step_false;
  wire own_error;
  wire other_error;
  wire results_busy;
  wire ram_error;
  wire expire_now;
  wire false_now;
  wire undo_error;
  wire undo_stop;
  wire commit_taken;

  assign stream_mode = (mode == TRN_MODE_SEARCH) || (mode == TRN_MODE_COHERENT);
  assign v_diff = in_index - pass_start;
  assign u_diff = in_index - pass_end;
  assign u_last = u_diff + 32'd2;
  assign v_last = v_diff + 32'd2;
  assign boundary = stream_mode & ~u_last[TRN_INDEX_W-1];
  assign first_begin = (mode == TRN_MODE_COHERENT) & ~pass_begun & ~v_last[TRN_INDEX_W-1];
  assign test_end = boundary & (mode == TRN_MODE_COHERENT) & sfd_found;

  // Slip at the boundary
  assign slip_minus_end = slip_head_index - pass_end;
  assign slip_minus_origin = slip_head_index - origin;
  assign slip_stale = slip_head_valid & slip_minus_origin[TRN_INDEX_W-1];
  assign slip_due = slip_head_valid & ~slip_stale & slip_minus_end[TRN_INDEX_W-1];

  // Commit decision of the ending pass
  assign has_ref = cur_read;
  assign plus = has_ref ? (met_dec_valid & met_dec_plus) : 1'b1;
  assign erased_now = erased_hit | tag_before_end;
  assign commit = boundary & (mode == TRN_MODE_COHERENT) & ~sfd_found & plus & ~erased_now;
  assign shift_after_commit = commit ? 1'b0 : cur_shift;
  assign take_late = boundary & (mode == TRN_MODE_COHERENT) & ~sfd_found & slip_due & slip_head_late;
  assign take_early = boundary & (mode == TRN_MODE_COHERENT) & ~sfd_found & slip_due & ~slip_head_late;
  assign next_shift = shift_after_commit | take_early;
  assign next_start = pass_end + {31'd0, take_late};
  assign next_count = (commit && (ref_count != {TRN_PAC_N_W{1'b1}})) ? ref_count + 1'b1 : ref_count;
  assign next_set = commit ? cur_wset : read_set;
  assign next_scale = commit ? TRN_PAC_SCALE_ONE : tag_scale;
  assign lead_lanes = (pass_end[1:0] - in_index[1:0]) + {1'b0, take_late};

  // Hold the peak on the acquisition peak until four symbols are committed
  assign quarter_tap = {1'b0, pass_len[TRN_PAC_LEN_W-1:2]};
  assign start_quarter = {1'b0, start_len[TRN_PAC_LEN_W-1:2]};
  assign peak_follows = commit && (next_count >= TRN_PAC_PEAK_SYMBOLS);

  assign met_ref_count = ref_count;
  assign pac_slip_pending = {pending_shift, pending_shift};
  assign pac_corrected = rmw_ram_single | port_single;
  assign tag_clear = seq_start;
  assign sfd_clear = seq_start | ~attempt;
  assign rmw_flush = seq_start | seq_stop | flush_hold;
  assign rmw_keep = keep_valid & ~undo_stop;

  // Ports read the previous set until the last write of a new commit is done
  assign port_set = read_set ^ (keep_valid & rmw_par_busy[rmw_keep_par]);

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

  // Build the lanes of stage 1
  always @(*) begin
    ld_s1 = {(TRN_PAC_LD_W * TRN_LANES) {1'b0}};
    ly_s1 = {(TRN_PAC_LY_W * TRN_LANES) {1'b0}};
    for (lane_1 = 0; lane_1 < TRN_LANES; lane_1 = lane_1 + 1) begin
      lane_field = {TRN_PAC_LD_W{1'b0}};
      lane_v = v_diff + lane_1[TRN_INDEX_W-1:0];
      lane_u = u_diff + lane_1[TRN_INDEX_W-1:0];
      lane_tap = {TRN_POS_W{1'b0}};
      resc_lane = resc_tap + lane_1[TRN_PAC_LEN_W-1:0];
      if (stream_mode && !lane_v[TRN_INDEX_W-1] && lane_u[TRN_INDEX_W-1]) begin
        // Lane of the current pass
        lane_tap = lane_v[TRN_POS_W-1:0];
        lane_field[TRN_PAC_LD_V] = 1'b1;
        lane_field[TRN_PAC_LD_WR] = 1'b1;
        lane_field[TRN_PAC_LD_TAP+:TRN_POS_W] = lane_tap;
        lane_field[TRN_PAC_LD_PAR] = cur_par;
        if (mode == TRN_MODE_SEARCH) begin
          lane_field[TRN_PAC_LD_SRCH] = 1'b1;
          lane_field[TRN_PAC_LD_FIRST] = srch_first;
          lane_field[TRN_PAC_LD_RD] = ~srch_first;
          lane_field[TRN_PAC_LD_RSET] = ~read_set;
          lane_field[TRN_PAC_LD_WSET] = ~read_set;
          lane_field[TRN_PAC_LD_RPOS+:TRN_POS_W] = lane_tap;
        end else begin
          lane_field[TRN_PAC_LD_FWD] = cur_fwd & (lane_tap == {TRN_POS_W{1'b0}});
          lane_field[TRN_PAC_LD_RD] = cur_read & ~lane_field[TRN_PAC_LD_FWD];
          lane_field[TRN_PAC_LD_CAP] = cur_read;
          lane_field[TRN_PAC_LD_RSET] = cur_rset;
          lane_field[TRN_PAC_LD_WSET] = cur_wset;
          lane_field[TRN_PAC_LD_RPOS+:TRN_POS_W] = shifted(lane_tap, cur_shift);
        end
      end else if (stream_mode && !lane_u[TRN_INDEX_W-1] && !test_end &&
                   !(take_late && (lane_u[1:0] == 2'd0))) begin
        // Lane of the next pass
        lane_tap = lane_u[TRN_POS_W-1:0] - {9'd0, take_late};
        lane_field[TRN_PAC_LD_V] = 1'b1;
        lane_field[TRN_PAC_LD_WR] = 1'b1;
        lane_field[TRN_PAC_LD_TAP+:TRN_POS_W] = lane_tap;
        lane_field[TRN_PAC_LD_PAR] = ~cur_par;
        if (mode == TRN_MODE_SEARCH) begin
          lane_field[TRN_PAC_LD_SRCH] = 1'b1;
          lane_field[TRN_PAC_LD_RD] = 1'b1;
          lane_field[TRN_PAC_LD_RSET] = ~read_set;
          lane_field[TRN_PAC_LD_WSET] = ~read_set;
          lane_field[TRN_PAC_LD_RPOS+:TRN_POS_W] = lane_tap;
        end else begin
          lane_field[TRN_PAC_LD_FWD] = commit & cur_shift & ~next_shift & (lane_tap == {TRN_POS_W{1'b0}});
          lane_field[TRN_PAC_LD_RD] = (next_count != {TRN_PAC_N_W{1'b0}}) & ~lane_field[TRN_PAC_LD_FWD];
          lane_field[TRN_PAC_LD_CAP] = (next_count != {TRN_PAC_N_W{1'b0}});
          lane_field[TRN_PAC_LD_RSET] = next_set;
          lane_field[TRN_PAC_LD_WSET] = ~next_set;
          lane_field[TRN_PAC_LD_RPOS+:TRN_POS_W] = shifted(lane_tap, next_shift);
        end
      end else if ((mode == TRN_MODE_FROZEN) && (post == POST_ISSUE) && (resc_lane < pass_len)) begin
        // Lane of the rescale pass
        lane_tap = resc_lane[TRN_POS_W-1:0];
        lane_field[TRN_PAC_LD_V] = 1'b1;
        lane_field[TRN_PAC_LD_RD] = 1'b1;
        lane_field[TRN_PAC_LD_WR] = 1'b1;
        lane_field[TRN_PAC_LD_RESC] = 1'b1;
        lane_field[TRN_PAC_LD_TAP+:TRN_POS_W] = lane_tap;
        lane_field[TRN_PAC_LD_PAR] = resc_par;
        lane_field[TRN_PAC_LD_RSET] = read_set;
        lane_field[TRN_PAC_LD_WSET] = ~read_set;
        lane_field[TRN_PAC_LD_RPOS+:TRN_POS_W] = shifted(lane_tap, pending_shift);
      end
      ld_s1[TRN_PAC_LD_W*lane_1+:TRN_PAC_LD_W] = lane_field;
      if (lane_field[TRN_PAC_LD_V] && !lane_field[TRN_PAC_LD_RESC]) begin
        ly_s1[TRN_PAC_LY_W*lane_1+TRN_PAC_LY_I+:TRN_MF_W] = in_i[TRN_MF_W*lane_1+:TRN_MF_W];
        ly_s1[TRN_PAC_LY_W*lane_1+TRN_PAC_LY_Q+:TRN_MF_W] = in_q[TRN_MF_W*lane_1+:TRN_MF_W];
        ly_s1[TRN_PAC_LY_W*lane_1+TRN_PAC_LY_MAG+:TRN_MAG_W] = in_mag[TRN_MAG_W*lane_1+:TRN_MAG_W];
      end
    end
  end

  // Read position of a tap under the pending slip
  function automatic [TRN_POS_W-1:0] shifted;
    input [TRN_POS_W-1:0] tap;
    input shift;
    begin
      if (!shift) begin
        shifted = tap;
      end else if ({1'b0, tap} == pass_len - 1'b1) begin
        shifted = {TRN_POS_W{1'b0}};
      end else begin
        shifted = tap + 1'b1;
      end
    end
  endfunction

  // Register stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_s2 <= {(TRN_PAC_LD_W * TRN_LANES) {1'b0}};
      ly_s2 <= {(TRN_PAC_LY_W * TRN_LANES) {1'b0}};
      index_s2 <= {TRN_INDEX_W{1'b0}};
    end else begin
      ld_s2 <= rmw_flush ? {(TRN_PAC_LD_W * TRN_LANES) {1'b0}} : ld_s1;
      ly_s2 <= ly_s1;
      index_s2 <= in_index;
    end
  end

  // Result step of a pass once its metric is ready and every read of the pass is decoded
  assign step = rec_valid & ~rmw_read_wait[rec_par] &
      (~rec_ref | (met_res_valid & (met_res_par == rec_par)));
  assign step_ratio = rec_ref ? met_res_ratio : $signed(TRN_PAC_R_ONE);
  assign step_dec = rec_ref ? met_res_dec : TRN_TERN_PLUS;
  assign step_false = step & rec_test & ~rec_erased & (step_ratio > $signed({2'b00, false_thr}));

  // A read error of the ending pass cancels it, a later one waits for its results
  assign own_error = rec_valid & rmw_double_par[rec_par];
  assign other_error = (rmw_ram_double & ~own_error) | port_double;
  assign results_busy = rec_valid | sfd_push | sfd_busy;
  assign ram_error = attempt & ~error_sent &
      (own_error | ((other_error | error_wait) & ~results_busy));
  assign expire_now = attempt & ~error_sent & sfd_expire;
  assign false_now = attempt & ~error_sent & step_false;
  assign undo_error = own_error & ~rec_test;
  assign undo_stop = (seq_start | seq_stop) & rec_valid & ~rec_test & rmw_read_wait[rec_par];
  assign commit_taken = commit & ~seq_start & ~seq_stop & ~ram_error & ~expire_now & ~false_now;

  // Attempt, passes and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt <= 1'b0;
      mode <= TRN_MODE_OFF;
      post <= POST_IDLE;
      error_sent <= 1'b0;
      flush_hold <= 1'b0;
      pass_start <= {TRN_INDEX_W{1'b0}};
      pass_end <= {TRN_INDEX_W{1'b0}};
      origin <= {TRN_INDEX_W{1'b0}};
      pass_time <= {TRN_TIME_W{1'b0}};
      pass_begun <= 1'b0;
      srch_first <= 1'b0;
      cur_par <= 1'b0;
      cur_read <= 1'b0;
      cur_rset <= 1'b0;
      cur_wset <= 1'b0;
      cur_shift <= 1'b0;
      cur_fwd <= 1'b0;
      erased_hit <= 1'b0;
      pass_count <= {TRN_PAC_PASS_W{1'b0}};
      ref_count <= {TRN_PAC_N_W{1'b0}};
      peak <= {TRN_POS_W{1'b0}};
      pending_shift <= 1'b0;
      sfd_found <= 1'b0;
      freeze_sent <= 1'b0;
      read_set <= 1'b0;
      error_wait <= 1'b0;
      prev_read_set <= 1'b0;
      prev_count <= {TRN_PAC_N_W{1'b0}};
      prev_peak <= {TRN_POS_W{1'b0}};
      prev_shift <= 1'b0;
      prev_slips <= {TRN_PAC_SLIPS_W{1'b0}};
      rec_valid <= 1'b0;
      rec_test <= 1'b0;
      rec_ref <= 1'b0;
      rec_erased <= 1'b0;
      rec_par <= 1'b0;
      rec_pass <= {TRN_PAC_PASS_W{1'b0}};
      rec_start <= {TRN_INDEX_W{1'b0}};
      rec_end <= {TRN_INDEX_W{1'b0}};
      rec_time <= {TRN_TIME_W{1'b0}};
      cand_start <= {TRN_INDEX_W{1'b0}};
      cand_end <= {TRN_INDEX_W{1'b0}};
      cand_time <= {TRN_TIME_W{1'b0}};
      resc_tap <= {TRN_PAC_LEN_W{1'b0}};
      resc_par <= 1'b0;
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
      sfd_push <= 1'b0;
      sfd_push_ratio <= {TRN_PAC_R_W{1'b0}};
      sfd_push_dec <= 2'b00;
      sfd_push_erased <= 1'b0;
      sfd_push_pass <= {TRN_PAC_PASS_W{1'b0}};
      dec_missing <= 1'b0;
      pac_sfd <= 1'b0;
      pac_sfd_index <= {TRN_INDEX_W{1'b0}};
      pac_sfd_time <= {TRN_TIME_W{1'b0}};
      pac_done <= 1'b0;
      pac_error <= 1'b0;
      pac_error_code <= TRN_OK;
      pac_peak_tap <= {TRN_POS_W{1'b0}};
      pac_symbols <= {TRN_PAC_N_W{1'b0}};
      pac_saturated <= 1'b0;
      pac_slips <= {TRN_PAC_SLIPS_W{1'b0}};
      pac_reject <= 1'b0;
      pac_freeze <= 1'b0;
      pac_freeze_index <= {TRN_INDEX_W{1'b0}};
      pac_trk_valid <= 1'b0;
      pac_trk_re <= {TRN_INDEX_W{1'b0}};
      pac_trk_im <= {TRN_INDEX_W{1'b0}};
      pac_trk_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      tag_scale_load <= 1'b0;
      met_pass_start <= 1'b0;
      sfd_push <= 1'b0;
      dec_missing <= 1'b0;
      pac_sfd <= 1'b0;
      pac_done <= 1'b0;
      pac_error <= 1'b0;
      pac_reject <= 1'b0;
      pac_freeze <= 1'b0;
      pac_trk_valid <= 1'b0;
      flush_hold <= 1'b0;

      if (seq_start) begin
        // Start the attempt in search
        attempt <= 1'b1;
        mode <= TRN_MODE_SEARCH;
        post <= POST_IDLE;
        error_sent <= 1'b0;
        pass_start <= seq_arm_index + {21'd0, start_len};
        pass_end <= seq_arm_index + {20'd0, start_len, 1'b0};
        srch_first <= 1'b1;
        cur_par <= 1'b0;
        pass_begun <= 1'b0;
        pass_count <= {TRN_PAC_PASS_W{1'b0}};
        ref_count <= {TRN_PAC_N_W{1'b0}};
        peak <= start_quarter;
        pending_shift <= 1'b0;
        sfd_found <= 1'b0;
        freeze_sent <= 1'b0;
        rec_valid <= 1'b0;
        error_wait <= 1'b0;
        erased_hit <= 1'b0;
        tag_fold_run <= 1'b0;
        pac_peak_tap <= start_quarter;
        pac_symbols <= {TRN_PAC_N_W{1'b0}};
        pac_saturated <= 1'b0;
        pac_slips <= {TRN_PAC_SLIPS_W{1'b0}};
        pac_sfd_index <= {TRN_INDEX_W{1'b0}};
        pac_sfd_time <= {TRN_TIME_W{1'b0}};
        if (undo_stop) begin
          read_set <= prev_read_set;
        end
      end else if (seq_stop) begin
        // End the attempt, a pass with reads still to decode does not commit
        attempt <= 1'b0;
        mode <= TRN_MODE_OFF;
        post <= POST_IDLE;
        rec_valid <= 1'b0;
        error_wait <= 1'b0;
        tag_fold_run <= 1'b0;
        if (undo_stop) begin
          restore_boundary();
        end
      end else if (ram_error) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_RAM;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        mode <= TRN_MODE_OFF;
        rec_valid <= 1'b0;
        tag_fold_run <= 1'b0;
        flush_hold <= 1'b1;
        if (undo_error) begin
          restore_boundary();
        end
      end else if (expire_now) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_SFD_TIMEOUT;
        pac_reject <= sfd_reject;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        mode <= TRN_MODE_OFF;
        rec_valid <= 1'b0;
        tag_fold_run <= 1'b0;
        flush_hold <= 1'b1;
      end else if (false_now) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_FALSE_SFD;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        mode <= TRN_MODE_OFF;
        rec_valid <= 1'b0;
        tag_fold_run <= 1'b0;
        flush_hold <= 1'b1;
      end else begin
        // Hold a RAM error back while the results of the pass before it are due
        if (attempt && !error_sent && other_error) begin
          error_wait <= 1'b1;
        end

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
        end

        // Search pass boundary
        if (boundary && (mode == TRN_MODE_SEARCH) && !acq_coh_start) begin
          pass_start <= pass_end;
          pass_end <= pass_end + {21'd0, pass_len};
          srch_first <= 1'b0;
          cur_par <= ~cur_par;
        end

        // Coherent pass boundary
        if (boundary && (mode == TRN_MODE_COHERENT)) begin
          rec_valid <= 1'b1;
          rec_test <= sfd_found;
          rec_ref <= has_ref;
          rec_erased <= erased_now;
          rec_par <= cur_par;
          rec_pass <= pass_count;
          rec_start <= pass_start;
          rec_end <= pass_end;
          rec_time <= pass_time;
          dec_missing <= has_ref & ~met_dec_valid & ~sfd_found;
          if (sfd_found) begin
            // The test pass ends, fold the tags up to its end
            mode <= TRN_MODE_FROZEN;
            post <= POST_TEST;
            tag_fold_limit <= pass_end - 1'b1;
          end else begin
            pass_start <= next_start;
            pass_end <= next_start + {21'd0, pass_len};
            pass_time <= in_time + {32'd0, lead_lanes, 6'd0};
            pass_count <= (pass_count == {TRN_PAC_PASS_W{1'b1}}) ? pass_count : pass_count + 1'b1;
            cur_par <= ~cur_par;
            cur_read <= (next_count != {TRN_PAC_N_W{1'b0}});
            cur_rset <= next_set;
            cur_wset <= ~next_set;
            cur_shift <= next_shift;
            cur_fwd <= commit & cur_shift & ~next_shift;
            erased_hit <= 1'b0;
            prev_read_set <= read_set;
            prev_count <= ref_count;
            prev_peak <= peak;
            prev_shift <= pending_shift;
            prev_slips <= pac_slips;
            read_set <= next_set;
            ref_count <= next_count;
            pending_shift <= next_shift;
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
            met_pass_par   <= ~cur_par;
            if (peak_follows) begin
              peak <= rmw_peak_tap;
              met_peak <= rmw_peak_tap;
              pac_peak_tap <= rmw_peak_tap;
            end else begin
              met_peak <= peak;
            end
            if (commit) begin
              pac_symbols <= next_count;
            end
            if (commit && cur_shift && !take_late) begin
              pac_slips <= sat_slips(pac_slips, 1'b1);
            end else if (take_late && !(commit && cur_shift)) begin
              pac_slips <= sat_slips(pac_slips, 1'b0);
            end
          end
        end

        // Report the pass once its metric is in
        if (step) begin
          rec_valid <= 1'b0;
          if (rec_test) begin
            post <= POST_FOLD;
          end else begin
            if (rec_ref && !rec_erased && (step_dec != 2'b00)) begin
              pac_trk_valid <= 1'b1;
              pac_trk_re <= met_trk_re;
              pac_trk_im <= met_trk_im;
              pac_trk_index <= rec_end + TRN_EVENT_LEAD;
            end
            if (!freeze_sent && rec_ref && (rec_erased || (step_dec != TRN_TERN_PLUS))) begin
              freeze_sent <= 1'b1;
              pac_freeze <= 1'b1;
              pac_freeze_index <= rec_end + TRN_EVENT_LEAD;
            end
            if (!sfd_found) begin
              sfd_push <= 1'b1;
              sfd_push_ratio <= step_ratio;
              sfd_push_dec <= step_dec;
              sfd_push_erased <= rec_erased;
              sfd_push_pass <= rec_pass;
              cand_start <= rec_start;
              cand_end <= rec_end;
              cand_time <= rec_time;
            end
          end
        end

        // SFD found
        if (attempt && !error_sent && !sfd_found && sfd_declare) begin
          sfd_found <= 1'b1;
          pac_sfd <= 1'b1;
          pac_sfd_index <= cand_start;
          pac_sfd_time <= cand_time;
          if (!freeze_sent) begin
            freeze_sent <= 1'b1;
            pac_freeze <= 1'b1;
            pac_freeze_index <= cand_end + TRN_EVENT_LEAD;
          end
        end
        if (attempt && !error_sent && sfd_reject) begin
          pac_reject <= 1'b1;
        end

        // Finish the CIR after the test pass
        if (mode == TRN_MODE_FROZEN) begin
          case (post)
            POST_FOLD: begin
              if (!tag_fold_busy && !tag_scale_load) begin
                if ((tag_scale != TRN_PAC_SCALE_ONE) || pending_shift) begin
                  // Wait for the last writes of the test pass, which would meet the first
                  // rescale reads in the same banks
                  if (!rmw_active) begin
                    post <= POST_ISSUE;
                    resc_tap <= {TRN_PAC_LEN_W{1'b0}};
                    resc_par <= ~cur_par;
                    if (cur_par) begin
                      rmw_scale_even <= tag_scale;
                    end else begin
                      rmw_scale_odd <= tag_scale;
                    end
                  end
                end else begin
                  // Drop the test pass writes so that the banks are free from pac_done on
                  post <= POST_FLUSH;
                  flush_hold <= 1'b1;
                end
              end
            end
            POST_FLUSH: begin
              post <= POST_IDLE;
              mode <= TRN_MODE_OFF;
              tag_fold_run <= 1'b0;
              pac_done <= 1'b1;
            end
            POST_ISSUE: begin
              resc_tap <= resc_tap + 11'd3;
              if (resc_tap + 11'd3 >= pass_len) begin
                post <= POST_DRAIN;
              end
            end
            POST_DRAIN: begin
              if (!rmw_active && (sat_valid_pipe == {SAT_DELAY{1'b0}})) begin
                post <= POST_IDLE;
                mode <= TRN_MODE_OFF;
                tag_fold_run <= 1'b0;
                read_set <= ~read_set;
                if (ref_count >= TRN_PAC_PEAK_SYMBOLS) begin
                  peak <= rmw_peak_tap;
                  pac_peak_tap <= rmw_peak_tap;
                end
                pending_shift <= 1'b0;
                if (pending_shift) begin
                  pac_slips <= sat_slips(pac_slips, 1'b1);
                end
                if (rmw_pass_sat[resc_par]) begin
                  pac_saturated <= 1'b1;
                end
                pac_done <= 1'b1;
              end
            end
            default: begin
            end
          endcase
        end

        // Search saturation and committed saturation
        if (rmw_srch_sat && (mode == TRN_MODE_SEARCH)) begin
          pac_saturated <= 1'b1;
        end
        if (sat_valid_pipe[SAT_DELAY-1] && sat_commit_pipe[SAT_DELAY-1] &&
            rmw_pass_sat[sat_par_pipe[SAT_DELAY-1]]) begin
          pac_saturated <= 1'b1;
        end
      end
    end
  end

  // Step the net slip count
  function automatic [TRN_PAC_SLIPS_W-1:0] sat_slips;
    input [TRN_PAC_SLIPS_W-1:0] count;
    input down;
    begin
      if (down) begin
        sat_slips = (count == SLIPS_MIN) ? count : count - 1'b1;
      end else begin
        sat_slips = (count == SLIPS_MAX) ? count : count + 1'b1;
      end
    end
  endfunction

  // Return to the state before the last pass boundary
  task restore_boundary;
    begin
      read_set <= prev_read_set;
      ref_count <= prev_count;
      pac_symbols <= prev_count;
      peak <= prev_peak;
      pac_peak_tap <= prev_peak;
      pending_shift <= prev_shift;
      pac_slips <= prev_slips;
    end
  endtask

  // Keep the writes of a committed pass through a flush until its last lane is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid   <= 1'b0;
      rmw_keep_par <= 1'b0;
    end else if (undo_stop || (ram_error && undo_error)) begin
      keep_valid <= 1'b0;
    end else if (commit_taken) begin
      keep_valid   <= 1'b1;
      rmw_keep_par <= cur_par;
    end else if (!rmw_par_busy[rmw_keep_par]) begin
      keep_valid <= 1'b0;
    end
  end

  // Check each pass's saturation once its last lane has passed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_valid_pipe <= {SAT_DELAY{1'b0}};
      sat_commit_pipe <= {SAT_DELAY{1'b0}};
      sat_par_pipe <= {SAT_DELAY{1'b0}};
      rmw_sat_clear <= 2'b00;
    end else begin
      sat_valid_pipe  <= {sat_valid_pipe[SAT_DELAY-2:0], boundary & (mode == TRN_MODE_COHERENT)};
      sat_commit_pipe <= {sat_commit_pipe[SAT_DELAY-2:0], commit_taken};
      if (seq_start || undo_stop || (ram_error && undo_error)) begin
        sat_commit_pipe <= {SAT_DELAY{1'b0}};
      end
      sat_par_pipe  <= {sat_par_pipe[SAT_DELAY-2:0], cur_par};
      rmw_sat_clear <= 2'b00;
      if (sat_valid_pipe[SAT_DELAY-1]) begin
        rmw_sat_clear[sat_par_pipe[SAT_DELAY-1]] <= 1'b1;
      end
      if ((mode == TRN_MODE_FROZEN) && (post == POST_FOLD) && !tag_fold_busy && !tag_scale_load) begin
        rmw_sat_clear[~cur_par] <= 1'b1;
      end
    end
  end

endmodule

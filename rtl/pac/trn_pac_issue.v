// Accumulator lane issue

module trn_pac_issue (
    clk,
    rst_n,
    pass_len,
    in_index,
    in_i,
    in_q,
    in_mag,
    mode,
    stream_mode,
    v_diff,
    u_diff,
    test_end,
    take_late,
    commit,
    next_shift,
    next_count,
    next_set,
    srch_first,
    srch_restart,
    read_set,
    pending_shift,
    cur_par,
    cur_read,
    cur_rset,
    cur_wset,
    cur_shift,
    cur_fwd,
    post_issue,
    resc_tap,
    resc_par,
    rmw_flush,
    ld_s2,
    ly_s2,
    index_s2
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  input wire [TRN_INDEX_W-1:0] in_index;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_i;
  input wire [TRN_MF_W*TRN_LANES-1:0] in_q;
  input wire [TRN_MAG_W*TRN_LANES-1:0] in_mag;
  input wire [TRN_MODE_W-1:0] mode;
  input wire stream_mode;
  input wire [TRN_INDEX_W-1:0] v_diff;
  input wire [TRN_INDEX_W-1:0] u_diff;
  input wire test_end;
  input wire take_late;
  input wire commit;
  input wire next_shift;
  input wire [TRN_PAC_N_W-1:0] next_count;
  input wire next_set;
  input wire srch_first;
  input wire srch_restart;
  input wire read_set;
  input wire pending_shift;
  input wire cur_par;
  input wire cur_read;
  input wire cur_rset;
  input wire cur_wset;
  input wire cur_shift;
  input wire cur_fwd;
  input wire post_issue;
  input wire [TRN_PAC_LEN_W-1:0] resc_tap;
  input wire resc_par;
  input wire rmw_flush;
  output reg [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  output reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  output reg [TRN_INDEX_W-1:0] index_s2;

  // Stage 1 lane build
  reg [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s1;
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s1;
  reg [TRN_PAC_LD_W-1:0] lane_field;
  reg [TRN_INDEX_W-1:0] lane_v;
  reg [TRN_INDEX_W-1:0] lane_u;
  reg [TRN_POS_W-1:0] lane_tap;
  reg [TRN_PAC_LEN_W-1:0] resc_lane;
  integer lane_1;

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
          lane_field[TRN_PAC_LD_FIRST] = srch_restart;
          lane_field[TRN_PAC_LD_RD] = ~srch_restart;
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
      end else if (post_issue && (resc_lane < pass_len)) begin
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

endmodule

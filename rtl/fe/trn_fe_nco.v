// Front-end NCO

module trn_fe_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire        active,
    input  wire [31:0] start_index,
    input  wire [23:0] start_freq,
    input  wire        load_valid,
    input  wire [23:0] load_freq,
    input  wire [31:0] load_index,
    input  wire        upd_valid,
    input  wire [31:0] upd_index,
    input  wire [23:0] upd_phase,
    input  wire [23:0] upd_freq,
    input  wire [31:0] index_s3,
    output reg  [47:0] angle_s4,
    output reg  [71:0] freq_s4,
    output reg  [ 2:0] load_s4,
    output reg  [23:0] freq_target
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer PW = TRN_PHASE_W;
  localparam integer DEPTH = TRN_FE_TRK_DEPTH;

  // Select m times a word, with 3 times the word given
  function automatic [PW-1:0] times;
    input [PW-1:0] word;
    input [PW-1:0] word3;
    input [1:0] m;
    begin
      case (m)
        2'd0: times = {PW{1'b0}};
        2'd1: times = word;
        2'd2: times = {word[PW-2:0], 1'b0};
        default: times = word3;
      endcase
    end
  endfunction

  // Measure events from lane 0 of the next NCO cycle
  wire [31:0] diff_base = index_s3 + 32'd6;

  // Hold the pending load
  reg ld_valid;
  reg [31:0] ld_diff;
  reg [PW-1:0] ld_freq;
  reg [PW-1:0] ld_freq3;
  reg ld_acq;

  wire ld_hit = ld_valid && !start && !stop && ($signed(ld_diff) < 32'sd3);
  wire [1:0] ld_lane = ld_diff[31] ? 2'd0 : ld_diff[1:0];
  wire ld_take = active && load_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      ld_diff  <= 32'd0;
      ld_freq  <= {PW{1'b0}};
      ld_freq3 <= {PW{1'b0}};
      ld_acq   <= 1'b0;
    end else if (start) begin
      ld_valid <= 1'b1;
      ld_diff  <= start_index - diff_base;
      ld_freq  <= start_freq;
      ld_freq3 <= start_freq + {start_freq[PW-2:0], 1'b0};
      ld_acq   <= 1'b0;
    end else if (stop) begin
      ld_valid <= 1'b0;
    end else if (ld_take) begin
      ld_valid <= 1'b1;
      ld_diff  <= load_index - diff_base;
      ld_freq  <= load_freq;
      ld_freq3 <= load_freq + {load_freq[PW-2:0], 1'b0};
      ld_acq   <= 1'b1;
    end else begin
      if (ld_hit) ld_valid <= 1'b0;
      ld_diff <= ld_diff - 32'd3;
    end
  end

  // Queue tracking updates, oldest in entry 0
  reg [DEPTH-1:0] trk_valid;
  reg [DEPTH*32-1:0] trk_diff;
  reg [DEPTH*PW-1:0] trk_dp;
  reg [DEPTH*PW-1:0] trk_df;
  reg [DEPTH*PW-1:0] trk_df3;

  wire trk_hit = trk_valid[0] && !start && !stop && ($signed(trk_diff[31:0]) < 32'sd3);
  wire [1:0] trk_lane = trk_diff[31] ? 2'd0 : trk_diff[1:0];
  wire trk_push = upd_valid && active && !start && !stop;

  // Pop the head, push into the first free entry
  wire [DEPTH-1:0] kept = trk_hit ? {1'b0, trk_valid[DEPTH-1:1]} : trk_valid;
  wire [DEPTH-1:0] push_at = trk_push ? (~kept & (kept + {{(DEPTH - 1) {1'b0}}, 1'b1}))
      : {DEPTH{1'b0}};
  wire [PW-1:0] upd_freq3 = upd_freq + {upd_freq[PW-2:0], 1'b0};

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [  31:0] next_diff;
      wire [PW-1:0] next_dp;
      wire [PW-1:0] next_df;
      wire [PW-1:0] next_df3;
      if (entry < DEPTH - 1) begin : g_shift
        assign next_diff = trk_hit ? trk_diff[(entry+1)*32+:32] : trk_diff[entry*32+:32];
        assign next_dp   = trk_hit ? trk_dp[(entry+1)*PW+:PW] : trk_dp[entry*PW+:PW];
        assign next_df   = trk_hit ? trk_df[(entry+1)*PW+:PW] : trk_df[entry*PW+:PW];
        assign next_df3  = trk_hit ? trk_df3[(entry+1)*PW+:PW] : trk_df3[entry*PW+:PW];
      end else begin : g_last
        assign next_diff = trk_diff[entry*32+:32];
        assign next_dp   = trk_dp[entry*PW+:PW];
        assign next_df   = trk_df[entry*PW+:PW];
        assign next_df3  = trk_df3[entry*PW+:PW];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_valid[entry] <= 1'b0;
          trk_diff[entry*32+:32] <= 32'd0;
          trk_dp[entry*PW+:PW] <= {PW{1'b0}};
          trk_df[entry*PW+:PW] <= {PW{1'b0}};
          trk_df3[entry*PW+:PW] <= {PW{1'b0}};
        end else if (start || stop) begin
          trk_valid[entry] <= 1'b0;
        end else if (push_at[entry]) begin
          trk_valid[entry] <= 1'b1;
          trk_diff[entry*32+:32] <= upd_index - diff_base;
          trk_dp[entry*PW+:PW] <= upd_phase;
          trk_df[entry*PW+:PW] <= upd_freq;
          trk_df3[entry*PW+:PW] <= upd_freq3;
        end else begin
          trk_valid[entry] <= kept[entry];
          trk_diff[entry*32+:32] <= next_diff - 32'd3;
          trk_dp[entry*PW+:PW] <= next_dp;
          trk_df[entry*PW+:PW] <= next_df;
          trk_df3[entry*PW+:PW] <= next_df3;
        end
      end
    end
  endgenerate

  // Follow the frequency of every event taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freq_target <= {PW{1'b0}};
    else if (start) freq_target <= start_freq;
    else if (!stop) begin
      if (ld_take) freq_target <= load_freq + (trk_push ? upd_freq : {PW{1'b0}});
      else if (trk_push) freq_target <= freq_target + upd_freq;
    end
  end

  // Plan the events of the next cycle per lane, lane 3 being the next lane 0
  reg [3:0] plan_load;
  reg [4*PW-1:0] plan_corr;
  reg [4*PW-1:0] plan_fadd;
  reg [PW-1:0] plan_fadd3;
  reg [PW-1:0] plan_fl;
  reg [PW-1:0] plan_fl3;
  reg [2:0] plan_acq;

  reg [3:0] next_load;
  reg [4*PW-1:0] next_corr;
  reg [4*PW-1:0] next_fadd;
  reg [PW-1:0] next_fadd3;
  reg [2:0] next_acq;
  reg load_here;
  reg trk_here;
  reg [1:0] span;
  reg [PW-1:0] load_part;
  reg [PW-1:0] trk_part;
  integer lane;
  always @* begin
    next_fadd3 = {PW{1'b0}};
    next_acq   = 3'd0;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      load_here = ld_hit && ({1'b0, ld_lane} <= lane[2:0]);
      trk_here = trk_hit && ({1'b0, trk_lane} <= lane[2:0]) && !(ld_hit && trk_lane < ld_lane && load_here);
      span = lane[1:0] - ld_lane;
      load_part = load_here ? times(ld_freq, ld_freq3, span) : {PW{1'b0}};
      span = lane[1:0] - trk_lane;
      trk_part = trk_here ? trk_dp[0+:PW] + times(trk_df[0+:PW], trk_df3[0+:PW], span) : {PW{1'b0}};
      next_load[lane] = load_here;
      next_corr[lane*PW+:PW] = load_part + trk_part;
      next_fadd[lane*PW+:PW] = trk_here ? trk_df[0+:PW] : {PW{1'b0}};
      if (lane == 3) next_fadd3 = trk_here ? trk_df3[0+:PW] : {PW{1'b0}};
      else next_acq[lane] = ld_hit && ld_acq && (ld_lane == lane[1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_load  <= 4'd0;
      plan_corr  <= {4 * PW{1'b0}};
      plan_fadd  <= {4 * PW{1'b0}};
      plan_fadd3 <= {PW{1'b0}};
      plan_fl    <= {PW{1'b0}};
      plan_fl3   <= {PW{1'b0}};
      plan_acq   <= 3'd0;
    end else begin
      plan_load  <= next_load;
      plan_corr  <= next_corr;
      plan_fadd  <= next_fadd;
      plan_fadd3 <= next_fadd3;
      plan_fl    <= ld_freq;
      plan_fl3   <= ld_freq3;
      plan_acq   <= next_acq;
    end
  end

  // Compute phase and frequency of each lane
  reg [PW-1:0] nco_phase;
  reg [PW-1:0] nco_freq;
  reg [PW-1:0] nco_freq3;

  // Pass on only the top 16 phase bits of the lanes, the CORDIC angle
  /* verilator lint_off UNUSEDSIGNAL */
  reg [4*PW-1:0] lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4*PW-1:0] lane_freq;
  reg [PW-1:0] base;
  integer out_lane;
  always @* begin
    for (out_lane = 0; out_lane < 4; out_lane = out_lane + 1) begin
      base = plan_load[out_lane] ? {PW{1'b0}} :
          nco_phase + times(nco_freq, nco_freq3, out_lane[1:0]);
      lane_phase[out_lane*PW+:PW] = base + plan_corr[out_lane*PW+:PW];
      lane_freq[out_lane*PW+:PW] = (plan_load[out_lane] ? plan_fl : nco_freq) + plan_fadd[out_lane*PW+:PW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= {PW{1'b0}};
      nco_freq  <= {PW{1'b0}};
      nco_freq3 <= {PW{1'b0}};
      angle_s4  <= 48'd0;
      freq_s4   <= {3 * PW{1'b0}};
      load_s4   <= 3'd0;
    end else begin
      nco_phase <= lane_phase[3*PW+:PW];
      nco_freq  <= lane_freq[3*PW+:PW];
      nco_freq3 <= (plan_load[3] ? plan_fl3 : nco_freq3) + plan_fadd3;
      angle_s4  <= {lane_phase[2*PW+8+:16], lane_phase[PW+8+:16], lane_phase[8+:16]};
      freq_s4   <= lane_freq[0+:3*PW];
      load_s4   <= plan_acq;
    end
  end

endmodule

// Front-end sample drift accumulator

module trn_fe_drift (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire        active,
    input  wire        drift_en,
    input  wire [15:0] ratio,
    input  wire [71:0] freq_s4,
    input  wire [ 2:0] load_s4,
    input  wire [31:0] index_s7,
    input  wire        coh_start,
    input  wire [31:0] coh_origin,
    input  wire [11:0] period,
    output wire        slip_valid_s8,
    output wire        slip_late_s8,
    output wire [ 1:0] slip_lane_s8,
    output reg         slip_valid_s12,
    output reg         slip_late_s12,
    output reg  [31:0] slip_index_s12,
    output wire        frac_valid_s12,
    output wire [15:0] frac_s12,
    output wire [31:0] frac_index_s12
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer FW = TRN_FREQ_W;
  localparam integer PW = FW + 9;
  localparam integer RW = TRN_FE_RATE_LIMIT_LOG2 + 2;
  localparam integer SW = RW + 2;
  localparam integer DW = TRN_FE_DRIFT_W;
  localparam signed [RW-1:0] RATE_MAX = {2'b00, {(RW - 2) {1'b1}}};
  localparam signed [RW-1:0] RATE_MIN = {2'b11, {(RW - 2) {1'b0}}};

  wire run = active && drift_en && !start && !stop;

  // Multiply by each ratio byte, s5
  wire [3*PW-1:0] prod_lo_next;
  wire [3*PW-1:0] prod_hi_next;
  reg [3*PW-1:0] prod_lo_s5;
  reg [3*PW-1:0] prod_hi_s5;
  reg [2:0] load_s5;

  genvar product_lane;
  generate
    for (
        product_lane = 0; product_lane < TRN_LANES; product_lane = product_lane + 1
    ) begin : g_product
      assign prod_lo_next[product_lane*PW+:PW] = $signed(
          freq_s4[product_lane*FW+:FW]
      ) * $signed(
          {1'b0, ratio[7:0]}
      );
      assign prod_hi_next[product_lane*PW+:PW] = $signed(
          freq_s4[product_lane*FW+:FW]
      ) * $signed(
          {1'b0, ratio[15:8]}
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_lo_s5 <= {3 * PW{1'b0}};
      prod_hi_s5 <= {3 * PW{1'b0}};
      load_s5    <= 3'd0;
    end else begin
      prod_lo_s5 <= prod_lo_next;
      prod_hi_s5 <= prod_hi_next;
      load_s5    <= load_s4;
    end
  end

  // Sum and saturate the rate, s6
  reg signed [PW+8:0] rate_full;
  reg [3*RW-1:0] rate_next;
  reg [3*RW-1:0] rate_s6;
  reg [2:0] load_s6;
  integer lane;
  always @* begin
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      rate_full = {{9{prod_lo_s5[lane*PW+PW-1]}}, prod_lo_s5[lane*PW+:PW]} +
          {prod_hi_s5[lane*PW+PW-1], prod_hi_s5[lane*PW+:PW], 8'd0};
      if (rate_full > $signed({{(PW + 9 - RW) {1'b0}}, RATE_MAX}))
        rate_next[lane*RW+:RW] = RATE_MAX;
      else if (rate_full < $signed({{(PW + 9 - RW) {1'b1}}, RATE_MIN}))
        rate_next[lane*RW+:RW] = RATE_MIN;
      else rate_next[lane*RW+:RW] = rate_full[RW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_s6 <= {3 * RW{1'b0}};
      load_s6 <= 3'd0;
    end else begin
      rate_s6 <= rate_next;
      load_s6 <= load_s5;
    end
  end

  // Sum the lanes since the last load, s7
  reg started;
  reg [SW-1:0] eff0;
  reg [SW-1:0] eff1;
  reg [SW-1:0] eff2;
  reg [3*SW-1:0] sum_s7;
  reg [2:0] zero_s7;
  always @* begin
    eff0 = (run && started && !load_s6[0]) ? {{2{rate_s6[RW-1]}}, rate_s6[0+:RW]} : {SW{1'b0}};
    eff1 = (run && (started || load_s6[0]) && !load_s6[1]) ?
        {{2{rate_s6[2*RW-1]}}, rate_s6[RW+:RW]} : {SW{1'b0}};
    eff2 = (run && (started || load_s6[0] || load_s6[1]) && !load_s6[2]) ?
        {{2{rate_s6[3*RW-1]}}, rate_s6[2*RW+:RW]} : {SW{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      sum_s7  <= {3 * SW{1'b0}};
      zero_s7 <= 3'd0;
    end else begin
      if (!run) started <= 1'b0;
      else if (load_s6 != 3'd0) started <= 1'b1;
      sum_s7[0+:SW]  <= eff0;
      sum_s7[SW+:SW] <= load_s6[1] ? {SW{1'b0}} : eff0 + eff1;
      if (load_s6[2]) sum_s7[2*SW+:SW] <= {SW{1'b0}};
      else if (load_s6[1]) sum_s7[2*SW+:SW] <= eff2;
      else sum_s7[2*SW+:SW] <= eff0 + eff1 + eff2;
      zero_s7 <= {|load_s6, |load_s6[1:0], load_s6[0]};
    end
  end

  // Accumulate and detect slips, s7 to s8
  reg [DW-1:0] drift;
  reg [3*DW-1:0] cand;
  reg [2:0] late_lane;
  reg [2:0] early_lane;
  integer cand_lane;
  always @* begin
    for (cand_lane = 0; cand_lane < TRN_LANES; cand_lane = cand_lane + 1) begin
      cand[cand_lane*DW+:DW] = (zero_s7[cand_lane] ? {DW{1'b0}} : drift) -
          {{(DW - SW) {sum_s7[cand_lane*SW+SW-1]}}, sum_s7[cand_lane*SW+:SW]};
      late_lane[cand_lane] = !cand[cand_lane*DW+DW-1] && (cand[cand_lane*DW+DW-4+:3] >= 3'd3);
      early_lane[cand_lane] = cand[cand_lane*DW+DW-1] && (cand[cand_lane*DW+DW-4+:3] < 3'd5);
    end
  end

  wire [2:0] crossed = late_lane | early_lane;
  wire [1:0] first = crossed[0] ? 2'd0 : crossed[1] ? 2'd1 : 2'd2;
  wire first_late = late_lane[first];
  wire [DW-1:0] wrap = first_late ? {2'b11, {(DW - 2) {1'b0}}} : {2'b01, {(DW - 2) {1'b0}}};
  wire wrap_last = (crossed != 3'd0) && !zero_s7[2];

  reg slip_valid_r8;
  reg slip_late_r8;
  reg [31:0] slip_index_s8;
  reg [3:0] slip_valid_pipe;
  reg [3:0] slip_late_pipe;
  reg [127:0] slip_index_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift           <= {DW{1'b0}};
      slip_valid_r8   <= 1'b0;
      slip_late_r8    <= 1'b0;
      slip_index_s8   <= 32'd0;
      slip_valid_pipe <= 4'd0;
      slip_late_pipe  <= 4'd0;
      slip_index_pipe <= 128'd0;
    end else begin
      if (!run) drift <= {DW{1'b0}};
      else drift <= cand[2*DW+:DW] + (wrap_last ? wrap : {DW{1'b0}});
      slip_valid_r8   <= run && (crossed != 3'd0);
      slip_late_r8    <= first_late;
      slip_index_s8   <= index_s7 + {30'd0, first};
      slip_valid_pipe <= {slip_valid_pipe[2:0], slip_valid_s8};
      slip_late_pipe  <= {slip_late_pipe[2:0], slip_late_r8};
      slip_index_pipe <= {slip_index_pipe[95:0], slip_index_s8};
    end
  end

  // Take the fraction of each lane, wraps included
  localparam integer FRW = TRN_FE_FRAC_W;
  localparam integer FRLSB = DW - FRW;
  localparam [FRW-1:0] FRAC_ONE = {2'b01, {(FRW - 2) {1'b0}}};

  reg [3*FRW-1:0] frac_next;
  integer frac_lane;
  always @* begin
    for (frac_lane = 0; frac_lane < TRN_LANES; frac_lane = frac_lane + 1) begin
      frac_next[frac_lane*FRW+:FRW] = cand[frac_lane*DW+FRLSB+:FRW];
      if (!run) frac_next[frac_lane*FRW+:FRW] = {FRW{1'b0}};
      else if ((crossed != 3'd0) && (first <= frac_lane[1:0]))
        frac_next[frac_lane*FRW+:FRW] = frac_next[frac_lane*FRW+:FRW] +
            (first_late ? -FRAC_ONE : FRAC_ONE);
    end
  end

  reg [3*FRW-1:0] frac_s8;
  reg [FRW-1:0] frac_before_s8;
  reg [1:0] slip_lane_r8;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_s8        <= {3 * FRW{1'b0}};
      frac_before_s8 <= {FRW{1'b0}};
      slip_lane_r8   <= 2'd0;
    end else begin
      frac_s8        <= frac_next;
      frac_before_s8 <= run ? frac_s8[2*FRW+:FRW] : {FRW{1'b0}};
      slip_lane_r8   <= first;
    end
  end

  // Give the slip of the cycle at s8 to the phase capture
  assign slip_valid_s8 = slip_valid_r8 && run;
  assign slip_late_s8  = slip_late_r8;
  assign slip_lane_s8  = slip_lane_r8;

  // Follow the pass starts of the accumulator, s8
  reg pass_on;
  reg pass_started;
  reg pass_emit;
  reg [31:0] pass_next;
  reg [31:0] pass_diff;
  reg [1:0] wait_count;
  reg [1:0] wait_late;

  wire pass_here = pass_on && (pass_diff < 32'd3);
  wire [1:0] pass_lane = pass_diff[1:0];
  wire slip_here = slip_valid_s8;
  wire       slip_counted = slip_here && (pass_started ||
      (pass_here && pass_emit && slip_lane_s8 >= pass_lane));
  wire slip_before = slip_here && (slip_lane_s8 < pass_lane);
  wire boundary = pass_here && !pass_emit;
  wire take_wait = boundary && (wait_count != 2'd0);
  wire take_new = boundary && !take_wait && slip_counted && slip_before;
  wire take_late = take_wait ? wait_late[0] : (take_new && slip_late_s8);
  wire [2:0] emit_lane = {1'b0, pass_lane} + {2'b00, boundary && take_late};
  wire emit_after = (emit_lane == 3'd3);
  wire emit_now = pass_here && (pass_emit || !emit_after);
  wire emit_next = boundary && emit_after;
  wire slip_queued = slip_counted && !take_new;

  reg [FRW-1:0] emit_frac;
  always @* begin
    case (emit_lane[1:0])
      2'd0: emit_frac = frac_before_s8;
      2'd1: emit_frac = frac_s8[0+:FRW];
      default: emit_frac = frac_s8[FRW+:FRW];
    endcase
  end

  // Form both candidates of the next start ahead, so no adder sits behind the slip decision
  reg [31:0] pass_next_late;
  reg [31:0] start_plain;
  reg [31:0] start_late;
  wire late_now = boundary && take_late;
  wire [31:0] boundary_index = late_now ? pass_next_late : pass_next;
  reg deferred;
  wire [31:0] following = (late_now || deferred) ? start_late : start_plain;

  reg frac_valid_s9;
  reg [FRW-1:0] frac_s9;
  reg [31:0] frac_index_s9;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_on       <= 1'b0;
      pass_started  <= 1'b0;
      pass_emit     <= 1'b0;
      pass_next     <= 32'd0;
      pass_diff     <= 32'd0;
      deferred      <= 1'b0;
      wait_count    <= 2'd0;
      wait_late     <= 2'd0;
      frac_valid_s9 <= 1'b0;
      frac_s9       <= {FRW{1'b0}};
      frac_index_s9 <= 32'd0;
    end else if (start || stop) begin
      pass_on       <= 1'b0;
      pass_started  <= 1'b0;
      wait_count    <= 2'd0;
      frac_valid_s9 <= 1'b0;
    end else if (coh_start && active && !pass_on) begin
      pass_on       <= 1'b1;
      deferred      <= 1'b0;
      pass_emit     <= 1'b1;
      pass_next     <= coh_origin;
      pass_diff     <= coh_origin - index_s7;
      frac_valid_s9 <= 1'b0;
    end else begin
      frac_valid_s9 <= emit_now;
      frac_s9       <= emit_frac;
      frac_index_s9 <= boundary_index;
      if (emit_now) begin
        pass_started <= 1'b1;
        pass_emit    <= 1'b0;
        deferred     <= 1'b0;
        pass_next    <= following;
        pass_diff    <= {30'd0, emit_lane[1:0]} + {20'd0, period} - 32'd3;
      end else if (emit_next) begin
        pass_emit <= 1'b1;
        deferred  <= 1'b1;
        pass_next <= boundary_index;
        pass_diff <= 32'd0;
      end else begin
        pass_diff <= pass_diff - 32'd3;
      end

      // Queue the slips that wait for a later boundary
      if (take_wait) begin
        wait_late <= {1'b0, wait_late[1]};
        if (slip_queued) begin
          if (wait_count == 2'd2) wait_late[1] <= slip_late_s8;
          else wait_late[0] <= slip_late_s8;
        end else begin
          wait_count <= wait_count - 2'd1;
        end
      end else if (slip_queued && wait_count != 2'd2) begin
        wait_count <= wait_count + 2'd1;
        wait_late[wait_count[0]] <= slip_late_s8;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_next_late <= 32'd0;
      start_plain    <= 32'd0;
      start_late     <= 32'd0;
    end else begin
      pass_next_late <= pass_next + 32'd1;
      start_plain    <= pass_next + {20'd0, period};
      start_late     <= pass_next + {20'd0, period} + 32'd1;
    end
  end

  // Carry the fraction beside its sample
  reg [2:0] frac_valid_pipe;
  reg [3*FRW-1:0] frac_pipe;
  reg [95:0] frac_index_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_valid_pipe <= 3'd0;
      frac_pipe       <= {3 * FRW{1'b0}};
      frac_index_pipe <= 96'd0;
    end else begin
      frac_valid_pipe <= {frac_valid_pipe[1:0], frac_valid_s9 && !start && !stop};
      frac_pipe       <= {frac_pipe[2*FRW-1:0], frac_s9};
      frac_index_pipe <= {frac_index_pipe[63:0], frac_index_s9};
    end
  end

  assign frac_valid_s12 = frac_valid_pipe[2] && active && !stop;
  assign frac_s12 = frac_pipe[3*FRW-1-:FRW];
  assign frac_index_s12 = frac_index_pipe[95:64];

  // Send the slip beside its sample
  always @* begin
    slip_valid_s12 = slip_valid_pipe[3] && run;
    slip_late_s12  = slip_late_pipe[3];
    slip_index_s12 = slip_index_pipe[127:96];
  end

endmodule

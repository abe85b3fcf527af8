// Symbol metric and decision

module trn_pac_metric (
    clk,
    rst_n,
    flush,
    pass_start,
    pass_par,
    peak_tap,
    ref_count,
    plus_thr,
    cap_valid,
    cap_tap,
    cap_par,
    cap_cs,
    cap_y,
    dec_valid,
    dec_plus,
    res_valid,
    res_par,
    res_ratio,
    res_dec,
    trk_re,
    trk_im
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire pass_start;
  input wire pass_par;
  input wire [TRN_POS_W-1:0] peak_tap;
  input wire [TRN_PAC_N_W-1:0] ref_count;
  input wire [7:0] plus_thr;
  input wire [TRN_LANES-1:0] cap_valid;
  input wire [TRN_POS_W*TRN_LANES-1:0] cap_tap;
  input wire [TRN_LANES-1:0] cap_par;
  input wire [TRN_CIR_DATA_W*TRN_LANES-1:0] cap_cs;
  input wire [2*TRN_MF_W*TRN_LANES-1:0] cap_y;
  output reg dec_valid;
  output reg dec_plus;
  output reg res_valid;
  output reg res_par;
  output reg signed [TRN_PAC_R_W-1:0] res_ratio;
  output reg [1:0] res_dec;
  output reg signed [TRN_INDEX_W-1:0] trk_re;
  output reg signed [TRN_INDEX_W-1:0] trk_im;

  localparam integer ENTRY_W = TRN_CIR_DATA_W + 2 * TRN_MF_W;
  localparam integer HALF_W = 14;
  localparam integer PP_W = TRN_MF_W + HALF_W + 1;
  localparam integer SQ_W = 2 * HALF_W + 1;
  localparam integer TERM_W = TRN_PAC_M_W;
  localparam integer LAST_STEP_I = TRN_PAC_MET_TAPS - 1;
  localparam [2:0] LAST_STEP = LAST_STEP_I[2:0];
  localparam [5:0] TRK_BITS = TRN_PAC_TRK_BITS[5:0];

  // Capture buffer
  reg [ENTRY_W-1:0] entry[0:TRN_PAC_MET_TAPS-1];
  reg [TRN_PAC_MET_TAPS-1:0] entry_mask;
  reg cur_par;
  reg started;
  reg [TRN_POS_W-1:0] window_lo;
  integer lane_0;
  integer lane_2;
  integer slot_2;

  // Multiply-accumulate sequence
  reg [2:0] step;
  reg step_run;
  reg a_valid;
  reg b1_valid;
  reg b2_valid;
  reg c_last_a;
  reg c_last_b1;
  reg c_last_b2;
  reg mac_done;
  reg [TRN_PAC_N_W-1:0] snap_count;
  reg [8:0] snap_thr;
  reg snap_par;

  reg signed [PP_W-1:0] p_ii_hi;
  reg signed [PP_W-1:0] p_ii_lo;
  reg signed [PP_W-1:0] p_qq_hi;
  reg signed [PP_W-1:0] p_qq_lo;
  reg signed [PP_W-1:0] p_qi_hi;
  reg signed [PP_W-1:0] p_qi_lo;
  reg signed [PP_W-1:0] p_iq_hi;
  reg signed [PP_W-1:0] p_iq_lo;
  reg signed [SQ_W-1:0] s_i_hh;
  reg signed [SQ_W-1:0] s_i_hl;
  reg signed [SQ_W-1:0] s_i_ll;
  reg signed [SQ_W-1:0] s_q_hh;
  reg signed [SQ_W-1:0] s_q_hl;
  reg signed [SQ_W-1:0] s_q_ll;

  reg signed [PP_W:0] re_hi;
  reg signed [PP_W:0] re_lo;
  reg signed [PP_W:0] im_hi;
  reg signed [PP_W:0] im_lo;
  reg signed [SQ_W:0] e_hh;
  reg signed [SQ_W:0] e_hl;
  reg signed [SQ_W:0] e_ll;

  reg signed [TERM_W-1:0] re_term;
  reg signed [TERM_W-1:0] im_term;
  reg [TRN_PAC_E_W-1:0] e_term;

  reg signed [TRN_PAC_M_W-1:0] m_re;
  reg signed [TRN_PAC_M_W-1:0] m_im;
  reg [TRN_PAC_E_W-1:0] e_c;

  // Decision stages
  reg d1_valid;
  reg d2_valid;
  reg d1_neg;
  reg d2_neg;
  reg [31:0] x_part0;
  reg [31:0] x_part1;
  reg [31:0] x_part2;
  reg [24:0] e_part0;
  reg [24:0] e_part1;
  reg [24:0] e_part2;
  reg [18:0] e_part3;
  reg [TRN_PAC_X_W-1:0] x_num;
  reg [TRN_PAC_X_W-1:0] e_cmp;
  reg [TRN_PAC_E_W-1:0] e_d1;
  reg [TRN_PAC_E_W-1:0] e_d2;
  reg signed [TRN_PAC_M_W-1:0] m_re_d1;
  reg signed [TRN_PAC_M_W-1:0] m_im_d1;
  reg signed [TRN_PAC_M_W-1:0] m_re_d2;
  reg signed [TRN_PAC_M_W-1:0] m_im_d2;
  reg [TRN_PAC_M_W-1:0] m_abs;

  // Tracking vector stages
  reg t1_valid;
  reg signed [TRN_PAC_M_W:0] v_re;
  reg signed [TRN_PAC_M_W:0] v_im;
  reg [5:0] v_shift;
  reg [TRN_PAC_M_W:0] v_or;
  reg [5:0] v_bits;
  integer bit_index;

  wire div_done;
  wire signed [TRN_PAC_R_W-1:0] div_ratio;
  reg div_start;

  wire [ENTRY_W-1:0] cur_entry;
  wire signed [TRN_MF_W-1:0] y_i;
  wire signed [TRN_MF_W-1:0] y_q;
  wire [TRN_CIR_W-1:0] c_i;
  wire [TRN_CIR_W-1:0] c_q;
  wire signed [HALF_W-1:0] c_i_hi;
  wire signed [HALF_W:0] c_i_lo;
  wire signed [HALF_W-1:0] c_q_hi;
  wire signed [HALF_W:0] c_q_lo;

  // Locate each lane in the metric window
  wire [TRN_POS_W*TRN_LANES-1:0] lane_offset;
  wire [TRN_LANES-1:0] lane_hit;
  reg [TRN_PAC_MET_TAPS-1:0] mask_next;
  genvar gl;
  generate
    for (gl = 0; gl < TRN_LANES; gl = gl + 1) begin : g_hit
      assign lane_offset[TRN_POS_W*gl+:TRN_POS_W] = cap_tap[TRN_POS_W*gl+:TRN_POS_W] - window_lo;
      assign lane_hit[gl] = cap_valid[gl] & (cap_par[gl] == cur_par) &
          (lane_offset[TRN_POS_W*gl+:TRN_POS_W] < TRN_PAC_MET_TAPS[TRN_POS_W-1:0]);
    end
  endgenerate

  always @(*) begin
    mask_next = entry_mask;
    for (lane_0 = 0; lane_0 < TRN_LANES; lane_0 = lane_0 + 1) begin
      if (lane_hit[lane_0]) begin
        mask_next[lane_offset[TRN_POS_W*lane_0+:3]] = 1'b1;
      end
    end
  end

  // Store the five metric taps of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_mask <= {TRN_PAC_MET_TAPS{1'b0}};
      cur_par <= 1'b0;
      window_lo <= {TRN_POS_W{1'b0}};
    end else if (flush) begin
      entry_mask <= {TRN_PAC_MET_TAPS{1'b0}};
    end else if (pass_start) begin
      entry_mask <= {TRN_PAC_MET_TAPS{1'b0}};
      cur_par <= pass_par;
      window_lo <= peak_tap - 10'd2;
    end else begin
      entry_mask <= mask_next;
    end
  end

  always @(posedge clk) begin
    for (lane_2 = 0; lane_2 < TRN_LANES; lane_2 = lane_2 + 1) begin
      for (slot_2 = 0; slot_2 < TRN_PAC_MET_TAPS; slot_2 = slot_2 + 1) begin
        if (lane_hit[lane_2] && (lane_offset[TRN_POS_W*lane_2+:3] == slot_2[2:0])) begin
          entry[slot_2] <= {
            cap_y[2*TRN_MF_W*lane_2+:2*TRN_MF_W], cap_cs[TRN_CIR_DATA_W*lane_2+:TRN_CIR_DATA_W]
          };
        end
      end
    end
  end

  // Step through the entries once all five are in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      step <= 3'd0;
      step_run <= 1'b0;
      snap_count <= {TRN_PAC_N_W{1'b0}};
      snap_thr <= 9'd0;
      snap_par <= 1'b0;
    end else if (flush || pass_start) begin
      started  <= 1'b0;
      step_run <= 1'b0;
    end else if (!started && (mask_next == {TRN_PAC_MET_TAPS{1'b1}})) begin
      started <= 1'b1;
      step_run <= 1'b1;
      step <= 3'd0;
      snap_count <= ref_count;
      snap_thr <= {1'b0, plus_thr} + 9'd1;
      snap_par <= cur_par;
    end else if (step_run) begin
      if (step == LAST_STEP) begin
        step_run <= 1'b0;
      end
      step <= step + 3'd1;
    end
  end

  assign cur_entry = entry[step];
  assign c_i = cur_entry[TRN_CIR_W-1:0];
  assign c_q = cur_entry[TRN_CIR_DATA_W-1:TRN_CIR_W];
  assign y_i = cur_entry[TRN_CIR_DATA_W+TRN_MF_W-1:TRN_CIR_DATA_W];
  assign y_q = cur_entry[ENTRY_W-1:TRN_CIR_DATA_W+TRN_MF_W];
  assign c_i_hi = c_i[TRN_CIR_W-1:HALF_W];
  assign c_i_lo = {1'b0, c_i[HALF_W-1:0]};
  assign c_q_hi = c_q[TRN_CIR_W-1:HALF_W];
  assign c_q_lo = {1'b0, c_q[HALF_W-1:0]};

  // Form the partial products of one entry
  always @(posedge clk) begin
    p_ii_hi <= y_i * c_i_hi;
    p_ii_lo <= y_i * c_i_lo;
    p_qq_hi <= y_q * c_q_hi;
    p_qq_lo <= y_q * c_q_lo;
    p_qi_hi <= y_q * c_i_hi;
    p_qi_lo <= y_q * c_i_lo;
    p_iq_hi <= y_i * c_q_hi;
    p_iq_lo <= y_i * c_q_lo;
    s_i_hh  <= c_i_hi * c_i_hi;
    s_i_hl  <= c_i_hi * c_i_lo;
    s_i_ll  <= c_i_lo * c_i_lo;
    s_q_hh  <= c_q_hi * c_q_hi;
    s_q_hl  <= c_q_hi * c_q_lo;
    s_q_ll  <= c_q_lo * c_q_lo;
  end

  // Pair the partial products
  always @(posedge clk) begin
    re_hi <= p_ii_hi + p_qq_hi;
    re_lo <= p_ii_lo + p_qq_lo;
    im_hi <= p_qi_hi - p_iq_hi;
    im_lo <= p_qi_lo - p_iq_lo;
    e_hh  <= s_i_hh + s_q_hh;
    e_hl  <= s_i_hl + s_q_hl;
    e_ll  <= s_i_ll + s_q_ll;
  end

  // Sign-extend the square terms, the cross term can be negative
  wire signed [TRN_PAC_E_W-1:0] e_sum;
  assign e_sum = ({{(TRN_PAC_E_W - SQ_W - 1) {e_hh[SQ_W]}}, e_hh} <<< (2 * HALF_W)) +
      ({{(TRN_PAC_E_W - SQ_W - 1) {e_hl[SQ_W]}}, e_hl} <<< (HALF_W + 1)) +
      {{(TRN_PAC_E_W - SQ_W - 1) {e_ll[SQ_W]}}, e_ll};

  // Form the terms of one tap
  always @(posedge clk) begin
    re_term <= ({{(TERM_W - PP_W - 1) {re_hi[PP_W]}}, re_hi} <<< HALF_W) +
        {{(TERM_W - PP_W - 1) {re_lo[PP_W]}}, re_lo};
    im_term <= ({{(TERM_W - PP_W - 1) {im_hi[PP_W]}}, im_hi} <<< HALF_W) +
        {{(TERM_W - PP_W - 1) {im_lo[PP_W]}}, im_lo};
    e_term <= e_sum[TRN_PAC_E_W-1:0];
  end

  // Accumulate the five taps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b1_valid <= 1'b0;
      b2_valid <= 1'b0;
      c_last_a <= 1'b0;
      c_last_b1 <= 1'b0;
      c_last_b2 <= 1'b0;
      mac_done <= 1'b0;
      m_re <= {TRN_PAC_M_W{1'b0}};
      m_im <= {TRN_PAC_M_W{1'b0}};
      e_c <= {TRN_PAC_E_W{1'b0}};
    end else begin
      a_valid   <= step_run & ~flush;
      c_last_a  <= step_run & (step == LAST_STEP);
      b1_valid  <= a_valid & ~flush;
      c_last_b1 <= c_last_a;
      b2_valid  <= b1_valid & ~flush;
      c_last_b2 <= c_last_b1;
      mac_done  <= b2_valid & c_last_b2 & ~flush;
      if (!started) begin
        m_re <= {TRN_PAC_M_W{1'b0}};
        m_im <= {TRN_PAC_M_W{1'b0}};
        e_c  <= {TRN_PAC_E_W{1'b0}};
      end else if (b2_valid) begin
        m_re <= m_re + re_term;
        m_im <= m_im + im_term;
        e_c  <= e_c + e_term;
      end
    end
  end

  // Scale both sides of the decision
  always @(*) begin
    m_abs = m_re[TRN_PAC_M_W-1] ? -m_re : m_re;
  end

  always @(posedge clk) begin
    x_part0 <= m_abs[15:0] * snap_count;
    x_part1 <= m_abs[31:16] * snap_count;
    x_part2 <= m_abs[47:32] * snap_count;
    e_part0 <= e_c[15:0] * snap_thr;
    e_part1 <= e_c[31:16] * snap_thr;
    e_part2 <= e_c[47:32] * snap_thr;
    e_part3 <= e_c[57:48] * snap_thr;
    e_d1 <= e_c;
    m_re_d1 <= m_re;
    m_im_d1 <= m_im;
    d1_neg <= m_re[TRN_PAC_M_W-1];
  end

  always @(posedge clk) begin
    x_num <= ({40'd0, x_part2} << 40) + ({40'd0, x_part1} << 24) + ({40'd0, x_part0} << 8);
    e_cmp <= ({53'd0, e_part3} << 48) + ({47'd0, e_part2} << 32) + ({47'd0, e_part1} << 16) + {47'd0, e_part0};
    e_d2 <= e_d1;
    m_re_d2 <= m_re_d1;
    m_im_d2 <= m_im_d1;
    d2_neg <= d1_neg;
  end

  // Decide the symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid  <= 1'b0;
      d2_valid  <= 1'b0;
      dec_valid <= 1'b0;
      dec_plus  <= 1'b0;
      div_start <= 1'b0;
      res_dec   <= 2'b00;
      res_par   <= 1'b0;
    end else begin
      d1_valid  <= mac_done & ~flush;
      d2_valid  <= d1_valid & ~flush;
      div_start <= d2_valid & ~flush;
      if (flush || pass_start) begin
        dec_valid <= 1'b0;
      end else if (d2_valid) begin
        dec_valid <= 1'b1;
        dec_plus  <= ~d2_neg & (e_d2 != {TRN_PAC_E_W{1'b0}}) & (x_num >= e_cmp);
      end
      if (d2_valid) begin
        res_par <= snap_par;
        if (e_d2 == {TRN_PAC_E_W{1'b0}} || x_num < e_cmp) begin
          res_dec <= 2'b00;
        end else if (d2_neg) begin
          res_dec <= 2'b11;
        end else begin
          res_dec <= 2'b01;
        end
      end
    end
  end

  // Keep the numerator for the divider
  reg [TRN_PAC_X_W-1:0] div_num;
  reg [TRN_PAC_E_W-1:0] div_den;
  reg div_neg;
  always @(posedge clk) begin
    if (d2_valid) begin
      div_num <= x_num;
      div_den <= e_d2;
      div_neg <= d2_neg;
    end
  end

  trn_pac_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (div_start),
      .num     (div_num),
      .den     (div_den),
      .negative(div_neg),
      .done    (div_done),
      .ratio   (div_ratio)
  );

  // Orient the error vector by the decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      v_re <= {(TRN_PAC_M_W + 1) {1'b0}};
      v_im <= {(TRN_PAC_M_W + 1) {1'b0}};
    end else begin
      t1_valid <= d2_valid & ~flush;
      if (d2_valid) begin
        if (d2_neg) begin
          v_re <= -{m_re_d2[TRN_PAC_M_W-1], m_re_d2};
          v_im <= -{m_im_d2[TRN_PAC_M_W-1], m_im_d2};
        end else begin
          v_re <= {m_re_d2[TRN_PAC_M_W-1], m_re_d2};
          v_im <= {m_im_d2[TRN_PAC_M_W-1], m_im_d2};
        end
      end
    end
  end

  // Find the normalising shift
  always @(*) begin
    v_or   = (v_re[TRN_PAC_M_W] ? -v_re : v_re) | (v_im[TRN_PAC_M_W] ? -v_im : v_im);
    v_bits = 6'd0;
    for (bit_index = 0; bit_index <= TRN_PAC_M_W; bit_index = bit_index + 1) begin
      if (v_or[bit_index]) begin
        v_bits = bit_index[5:0] + 6'd1;
      end
    end
    v_shift = (v_bits > TRK_BITS) ? (v_bits - TRK_BITS) : 6'd0;
  end

  // The normalised vector fits in the low 32 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TRN_PAC_M_W:0] v_re_shift;
  wire signed [TRN_PAC_M_W:0] v_im_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  assign v_re_shift = v_re >>> v_shift;
  assign v_im_shift = v_im >>> v_shift;

  // Shift the vector into 32 bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_re <= {TRN_INDEX_W{1'b0}};
      trk_im <= {TRN_INDEX_W{1'b0}};
    end else if (t1_valid) begin
      trk_re <= v_re_shift[TRN_INDEX_W-1:0];
      trk_im <= v_im_shift[TRN_INDEX_W-1:0];
    end
  end

  // Publish the ratio
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_ratio <= {TRN_PAC_R_W{1'b0}};
    end else if (flush || d2_valid) begin
      res_valid <= 1'b0;
    end else if (div_done) begin
      res_valid <= 1'b1;
      res_ratio <= div_ratio;
    end
  end

endmodule

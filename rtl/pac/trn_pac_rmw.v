// Read-modify-write pipeline

module trn_pac_rmw (
    clk,
    rst_n,
    flush,
    keep,
    keep_par,
    pass_len,
    leak_shift,
    scale_even,
    scale_odd,
    sat_clear,
    ld_s2,
    ly_s2,
    bank_data,
    bank_single,
    bank_double,
    lane_rd,
    lane_rd_bank,
    lane_rd_addr,
    lane_wr,
    lane_wr_bank,
    lane_wr_addr,
    lane_wr_data,
    active,
    ram_double,
    double_par,
    read_wait,
    par_busy,
    ram_single,
    srch_sat,
    pass_sat,
    cap_valid,
    cap_tap,
    cap_par,
    cap_cs,
    cap_y,
    peak_tap,
    peak_par,
    pac_srch_valid,
    pac_srch_sum,
    pac_srch_pos,
    pac_srch_index,
    srch_index_s2
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire keep;
  input wire keep_par;
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  input wire [2:0] leak_shift;
  input wire [TRN_PAC_SCALE_W-1:0] scale_even;
  input wire [TRN_PAC_SCALE_W-1:0] scale_odd;
  input wire [1:0] sat_clear;
  input wire [TRN_PAC_LD_W*TRN_LANES-1:0] ld_s2;
  input wire [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s2;
  input wire [TRN_CIR_DATA_W*TRN_BANKS-1:0] bank_data;
  input wire [TRN_BANKS-1:0] bank_single;
  input wire [TRN_BANKS-1:0] bank_double;
  output reg [TRN_LANES-1:0] lane_rd;
  output reg [3*TRN_LANES-1:0] lane_rd_bank;
  output reg [TRN_BANK_AW*TRN_LANES-1:0] lane_rd_addr;
  output reg [TRN_LANES-1:0] lane_wr;
  output reg [3*TRN_LANES-1:0] lane_wr_bank;
  output reg [TRN_BANK_AW*TRN_LANES-1:0] lane_wr_addr;
  output reg [TRN_RAM_W*TRN_LANES-1:0] lane_wr_data;
  output wire active;
  output reg ram_double;
  output reg [1:0] double_par;
  output reg [1:0] read_wait;
  output reg [1:0] par_busy;
  output reg ram_single;
  output reg srch_sat;
  output wire [1:0] pass_sat;
  output reg [TRN_LANES-1:0] cap_valid;
  output reg [TRN_POS_W*TRN_LANES-1:0] cap_tap;
  output reg [TRN_LANES-1:0] cap_par;
  output reg [TRN_CIR_DATA_W*TRN_LANES-1:0] cap_cs;
  output reg [2*TRN_MF_W*TRN_LANES-1:0] cap_y;
  output wire [TRN_POS_W-1:0] peak_tap;
  output wire peak_par;
  output reg [TRN_LANES-1:0] pac_srch_valid;
  output reg [TRN_ESUM_W*TRN_LANES-1:0] pac_srch_sum;
  output reg [TRN_POS_W*TRN_LANES-1:0] pac_srch_pos;
  output reg [TRN_INDEX_W-1:0] pac_srch_index;
  input wire [TRN_INDEX_W-1:0] srch_index_s2;

  localparam integer FIRST_STAGE = 2;
  localparam integer WRITE_STAGE = FIRST_STAGE + TRN_RMW_LAT;
  localparam integer STAGES = WRITE_STAGE - FIRST_STAGE;

  // Descriptor of every lane at every stage, stage 2 first
  reg [TRN_PAC_LD_W*TRN_LANES-1:0] ld_pipe[0:STAGES-1];
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s3;
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s4;
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s5;
  reg [TRN_PAC_LY_W*TRN_LANES-1:0] ly_s6;
  reg [TRN_INDEX_W-1:0] index_pipe[0:7];
  reg [TRN_CIR_DATA_W*TRN_LANES-1:0] c_s6;
  reg [TRN_LANES-1:0] single_s6;
  reg [TRN_LANES-1:0] double_s6;
  reg [TRN_CIR_DATA_W-1:0] tap0_word;
  reg [TRN_RAM_W*TRN_LANES-1:0] code_pipe[0:4];
  reg [1:0] sat_acc;

  wire [TRN_CIR_DATA_W*TRN_LANES-1:0] new_s9;
  wire [TRN_LANES-1:0] sat_s9;
  wire [TRN_RAM_W*TRN_LANES-1:0] code_s9;
  wire [TRN_CIR_W*TRN_LANES-1:0] cs_i_s8;
  wire [TRN_CIR_W*TRN_LANES-1:0] cs_q_s8;
  wire [TRN_MF_W*TRN_LANES-1:0] y_i_s8;
  wire [TRN_MF_W*TRN_LANES-1:0] y_q_s8;
  wire [TRN_LANES-1:0] peak_valid;
  wire [TRN_POS_W*TRN_LANES-1:0] peak_lane_tap;
  wire [TRN_LANES-1:0] peak_lane_par;

  reg [TRN_LANES-1:0] valid_any;
  reg [1:0] double_now;
  reg [1:0] wait_now;
  reg [1:0] busy_now;
  integer stage_0;
  integer stage_1;
  integer stage_7;
  integer stage_11;
  integer lane_0;
  integer lane_2;
  integer lane_3;
  integer lane_4;
  integer lane_6;
  integer lane_8;
  integer lane_9;
  integer lane_10;
  integer lane_12;
  integer stage_12;
  genvar gl;
  wire [TRN_LANES*STAGES-1:0] stage_valid;
  wire [TRN_LANES-1:0] s2_valid;
  genvar gs;

  // Shift the descriptors, a flush clears every valid bit but those of the kept pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage_0 = 0; stage_0 < STAGES; stage_0 = stage_0 + 1) begin
        ld_pipe[stage_0] <= {(TRN_PAC_LD_W * TRN_LANES) {1'b0}};
      end
    end else begin
      ld_pipe[0] <= ld_s2;
      for (stage_0 = 1; stage_0 < STAGES; stage_0 = stage_0 + 1) begin
        ld_pipe[stage_0] <= ld_pipe[stage_0-1];
      end
      if (flush) begin
        for (lane_0 = 0; lane_0 < TRN_LANES; lane_0 = lane_0 + 1) begin
          if (!lane_kept(ld_s2, lane_0)) begin
            ld_pipe[0][TRN_PAC_LD_W*lane_0+TRN_PAC_LD_V] <= 1'b0;
          end
          for (stage_0 = 1; stage_0 < STAGES; stage_0 = stage_0 + 1) begin
            if (!lane_kept(ld_pipe[stage_0-1], lane_0)) begin
              ld_pipe[stage_0][TRN_PAC_LD_W*lane_0+TRN_PAC_LD_V] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Carry the outputs and indices beside the reads
  always @(posedge clk) begin
    ly_s3 <= ly_s2;
    ly_s4 <= ly_s3;
    ly_s5 <= ly_s4;
    ly_s6 <= ly_s5;
    index_pipe[0] <= srch_index_s2;
    for (stage_1 = 1; stage_1 < 8; stage_1 = stage_1 + 1) begin
      index_pipe[stage_1] <= index_pipe[stage_1-1];
    end
  end

  // Issue the reads of stage 2 and the writes of the last stage
  always @(*) begin
    for (lane_2 = 0; lane_2 < TRN_LANES; lane_2 = lane_2 + 1) begin
      lane_rd[lane_2] = ld_s2[TRN_PAC_LD_W*lane_2+TRN_PAC_LD_V] & ld_s2[TRN_PAC_LD_W*lane_2+TRN_PAC_LD_RD];
      lane_rd_bank[3*lane_2+:3] = ld_s2[TRN_PAC_LD_W*lane_2+TRN_PAC_LD_RPOS+:3];
      lane_rd_addr[TRN_BANK_AW*lane_2+:TRN_BANK_AW] = {
        ld_s2[TRN_PAC_LD_W*lane_2+TRN_PAC_LD_RSET], ld_s2[TRN_PAC_LD_W*lane_2+TRN_PAC_LD_RPOS+3+:7]
      };
      lane_wr[lane_2] = ld_pipe[STAGES-1][TRN_PAC_LD_W*lane_2+TRN_PAC_LD_V] &
          ld_pipe[STAGES-1][TRN_PAC_LD_W*lane_2+TRN_PAC_LD_WR];
      lane_wr_bank[3*lane_2+:3] = ld_pipe[STAGES-1][TRN_PAC_LD_W*lane_2+TRN_PAC_LD_TAP+:3];
      lane_wr_addr[TRN_BANK_AW*lane_2+:TRN_BANK_AW] = {
        ld_pipe[STAGES-1][TRN_PAC_LD_W*lane_2+TRN_PAC_LD_WSET],
        ld_pipe[STAGES-1][TRN_PAC_LD_W*lane_2+TRN_PAC_LD_TAP+3+:7]
      };
      lane_wr_data[TRN_RAM_W*lane_2+:TRN_RAM_W] = code_pipe[4][TRN_RAM_W*lane_2+:TRN_RAM_W];
    end
  end

  // Pick each lane's bank, or the forwarded tap 0 word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_s6 <= {TRN_LANES{1'b0}};
      double_s6 <= {TRN_LANES{1'b0}};
    end else begin
      for (lane_3 = 0; lane_3 < TRN_LANES; lane_3 = lane_3 + 1) begin
        single_s6[lane_3] <= lane_reads(
            ld_pipe[2], lane_3
        ) & bank_single[ld_pipe[2][TRN_PAC_LD_W*lane_3+TRN_PAC_LD_RPOS+:3]];
        double_s6[lane_3] <= lane_reads(
            ld_pipe[2], lane_3
        ) & bank_double[ld_pipe[2][TRN_PAC_LD_W*lane_3+TRN_PAC_LD_RPOS+:3]];
      end
    end
  end

  always @(posedge clk) begin
    for (lane_4 = 0; lane_4 < TRN_LANES; lane_4 = lane_4 + 1) begin
      if (ld_pipe[2][TRN_PAC_LD_W*lane_4+TRN_PAC_LD_FWD]) begin
        c_s6[TRN_CIR_DATA_W*lane_4+:TRN_CIR_DATA_W] <= tap0_word;
      end else begin
        c_s6[TRN_CIR_DATA_W*lane_4+:TRN_CIR_DATA_W] <= bank_data[TRN_CIR_DATA_W*ld_pipe[2][TRN_PAC_LD_W*lane_4+TRN_PAC_LD_RPOS+:3]+:TRN_CIR_DATA_W];
      end
    end
  end

  // Lane reads the RAM in this stage
  function automatic lane_reads;
    input [TRN_PAC_LD_W*TRN_LANES-1:0] stage_ld;
    input integer index;
    reg [TRN_PAC_LD_W-1:0] field;
    begin
      field = stage_ld[TRN_PAC_LD_W*index+:TRN_PAC_LD_W];
      lane_reads = field[TRN_PAC_LD_V] & field[TRN_PAC_LD_RD];
    end
  endfunction

  // Lane belongs to a committed pass whose writes must complete
  function automatic lane_kept;
    input [TRN_PAC_LD_W*TRN_LANES-1:0] stage_ld;
    input integer index;
    begin
      lane_kept = keep & (stage_ld[TRN_PAC_LD_W*index+TRN_PAC_LD_PAR] == keep_par);
    end
  endfunction

  // Report read errors of stage 6
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_double <= 1'b0;
      ram_single <= 1'b0;
      double_par <= 2'b00;
      read_wait  <= 2'b00;
      par_busy   <= 2'b00;
    end else begin
      ram_double <= ~flush & (|(double_s6 & stage_valid[3*TRN_LANES+:TRN_LANES]));
      ram_single <= ~flush & (|(single_s6 & stage_valid[3*TRN_LANES+:TRN_LANES]));
      double_par <= flush ? 2'b00 : double_now;
      read_wait  <= wait_now;
      par_busy   <= busy_now;
    end
  end

  // Sort the errors, the undecoded reads and the lanes still to write next cycle by pass parity
  always @(*) begin
    double_now = 2'b00;
    wait_now   = 2'b00;
    busy_now   = 2'b00;
    for (lane_12 = 0; lane_12 < TRN_LANES; lane_12 = lane_12 + 1) begin
      if (double_s6[lane_12] && stage_valid[3*TRN_LANES+lane_12]) begin
        double_now[ld_pipe[3][TRN_PAC_LD_W*lane_12+TRN_PAC_LD_PAR]] = 1'b1;
      end
      if (lane_reads(ld_s2, lane_12)) begin
        wait_now[ld_s2[TRN_PAC_LD_W*lane_12+TRN_PAC_LD_PAR]] = 1'b1;
      end
      if (s2_valid[lane_12]) begin
        busy_now[ld_s2[TRN_PAC_LD_W*lane_12+TRN_PAC_LD_PAR]] = 1'b1;
      end
      for (stage_12 = 0; stage_12 < STAGES; stage_12 = stage_12 + 1) begin
        if (stage_12 < 4 && lane_reads(ld_pipe[stage_12], lane_12)) begin
          wait_now[ld_pipe[stage_12][TRN_PAC_LD_W*lane_12+TRN_PAC_LD_PAR]] = 1'b1;
        end
        if (stage_12 < STAGES - 1 && stage_valid[TRN_LANES*stage_12+lane_12]) begin
          busy_now[ld_pipe[stage_12][TRN_PAC_LD_W*lane_12+TRN_PAC_LD_PAR]] = 1'b1;
        end
      end
    end
  end

  // Valid bits of every stage
  generate
    for (gl = 0; gl < TRN_LANES; gl = gl + 1) begin : g_valid
      assign s2_valid[gl] = ld_s2[TRN_PAC_LD_W*gl+TRN_PAC_LD_V];
      for (gs = 0; gs < STAGES; gs = gs + 1) begin : g_stage
        assign stage_valid[TRN_LANES*gs+gl] = ld_pipe[gs][TRN_PAC_LD_W*gl+TRN_PAC_LD_V];
      end
    end
  endgenerate

  // Update the taps
  generate
    for (gl = 0; gl < TRN_LANES; gl = gl + 1) begin : g_lane
      wire [TRN_PAC_LD_W-1:0] ld6;
      wire [TRN_PAC_SCALE_W-1:0] scale6;
      assign ld6 = ld_pipe[3][TRN_PAC_LD_W*gl+:TRN_PAC_LD_W];
      assign scale6 = ld6[TRN_PAC_LD_SRCH] ? TRN_PAC_SCALE_ONE :
          (ld6[TRN_PAC_LD_PAR] ? scale_odd : scale_even);

      trn_pac_lane u_lane (
          .clk       (clk),
          .leak_shift(leak_shift),
          .c_s6      (c_s6[TRN_CIR_DATA_W*gl+:TRN_CIR_DATA_W]),
          .scale_s6  (scale6),
          .y_i_s6    (ly_s6[TRN_PAC_LY_W*gl+TRN_PAC_LY_I+:TRN_MF_W]),
          .y_q_s6    (ly_s6[TRN_PAC_LY_W*gl+TRN_PAC_LY_Q+:TRN_MF_W]),
          .mag_s6    (ly_s6[TRN_PAC_LY_W*gl+TRN_PAC_LY_MAG+:TRN_MAG_W]),
          .srch_s6   (ld6[TRN_PAC_LD_SRCH]),
          .first_s6  (ld6[TRN_PAC_LD_FIRST]),
          .read_s6   (ld6[TRN_PAC_LD_RD] | ld6[TRN_PAC_LD_FWD]),
          .cs_i_s8   (cs_i_s8[TRN_CIR_W*gl+:TRN_CIR_W]),
          .cs_q_s8   (cs_q_s8[TRN_CIR_W*gl+:TRN_CIR_W]),
          .y_i_s8    (y_i_s8[TRN_MF_W*gl+:TRN_MF_W]),
          .y_q_s8    (y_q_s8[TRN_MF_W*gl+:TRN_MF_W]),
          .new_s9    (new_s9[TRN_CIR_DATA_W*gl+:TRN_CIR_DATA_W]),
          .sat_s9    (sat_s9[gl])
      );

      trn_secded_enc u_enc (
          .data(new_s9[TRN_CIR_DATA_W*gl+:TRN_CIR_DATA_W]),
          .code(code_s9[TRN_RAM_W*gl+:TRN_RAM_W])
      );

      wire [TRN_PAC_LD_W-1:0] ld9;
      assign ld9 = ld_pipe[6][TRN_PAC_LD_W*gl+:TRN_PAC_LD_W];
      assign peak_valid[gl] = ld9[TRN_PAC_LD_V] & ld9[TRN_PAC_LD_WR] & ~ld9[TRN_PAC_LD_SRCH];
      assign peak_lane_tap[TRN_POS_W*gl+:TRN_POS_W] = ld9[TRN_PAC_LD_TAP+:TRN_POS_W];
      assign peak_lane_par[gl] = ld9[TRN_PAC_LD_PAR];
    end
  endgenerate

  // Hand the metric taps of stage 8 to the metric unit
  always @(*) begin
    for (lane_6 = 0; lane_6 < TRN_LANES; lane_6 = lane_6 + 1) begin
      cap_valid[lane_6] = ~flush & ld_pipe[5][TRN_PAC_LD_W*lane_6+TRN_PAC_LD_V] &
          ld_pipe[5][TRN_PAC_LD_W*lane_6+TRN_PAC_LD_CAP];
      cap_tap[TRN_POS_W*lane_6+:TRN_POS_W] = ld_pipe[5][TRN_PAC_LD_W*lane_6+TRN_PAC_LD_TAP+:TRN_POS_W];
      cap_par[lane_6] = ld_pipe[5][TRN_PAC_LD_W*lane_6+TRN_PAC_LD_PAR];
      cap_cs[TRN_CIR_DATA_W*lane_6+:TRN_CIR_DATA_W] = {
        cs_q_s8[TRN_CIR_W*lane_6+:TRN_CIR_W], cs_i_s8[TRN_CIR_W*lane_6+:TRN_CIR_W]
      };
      cap_y[2*TRN_MF_W*lane_6+:2*TRN_MF_W] = {
        y_q_s8[TRN_MF_W*lane_6+:TRN_MF_W], y_i_s8[TRN_MF_W*lane_6+:TRN_MF_W]
      };
    end
  end

  // Encode and delay the writes
  always @(posedge clk) begin
    code_pipe[0] <= code_s9;
    for (stage_7 = 1; stage_7 < 5; stage_7 = stage_7 + 1) begin
      code_pipe[stage_7] <= code_pipe[stage_7-1];
    end
  end

  // Keep tap 0 of every coherent pass for the next one
  always @(posedge clk) begin
    for (lane_8 = 0; lane_8 < TRN_LANES; lane_8 = lane_8 + 1) begin
      if (ld_pipe[6][TRN_PAC_LD_W*lane_8+TRN_PAC_LD_V] && ld_pipe[6][TRN_PAC_LD_W*lane_8+TRN_PAC_LD_WR] &&
          !ld_pipe[6][TRN_PAC_LD_W*lane_8+TRN_PAC_LD_SRCH] &&
          (ld_pipe[6][TRN_PAC_LD_W*lane_8+TRN_PAC_LD_TAP+:TRN_POS_W] == {TRN_POS_W{1'b0}})) begin
        tap0_word <= new_s9[TRN_CIR_DATA_W*lane_8+:TRN_CIR_DATA_W];
      end
    end
  end

  // Return the search sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pac_srch_valid <= {TRN_LANES{1'b0}};
      pac_srch_sum <= {(TRN_ESUM_W * TRN_LANES) {1'b0}};
      pac_srch_pos <= {(TRN_POS_W * TRN_LANES) {1'b0}};
      pac_srch_index <= {TRN_INDEX_W{1'b0}};
      srch_sat <= 1'b0;
    end else begin
      srch_sat <= 1'b0;
      for (lane_9 = 0; lane_9 < TRN_LANES; lane_9 = lane_9 + 1) begin
        pac_srch_valid[lane_9] <= ~flush & ld_pipe[6][TRN_PAC_LD_W*lane_9+TRN_PAC_LD_V] &
            ld_pipe[6][TRN_PAC_LD_W*lane_9+TRN_PAC_LD_SRCH];
        pac_srch_sum[TRN_ESUM_W*lane_9+:TRN_ESUM_W] <= new_s9[TRN_CIR_DATA_W*lane_9+:TRN_ESUM_W];
        pac_srch_pos[TRN_POS_W*lane_9+:TRN_POS_W] <= ld_pipe[6][TRN_PAC_LD_W*lane_9+TRN_PAC_LD_TAP+:TRN_POS_W];
        if (!flush && ld_pipe[6][TRN_PAC_LD_W*lane_9+TRN_PAC_LD_V] &&
            ld_pipe[6][TRN_PAC_LD_W*lane_9+TRN_PAC_LD_SRCH] && sat_s9[lane_9]) begin
          srch_sat <= 1'b1;
        end
      end
      pac_srch_index <= index_pipe[6];
    end
  end

  // Collect the saturation of each pass parity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_acc <= 2'b00;
    end else begin
      sat_acc <= sat_acc & ~sat_clear;
      for (lane_10 = 0; lane_10 < TRN_LANES; lane_10 = lane_10 + 1) begin
        if ((!flush || lane_kept(
                ld_pipe[6], lane_10
            )) && peak_valid[lane_10] && sat_s9[lane_10]) begin
          sat_acc[peak_lane_par[lane_10]] <= 1'b1;
        end
      end
    end
  end

  assign pass_sat = sat_acc;

  trn_pac_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .pass_len  (pass_len),
      .lane_valid(peak_valid),
      .lane_tap  (peak_lane_tap),
      .lane_par  (peak_lane_par),
      .lane_word (new_s9),
      .peak_tap  (peak_tap),
      .peak_par  (peak_par)
  );

  // Flag any lane in flight
  always @(*) begin
    valid_any = s2_valid;
    for (stage_11 = 0; stage_11 < STAGES; stage_11 = stage_11 + 1) begin
      valid_any = valid_any | stage_valid[TRN_LANES*stage_11+:TRN_LANES];
    end
  end

  assign active = |valid_any;

endmodule

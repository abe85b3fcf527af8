// Matched filter coefficient setup

module trn_acq_setup (
    clk,
    rst_n,
    go,
    cfg_code,
    cfg_frame_l,
    cfg_frame_s16,
    s16,
    period,
    period_ports,
    coef_en_q0,
    coef_neg_q0,
    coef_en_q1,
    coef_neg_q1,
    coef_en_q2,
    coef_neg_q2,
    coef_en_q3,
    coef_neg_q3,
    offsets,
    ready
);

  `include "trn_defs.vh"
  `include "trn_acq_defs.vh"

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_SHIFT = 2'd1;
  localparam [1:0] PHASE_ASSIGN = 2'd2;
  localparam [1:0] PHASE_COUNT = 2'd3;
  localparam integer BOUND_W = TRN_L_W + 2;
  localparam integer BIAS_Q0 = ACQ_Q0_TAPS * 128;
  localparam integer BIAS_Q1 = ACQ_Q1_TAPS * 128;
  localparam integer BIAS_Q2 = ACQ_Q2_TAPS * 128;
  localparam integer BIAS_Q3 = ACQ_Q3_TAPS * 128;

  input wire clk;
  input wire rst_n;
  input wire go;
  input wire [2*TRN_L_MAX-1:0] cfg_code;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  output reg s16;
  output reg [ACQ_P_W-1:0] period;
  output wire [ACQ_P_W-1:0] period_ports;
  output reg [ACQ_Q0_TAPS-1:0] coef_en_q0;
  output reg [ACQ_Q0_TAPS-1:0] coef_neg_q0;
  output reg [ACQ_Q1_TAPS-1:0] coef_en_q1;
  output reg [ACQ_Q1_TAPS-1:0] coef_neg_q1;
  output reg [ACQ_Q2_TAPS-1:0] coef_en_q2;
  output reg [ACQ_Q2_TAPS-1:0] coef_neg_q2;
  output reg [ACQ_Q3_TAPS-1:0] coef_en_q3;
  output reg [ACQ_Q3_TAPS-1:0] coef_neg_q3;
  output reg [ACQ_QUARTERS*TRN_QSUM_W-1:0] offsets;
  output reg ready;

  reg [1:0] phase;
  reg [ACQ_TAPS-1:0] tap_en;
  reg [ACQ_TAPS-1:0] tap_neg;
  reg [ACQ_REM_W-1:0] remaining;
  reg [BOUND_W-1:0] bound1;
  reg [BOUND_W-1:0] bound2;
  reg [BOUND_W-1:0] bound3;
  wire [ACQ_TAPS-1:0] code_en;
  wire [ACQ_TAPS-1:0] code_neg;
  wire [ACQ_Q0_TAPS-1:0] member_q0;
  wire [ACQ_Q1_TAPS-1:0] member_q1;
  wire [ACQ_Q2_TAPS-1:0] member_q2;
  wire [ACQ_Q3_TAPS-1:0] member_q3;
  wire [ACQ_QUARTERS*TRN_QSUM_W-1:0] negatives;
  wire [BOUND_W-1:0] length_wide;

  genvar tap;

  // Reverse the code into tap order
  generate
    for (tap = 0; tap < ACQ_TAPS; tap = tap + 1) begin : g_code
      assign code_en[tap]  = cfg_code[2*(ACQ_TAPS-1-tap)];
      assign code_neg[tap] = cfg_code[2*(ACQ_TAPS-1-tap)+1] & cfg_code[2*(ACQ_TAPS-1-tap)];
    end
  endgenerate

  // Assign each tap to its quarter
  generate
    for (tap = ACQ_Q0_LO; tap <= ACQ_Q0_HI; tap = tap + 1) begin : g_member_q0
      localparam [BOUND_W-1:0] TAP = tap;
      assign member_q0[tap-ACQ_Q0_LO] = (TAP >= bound1);
    end
    for (tap = ACQ_Q1_LO; tap <= ACQ_Q1_HI; tap = tap + 1) begin : g_member_q1
      localparam [BOUND_W-1:0] TAP = tap;
      assign member_q1[tap-ACQ_Q1_LO] = (TAP < bound1) && (TAP >= bound2);
    end
    for (tap = ACQ_Q2_LO; tap <= ACQ_Q2_HI; tap = tap + 1) begin : g_member_q2
      localparam [BOUND_W-1:0] TAP = tap;
      assign member_q2[tap-ACQ_Q2_LO] = (TAP < bound2) && (TAP >= bound3);
    end
    for (tap = ACQ_Q3_LO; tap <= ACQ_Q3_HI; tap = tap + 1) begin : g_member_q3
      localparam [BOUND_W-1:0] TAP = tap;
      assign member_q3[tap-ACQ_Q3_LO] = (TAP < bound3);
    end
  endgenerate

  // Count the -1 chips of each quarter
  trn_acq_setup_count #(
      .TAPS(ACQ_Q0_TAPS)
  ) count0 (
      .bits (coef_neg_q0),
      .total(negatives[0*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_setup_count #(
      .TAPS(ACQ_Q1_TAPS)
  ) count1 (
      .bits (coef_neg_q1),
      .total(negatives[1*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_setup_count #(
      .TAPS(ACQ_Q2_TAPS)
  ) count2 (
      .bits (coef_neg_q2),
      .total(negatives[2*TRN_QSUM_W+:TRN_QSUM_W])
  );

  trn_acq_setup_count #(
      .TAPS(ACQ_Q3_TAPS)
  ) count3 (
      .bits (coef_neg_q3),
      .total(negatives[3*TRN_QSUM_W+:TRN_QSUM_W])
  );

  assign length_wide = {2'b00, cfg_frame_l};
  assign period_ports = cfg_frame_s16 ? {cfg_frame_l[TRN_L_W-2:0], 5'd0} : {1'b0, cfg_frame_l, 3'd0};

  // Sequence the setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      ready <= 1'b0;
      s16 <= 1'b0;
      period <= {ACQ_P_W{1'b0}};
      tap_en <= {ACQ_TAPS{1'b0}};
      tap_neg <= {ACQ_TAPS{1'b0}};
      remaining <= {ACQ_REM_W{1'b0}};
      bound1 <= {BOUND_W{1'b0}};
      bound2 <= {BOUND_W{1'b0}};
      bound3 <= {BOUND_W{1'b0}};
      coef_en_q0 <= {ACQ_Q0_TAPS{1'b0}};
      coef_neg_q0 <= {ACQ_Q0_TAPS{1'b0}};
      coef_en_q1 <= {ACQ_Q1_TAPS{1'b0}};
      coef_neg_q1 <= {ACQ_Q1_TAPS{1'b0}};
      coef_en_q2 <= {ACQ_Q2_TAPS{1'b0}};
      coef_neg_q2 <= {ACQ_Q2_TAPS{1'b0}};
      coef_en_q3 <= {ACQ_Q3_TAPS{1'b0}};
      coef_neg_q3 <= {ACQ_Q3_TAPS{1'b0}};
      offsets <= {(ACQ_QUARTERS * TRN_QSUM_W) {1'b0}};
    end else if (go) begin
      // Load the reversed code and the quarter bounds
      phase <= PHASE_SHIFT;
      ready <= 1'b0;
      s16 <= cfg_frame_s16;
      period <= period_ports;
      tap_en <= code_en;
      tap_neg <= code_neg;
      remaining <= TRN_L_MAX[ACQ_REM_W-1:0] - cfg_frame_l;
      bound3 <= length_wide >> 2;
      bound2 <= length_wide >> 1;
      bound1 <= (length_wide + {length_wide[BOUND_W-2:0], 1'b0}) >> 2;
    end else begin
      case (phase)
        PHASE_SHIFT: begin
          // Shift chip L-1 down to tap 0
          if (remaining >= 7'd32) begin
            tap_en <= tap_en >> 32;
            tap_neg <= tap_neg >> 32;
            remaining <= remaining - 7'd32;
          end else if (remaining >= 7'd8) begin
            tap_en <= tap_en >> 8;
            tap_neg <= tap_neg >> 8;
            remaining <= remaining - 7'd8;
          end else if (remaining != 7'd0) begin
            tap_en <= tap_en >> 1;
            tap_neg <= tap_neg >> 1;
            remaining <= remaining - 7'd1;
          end else begin
            phase <= PHASE_ASSIGN;
          end
        end
        PHASE_ASSIGN: begin
          // Split the taps into quarter coefficients
          coef_en_q0 <= tap_en[ACQ_Q0_HI:ACQ_Q0_LO] & member_q0;
          coef_neg_q0 <= tap_neg[ACQ_Q0_HI:ACQ_Q0_LO] & member_q0;
          coef_en_q1 <= tap_en[ACQ_Q1_HI:ACQ_Q1_LO] & member_q1;
          coef_neg_q1 <= tap_neg[ACQ_Q1_HI:ACQ_Q1_LO] & member_q1;
          coef_en_q2 <= tap_en[ACQ_Q2_HI:ACQ_Q2_LO] & member_q2;
          coef_neg_q2 <= tap_neg[ACQ_Q2_HI:ACQ_Q2_LO] & member_q2;
          coef_en_q3 <= tap_en[ACQ_Q3_HI:ACQ_Q3_LO] & member_q3;
          coef_neg_q3 <= tap_neg[ACQ_Q3_HI:ACQ_Q3_LO] & member_q3;
          phase <= PHASE_COUNT;
        end
        PHASE_COUNT: begin
          // Offset each quarter for the flipped sign bits
          offsets[0*TRN_QSUM_W+:TRN_QSUM_W] <= negatives[0*TRN_QSUM_W+:TRN_QSUM_W] - BIAS_Q0[TRN_QSUM_W-1:0];
          offsets[1*TRN_QSUM_W+:TRN_QSUM_W] <= negatives[1*TRN_QSUM_W+:TRN_QSUM_W] - BIAS_Q1[TRN_QSUM_W-1:0];
          offsets[2*TRN_QSUM_W+:TRN_QSUM_W] <= negatives[2*TRN_QSUM_W+:TRN_QSUM_W] - BIAS_Q2[TRN_QSUM_W-1:0];
          offsets[3*TRN_QSUM_W+:TRN_QSUM_W] <= negatives[3*TRN_QSUM_W+:TRN_QSUM_W] - BIAS_Q3[TRN_QSUM_W-1:0];
          ready <= 1'b1;
          phase <= PHASE_IDLE;
        end
        default: begin
          phase <= PHASE_IDLE;
        end
      endcase
    end
  end

endmodule

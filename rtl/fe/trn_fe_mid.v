// Front-end NCO phase capture

module trn_fe_mid (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        stop,
    input  wire        active,
    input  wire        mid_valid,
    input  wire [31:0] mid_index,
    input  wire [47:0] angle_s4,
    input  wire [31:0] index_s8,
    input  wire        slip_valid_s8,
    input  wire        slip_late_s8,
    input  wire [ 1:0] slip_lane_s8,
    output wire        mid_valid_s12,
    output wire [15:0] mid_phase_s12
);

  `include "trn_defs.vh"
  `include "trn_fe_defs.vh"

  localparam integer AW = TRN_ANGLE_W;
  localparam integer DELAY = TRN_FE_LAT - 8;
  localparam integer HIST = TRN_FE_MID_HIST;
  localparam integer NW = TRN_FE_MID_NET_W;
  localparam [31:0] LEAD = TRN_FE_MID_LEAD;
  localparam signed [NW-1:0] ONE = 1;

  // Carry the phases of every lane to the slip decisions, s5 to s8
  reg [3*AW-1:0] angle_s5;
  reg [3*AW-1:0] angle_s6;
  reg [3*AW-1:0] angle_s7;
  reg [3*AW-1:0] angle_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_s5 <= {3 * AW{1'b0}};
      angle_s6 <= {3 * AW{1'b0}};
      angle_s7 <= {3 * AW{1'b0}};
      angle_s8 <= {3 * AW{1'b0}};
    end else begin
      angle_s5 <= angle_s4;
      angle_s6 <= angle_s5;
      angle_s7 <= angle_s6;
      angle_s8 <= angle_s7;
    end
  end

  // Keep the slips of the last cycles, entry 0 the newest
  reg [  HIST-1:0] hist_valid;
  reg [  HIST-1:0] hist_late;
  reg [2*HIST-1:0] hist_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= {HIST{1'b0}};
      hist_late  <= {HIST{1'b0}};
      hist_lane  <= {2 * HIST{1'b0}};
    end else begin
      hist_valid <= {hist_valid[HIST-2:0], slip_valid_s8};
      hist_late  <= {hist_late[HIST-2:0], slip_late_s8};
      hist_lane  <= {hist_lane[2*HIST-3:0], slip_lane_s8};
    end
  end

  // Take a request, then count the slips from its base that have already passed
  wire take = mid_valid && active && !start && !stop;
  reg req_step;
  reg [31:0] req_ahead;
  reg [31:0] req_base;

  // The base lies req_base samples before lane 0 of the newest history entry, so a slip in entry k
  // counts when req_base + lane >= 3*k. The slip of the current cycle is three samples later.
  reg signed [NW-1:0] net;
  reg signed [31:0] reach;
  integer entry;
  always @* begin
    net = {NW{1'b0}};
    for (entry = 0; entry < HIST; entry = entry + 1) begin
      reach = $signed(req_base) + $signed({30'd0, hist_lane[2*entry+:2]});
      if (hist_valid[entry] && (reach >= 3 * entry)) net = hist_late[entry] ? net + ONE : net - ONE;
    end
    reach = $signed(req_base) + $signed({30'd0, slip_lane_s8}) + 32'sd3;
    if (slip_valid_s8 && (reach >= 0)) net = slip_late_s8 ? net + ONE : net - ONE;
  end

  // Follow the sample against lane 0 of the cycle at s8, moved by every later slip
  reg wait_valid;
  reg signed [31:0] distance;
  wire signed [31:0] slip_gap = distance - $signed({30'd0, slip_lane_s8});
  wire move_late = slip_valid_s8 && slip_late_s8 && (slip_gap >= 0);
  wire move_early = slip_valid_s8 && !slip_late_s8 && (slip_gap > 0);
  wire signed [31:0] moved = move_late ? distance + 32'sd1 :
      move_early ? distance - 32'sd1 : distance;
  wire hit = wait_valid && (moved >= 0) && (moved < 3);
  wire passed = wait_valid && (moved < 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_step   <= 1'b0;
      req_ahead  <= 32'd0;
      req_base   <= 32'd0;
      wait_valid <= 1'b0;
      distance   <= 32'sd0;
    end else if (start || stop) begin
      req_step   <= 1'b0;
      wait_valid <= 1'b0;
    end else if (take) begin
      req_step   <= 1'b1;
      req_ahead  <= mid_index - index_s8;
      req_base   <= index_s8 + LEAD - mid_index;
      wait_valid <= 1'b0;
    end else if (req_step) begin
      req_step   <= 1'b0;
      wait_valid <= 1'b1;
      distance   <= $signed(req_ahead) + {{(32 - NW) {net[NW-1]}}, net} - 32'sd6;
    end else if (hit || passed) begin
      wait_valid <= 1'b0;
    end else begin
      distance <= moved - 32'sd3;
    end
  end

  // Pick the lane of the sample
  reg [AW-1:0] lane_angle;
  always @* begin
    case (moved[1:0])
      2'd0: lane_angle = angle_s8[0+:AW];
      2'd1: lane_angle = angle_s8[AW+:AW];
      default: lane_angle = angle_s8[2*AW+:AW];
    endcase
  end

  // Carry the phase beside its sample to the outputs
  reg [DELAY-1:0] valid_pipe;
  reg [DELAY*AW-1:0] phase_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {DELAY{1'b0}};
      phase_pipe <= {DELAY * AW{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DELAY-2:0], hit && active && !start && !stop};
      phase_pipe <= {phase_pipe[(DELAY-1)*AW-1:0], lane_angle};
    end
  end

  assign mid_valid_s12 = valid_pipe[DELAY-1] && active && !stop;
  assign mid_phase_s12 = phase_pipe[DELAY*AW-1-:AW];

endmodule

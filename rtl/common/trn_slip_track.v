// Sample and drift slip tracking from the SFD

module trn_slip_track (
    clk,
    rst_n,
    seq_start,
    trk_wait,
    trk_capture,
    pac_sfd_index,
    fe_i,
    fe_q,
    fe_index,
    fe_slip_valid,
    fe_slip_late,
    fe_slip_index,
    in_i,
    in_q,
    in_index,
    in_slip,
    in_late,
    in_slip_lane,
    sfd_index,
    step_now,
    record_step0,
    record_step1
);

  `include "trn_defs.vh"

  localparam integer DELTA_W = 3;

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire trk_wait;
  input wire trk_capture;
  input wire [TRN_INDEX_W-1:0] pac_sfd_index;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_i;
  input wire [TRN_LANES*TRN_SMP_W-1:0] fe_q;
  input wire [TRN_INDEX_W-1:0] fe_index;
  input wire fe_slip_valid;
  input wire fe_slip_late;
  input wire [TRN_INDEX_W-1:0] fe_slip_index;
  output reg [TRN_LANES*TRN_SMP_W-1:0] in_i;
  output reg [TRN_LANES*TRN_SMP_W-1:0] in_q;
  output reg [TRN_INDEX_W-1:0] in_index;
  output reg in_slip;
  output reg in_late;
  output reg [1:0] in_slip_lane;
  output reg [TRN_INDEX_W-1:0] sfd_index;
  output wire [DELTA_W-1:0] step_now;
  output wire [DELTA_W-1:0] record_step0;
  output wire [DELTA_W-1:0] record_step1;

  // Last two slips before the SFD
  reg [1:0] record_valid;
  reg [1:0] record_late;
  reg [TRN_INDEX_W-1:0] record_index0;
  reg [TRN_INDEX_W-1:0] record_index1;

  wire [TRN_INDEX_W-1:0] slip_offset;
  wire [TRN_INDEX_W-1:0] record_age0;
  wire [TRN_INDEX_W-1:0] record_age1;
  wire unused_offset;

  // Register the samples and the lane of a slip
  assign slip_offset   = fe_slip_index - fe_index;
  assign unused_offset = ^slip_offset[TRN_INDEX_W-1:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_i <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      in_q <= {(TRN_LANES * TRN_SMP_W) {1'b0}};
      in_index <= {TRN_INDEX_W{1'b0}};
      in_slip <= 1'b0;
      in_late <= 1'b0;
      in_slip_lane <= 2'd0;
    end else begin
      in_i <= fe_i;
      in_q <= fe_q;
      in_index <= fe_index;
      in_slip <= fe_slip_valid;
      in_late <= fe_slip_late;
      in_slip_lane <= slip_offset[1:0];
    end
  end

  // Keep the last two slips until the SFD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid  <= 2'b00;
      record_late   <= 2'b00;
      record_index0 <= {TRN_INDEX_W{1'b0}};
      record_index1 <= {TRN_INDEX_W{1'b0}};
    end else if (seq_start) begin
      record_valid <= 2'b00;
    end else if (trk_wait && in_slip) begin
      record_valid  <= {record_valid[0], 1'b1};
      record_late   <= {record_late[0], in_late};
      record_index1 <= record_index0;
      record_index0 <= in_index + {30'd0, in_slip_lane};
    end
  end

  // Capture the SFD pass start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_index <= {TRN_INDEX_W{1'b0}};
    end else if (trk_capture) begin
      sfd_index <= pac_sfd_index;
    end
  end

  // Count the slips at or after the SFD pass start
  assign step_now = !in_slip ? 3'sd0 : in_late ? 3'sd1 : -3'sd1;
  assign record_age0 = record_index0 - sfd_index;
  assign record_age1 = record_index1 - sfd_index;
  assign record_step0 = (!record_valid[0] || record_age0[TRN_INDEX_W-1]) ? 3'sd0 :
      record_late[0] ? 3'sd1 : -3'sd1;
  assign record_step1 = (!record_valid[1] || record_age1[TRN_INDEX_W-1]) ? 3'sd0 :
      record_late[1] ? 3'sd1 : -3'sd1;

endmodule

// First-path cover points

module trn_fpt_cover (
    input logic clk,
    input logic rst_n,
    input logic [6:0] cfg_frame_l,
    input logic cfg_frame_s16,
    input logic fpt_pre_valid,
    input logic [15:0] fpt_fp,
    input logic fpt_done,
    input logic [15:0] fpt_sts_fp
);

  localparam int StsEnd = 64 * 256;
  localparam int TapUnits = 64;

  int pre_end;
  logic pre_seen;
  logic pre_at_edge;
  logic sts_seen;
  logic pre_edge;
  logic sts_edge;

  assign pre_end = 64 * 2 * int'(cfg_frame_l) * (cfg_frame_s16 ? 16 : 4);

  // Take the results in the cycle after their pulse, and count only attempts
  // whose STS check passed, because a first path on noise lands anywhere
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_seen <= 1'b0;
      pre_at_edge <= 1'b0;
      sts_seen <= 1'b0;
    end else begin
      pre_seen <= fpt_pre_valid;
      if (pre_seen) pre_at_edge <= pre_edge;
      sts_seen <= fpt_done;
    end
  end

  // A first path within one tap of the wrap of its CIR
  assign pre_edge = int'(fpt_fp) < TapUnits || int'(fpt_fp) >= pre_end - TapUnits;
  assign sts_edge = int'(fpt_sts_fp) < TapUnits || int'(fpt_sts_fp) >= StsEnd - TapUnits;

  c_first_path_pre_edge_s4 :
  cover property (@(posedge clk) disable iff (!rst_n) sts_seen && !cfg_frame_s16 && pre_at_edge);
  c_first_path_pre_edge_s16 :
  cover property (@(posedge clk) disable iff (!rst_n) sts_seen && cfg_frame_s16 && pre_at_edge);
  c_first_path_sts_edge_s4 :
  cover property (@(posedge clk) disable iff (!rst_n) sts_seen && !cfg_frame_s16 && sts_edge);
  c_first_path_sts_edge_s16 :
  cover property (@(posedge clk) disable iff (!rst_n) sts_seen && cfg_frame_s16 && sts_edge);

endmodule

bind trn_fpt trn_fpt_cover u_trn_fpt_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_frame_l(cfg_frame_l),
    .cfg_frame_s16(cfg_frame_s16),
    .fpt_pre_valid(fpt_pre_valid),
    .fpt_fp(fpt_fp),
    .fpt_done(fpt_done),
    .fpt_sts_fp(fpt_sts_fp)
);

// Preamble check cover points

module trn_sfd_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic [6:0] cfg_frame_l,
    input logic cfg_frame_s16,
    input logic [11:0] cfg_sfd_timeout,
    input logic acq_coh_start,
    input logic pac_error,
    input logic [3:0] pac_error_code,
    input logic [15:0] pac_symbols
);

  `include "trn_defs.vh"

  // Count the cycles since coherent start, which bound the pass number
  logic coherent;
  int coherent_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherent <= 1'b0;
      coherent_cycles <= 0;
    end else if (seq_start) begin
      coherent <= 1'b0;
      coherent_cycles <= 0;
    end else if (acq_coh_start) begin
      coherent <= 1'b1;
      coherent_cycles <= 0;
    end else if (coherent && coherent_cycles < 32'h7FFF_FFFF) begin
      coherent_cycles <= coherent_cycles + 1;
    end
  end

  int period;
  assign period = 2 * int'(cfg_frame_l) * (cfg_frame_s16 ? 16 : 4);

  // An attempt that the preamble check ends with one committed pass. Pass
  // TIMEOUT ends more than TIMEOUT passes after coherent start, so an earlier
  // end cannot be the pass timeout.
  c_sfd_preamble_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_SFD_TIMEOUT && pac_symbols == 16'd1 && coherent &&
      3 * coherent_cycles < int'(cfg_sfd_timeout) * period);

endmodule

bind trn_pac trn_sfd_cover u_trn_sfd_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .cfg_frame_l(cfg_frame_l),
    .cfg_frame_s16(cfg_frame_s16),
    .cfg_sfd_timeout(cfg_sfd_timeout),
    .acq_coh_start(acq_coh_start),
    .pac_error(pac_error),
    .pac_error_code(pac_error_code),
    .pac_symbols(pac_symbols)
);

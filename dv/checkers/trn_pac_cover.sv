// Accumulator cover points

module trn_pac_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic [6:0] cfg_frame_l,
    input logic cfg_frame_s16,
    input logic [11:0] cfg_sfd_timeout,
    input logic [10:0] attempt_len,
    input logic attempt_sfd16,
    input logic [11:0] attempt_timeout,
    input logic acq_coh_start,
    input logic [31:0] acq_coh_origin,
    input logic acq_coh_strong,
    input logic [31:0] acq_mf_index,
    input logic pac_sfd,
    input logic [31:0] pac_sfd_index,
    input logic pac_done,
    input logic pac_error,
    input logic [3:0] pac_error_code,
    input logic [15:0] pac_symbols,
    input logic fpt_rd_req,
    input logic pac_rd_valid,
    input logic pac_rd_error,
    input logic seq_win_req,
    input logic pac_win_valid,
    input logic pac_win_error
);

  `include "trn_defs.vh"

  localparam logic [1:0] PhaseSearch = 2'd0;
  localparam logic [1:0] PhaseCoherent = 2'd1;
  localparam logic [1:0] PhaseTest = 2'd2;
  localparam logic [1:0] PhaseFinal = 2'd3;

  logic [1:0] phase;
  logic [31:0] origin;
  logic weak_detection;
  logic error_seen;
  int period;
  int sfd_pass;
  logic fpt_request_last;
  logic fpt_valid_last;
  logic fpt_new;
  logic fpt_new_last;
  logic win_request_last;

  assign period = 2 * int'(cfg_frame_l) * (cfg_frame_s16 ? 16 : 4);
  assign sfd_pass = (period == 0) ? -1 : (int'($signed(pac_sfd_index - origin)) + period / 2) / period;

  // Follow the phase of the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PhaseSearch;
      origin <= '0;
      weak_detection <= 1'b0;
    end else if (seq_start) begin
      phase <= PhaseSearch;
      weak_detection <= 1'b0;
    end else if (pac_done) begin
      phase <= PhaseFinal;
    end else if (pac_sfd) begin
      phase <= PhaseTest;
    end else if (acq_coh_start && phase == PhaseSearch) begin
      phase <= PhaseCoherent;
      origin <= acq_coh_origin;
      weak_detection <= !acq_coh_strong;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen <= 1'b0;
    end else if (seq_start) begin
      error_seen <= 1'b0;
    end else if (pac_error) begin
      error_seen <= 1'b1;
    end
  end

  // Mark the cycles in which a first-path request is new
  assign fpt_new = fpt_rd_req && (!fpt_request_last || fpt_valid_last);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpt_request_last <= 1'b0;
      fpt_valid_last <= 1'b0;
      fpt_new_last <= 1'b0;
      win_request_last <= 1'b0;
    end else begin
      fpt_request_last <= fpt_rd_req;
      fpt_valid_last <= pac_rd_valid;
      fpt_new_last <= fpt_new;
      win_request_last <= seq_win_req;
    end
  end

  // SFD in the last pass that the timeout allows
  c_sfd_last_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_sfd && phase == PhaseCoherent && sfd_pass == int'(cfg_sfd_timeout));

  // An attempt ended by the preamble check, an SFD timeout on one committed symbol before
  // pass TIMEOUT can end
  c_sfd_preamble_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_SFD_TIMEOUT && pac_symbols == 16'd1 &&
      phase == PhaseCoherent &&
      $signed(acq_mf_index - origin) < int'(cfg_sfd_timeout) * period);

  // An attempt ended at pass 2 * N_sfd - 1 by the preamble check, an SFD timeout of a strong
  // detection on 2 to N_sfd - 1 committed symbols before pass TIMEOUT can end
  c_sfd_preamble_slow :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_SFD_TIMEOUT && phase == PhaseCoherent &&
      !weak_detection && pac_symbols >= 16'd2 &&
      pac_symbols < (attempt_sfd16 ? 16'd16 : 16'd8) &&
      $signed(acq_mf_index - origin) < int'(attempt_timeout) * int'(attempt_len));

  // A weak detection still accumulating on one committed symbol 32 cycles after pass 2 ended,
  // where the preamble check of a strong one would have ended it if both passes had missed
  c_sfd_check_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      phase == PhaseCoherent && weak_detection && !error_seen && !pac_error &&
      pac_symbols == 16'd1 && acq_mf_index - origin - 32'(3 * period + 96) < 32'd3);

  // Uncorrectable words on every reader
  c_ram_double_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_RAM && phase == PhaseSearch);
  c_ram_double_coherent :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_RAM && phase == PhaseCoherent);
  c_ram_double_test :
  cover property (@(posedge clk) disable iff (!rst_n)
      pac_error && pac_error_code == TRN_ERR_RAM && phase == PhaseTest);
  c_ram_double_first_path :
  cover property (@(posedge clk) disable iff (!rst_n) pac_rd_valid && pac_rd_error);
  c_ram_double_window :
  cover property (@(posedge clk) disable iff (!rst_n) pac_win_valid && pac_win_error);

  // A window read launched in the cycle a first-path read starts
  c_window_meets_first_path :
  cover property (@(posedge clk) disable iff (!rst_n) seq_win_req && !win_request_last && fpt_new_last);

endmodule

bind trn_pac trn_pac_cover u_trn_pac_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .cfg_frame_l(cfg_frame_l),
    .cfg_frame_s16(cfg_frame_s16),
    .cfg_sfd_timeout(cfg_sfd_timeout),
    .attempt_len(pass_len),
    .attempt_sfd16(sfd16),
    .attempt_timeout(sfd_timeout),
    .acq_coh_start(acq_coh_start),
    .acq_coh_origin(acq_coh_origin),
    .acq_coh_strong(acq_coh_strong),
    .acq_mf_index(acq_mf_index),
    .pac_sfd(pac_sfd),
    .pac_sfd_index(pac_sfd_index),
    .pac_done(pac_done),
    .pac_error(pac_error),
    .pac_error_code(pac_error_code),
    .pac_symbols(pac_symbols),
    .fpt_rd_req(fpt_rd_req),
    .pac_rd_valid(pac_rd_valid),
    .pac_rd_error(pac_rd_error),
    .seq_win_req(seq_win_req),
    .pac_win_valid(pac_win_valid),
    .pac_win_error(pac_win_error)
);

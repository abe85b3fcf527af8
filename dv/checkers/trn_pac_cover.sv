// Accumulator cover points

module trn_pac_cover (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic [6:0] cfg_frame_l,
    input logic cfg_frame_s16,
    input logic [11:0] cfg_sfd_timeout,
    input logic attempt_sfd16,
    input logic acq_coh_start,
    input logic [31:0] acq_coh_origin,
    input logic acq_coh_strong,
    input logic pac_sfd,
    input logic [31:0] pac_sfd_index,
    input logic pac_done,
    input logic pac_error,
    input logic [3:0] pac_error_code,
    input logic [15:0] pac_symbols,
    input logic [1:0] mode,
    input logic boundary,
    input logic cur_wait,
    input logic level_hit,
    input logic sfd_clear,
    input logic sfd_push,
    input logic sfd_push_erased,
    input logic sfd_negative,
    input logic sfd_slow,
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
  localparam logic [1:0] ModeCoherent = 2'd2;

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

  // Count the passes that the commit rule counts, and note an erased pass before them
  logic pass_wait;
  logic [5:0] counted;
  logic erased_seen;
  logic count_reached;

  assign count_reached = sfd_push && !sfd_push_erased && !level_hit && !pass_wait &&
      32'(counted) + 1 == 2 * (attempt_sfd16 ? 16 : 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_wait <= 1'b0;
      counted <= '0;
      erased_seen <= 1'b0;
    end else begin
      if (boundary && mode == ModeCoherent) begin
        pass_wait <= cur_wait;
      end
      if (sfd_clear) begin
        counted <= '0;
        erased_seen <= 1'b0;
      end else if (sfd_push) begin
        if (!sfd_push_erased && !level_hit && !pass_wait && counted != 6'h3F) begin
          counted <= counted + 6'd1;
        end
        if (sfd_push_erased) begin
          erased_seen <= 1'b1;
        end
      end
    end
  end

  // An attempt ended by the negative rule after a strong detection
  c_sfd_negative_strong :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfd_negative && !weak_detection ##1 pac_error && pac_error_code == TRN_ERR_SFD_TIMEOUT);

  // An attempt ended by the commit rule
  c_sfd_commit_rule :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfd_slow ##1 pac_error && pac_error_code == TRN_ERR_SFD_TIMEOUT);

  // The pass that the commit rule checks, reached by a strong detection after an erased pass
  c_sfd_commit_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_reached && !weak_detection && erased_seen);

  // A weak detection left alone by the preamble check, still running past the pass that the
  // commit rule checks with fewer than N_sfd committed symbols
  c_sfd_check_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_reached && weak_detection &&
      pac_symbols < (attempt_sfd16 ? 16'd16 : 16'd8) ##4 !pac_error && !pac_sfd && !error_seen);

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
    .attempt_sfd16(sfd16),
    .acq_coh_start(acq_coh_start),
    .acq_coh_origin(acq_coh_origin),
    .acq_coh_strong(acq_coh_strong),
    .pac_sfd(pac_sfd),
    .pac_sfd_index(pac_sfd_index),
    .pac_done(pac_done),
    .pac_error(pac_error),
    .pac_error_code(pac_error_code),
    .pac_symbols(pac_symbols),
    .mode(u_ctrl.u_pass.mode),
    .boundary(u_ctrl.boundary),
    .cur_wait(u_ctrl.cur_wait),
    .level_hit(u_ctrl.level_hit),
    .sfd_clear(sfd_clear),
    .sfd_push(sfd_push),
    .sfd_push_erased(sfd_push_erased),
    .sfd_negative(sfd_negative),
    .sfd_slow(sfd_slow),
    .fpt_rd_req(fpt_rd_req),
    .pac_rd_valid(pac_rd_valid),
    .pac_rd_error(pac_rd_error),
    .seq_win_req(seq_win_req),
    .pac_win_valid(pac_win_valid),
    .pac_win_error(pac_win_error)
);

// Accumulator steps after the SFD

module trn_pac_post (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    pass_len,
    mode,
    boundary,
    test_end,
    cur_par,
    pending_shift,
    commit_taken,
    step_test,
    ram_error,
    expire_now,
    false_now,
    undo_error,
    undo_stop,
    tag_scale,
    tag_fold_busy,
    tag_scale_load,
    rmw_active,
    rmw_pass_sat,
    post_issue,
    resc_tap,
    resc_par,
    post_scale_load,
    post_flush,
    post_finish,
    post_drain_done,
    post_sat,
    sat_hit,
    rmw_sat_clear,
    pac_done
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [TRN_PAC_LEN_W-1:0] pass_len;
  input wire [TRN_MODE_W-1:0] mode;
  input wire boundary;
  input wire test_end;
  input wire cur_par;
  input wire pending_shift;
  input wire commit_taken;
  input wire step_test;
  input wire ram_error;
  input wire expire_now;
  input wire false_now;
  input wire undo_error;
  input wire undo_stop;
  input wire [TRN_PAC_SCALE_W-1:0] tag_scale;
  input wire tag_fold_busy;
  input wire tag_scale_load;
  input wire rmw_active;
  input wire [1:0] rmw_pass_sat;
  output wire post_issue;
  output reg [TRN_PAC_LEN_W-1:0] resc_tap;
  output reg resc_par;
  output wire post_scale_load;
  output wire post_flush;
  output wire post_finish;
  output wire post_drain_done;
  output wire post_sat;
  output wire sat_hit;
  output reg [1:0] rmw_sat_clear;
  output reg pac_done;

  // Post-SFD steps
  localparam [2:0] POST_TEST = 3'd0;
  localparam [2:0] POST_FOLD = 3'd1;
  localparam [2:0] POST_ISSUE = 3'd2;
  localparam [2:0] POST_DRAIN = 3'd3;
  localparam [2:0] POST_IDLE = 3'd4;
  localparam [2:0] POST_FLUSH = 3'd5;

  localparam integer SAT_DELAY = 12;

  reg [2:0] post;

  // Saturation check after the last lane of a pass
  reg [SAT_DELAY-1:0] sat_valid_pipe;
  reg [SAT_DELAY-1:0] sat_commit_pipe;
  reg [SAT_DELAY-1:0] sat_par_pipe;

  wire frozen;
  wire fold_ready;
  wire rescale_needed;

  assign frozen = (mode == TRN_MODE_FROZEN);
  assign fold_ready = frozen & (post == POST_FOLD) & ~tag_fold_busy & ~tag_scale_load;
  assign rescale_needed = (tag_scale != TRN_PAC_SCALE_ONE) | pending_shift;

  // Wait for the last writes of the test pass, which would meet the first rescale reads in
  // the same banks
  assign post_scale_load = fold_ready & rescale_needed & ~rmw_active;

  // Drop the test pass writes so that the banks are free from pac_done on
  assign post_flush = fold_ready & ~rescale_needed;

  assign post_drain_done = frozen & (post == POST_DRAIN) & ~rmw_active &
      (sat_valid_pipe == {SAT_DELAY{1'b0}});
  assign post_finish = (frozen & (post == POST_FLUSH)) | post_drain_done;
  assign post_issue = frozen & (post == POST_ISSUE);
  assign post_sat = rmw_pass_sat[resc_par];
  assign sat_hit = sat_valid_pipe[SAT_DELAY-1] & sat_commit_pipe[SAT_DELAY-1] &
      rmw_pass_sat[sat_par_pipe[SAT_DELAY-1]];

  // Finish the CIR after the test pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post <= POST_IDLE;
      resc_tap <= {TRN_PAC_LEN_W{1'b0}};
      resc_par <= 1'b0;
      pac_done <= 1'b0;
    end else begin
      pac_done <= 1'b0;

      if (seq_start || seq_stop) begin
        post <= POST_IDLE;
      end else if (!(ram_error || expire_now || false_now)) begin
        // Fold the tags once the test pass ends, rescale once its result is in
        if (test_end) begin
          post <= POST_TEST;
        end
        if (step_test) begin
          post <= POST_FOLD;
        end

        if (frozen) begin
          case (post)
            POST_FOLD: begin
              if (post_scale_load) begin
                post <= POST_ISSUE;
                resc_tap <= {TRN_PAC_LEN_W{1'b0}};
                resc_par <= ~cur_par;
              end else if (post_flush) begin
                post <= POST_FLUSH;
              end
            end
            POST_FLUSH: begin
              post <= POST_IDLE;
              pac_done <= 1'b1;
            end
            POST_ISSUE: begin
              resc_tap <= resc_tap + 11'd3;
              if (resc_tap + 11'd3 >= pass_len) begin
                post <= POST_DRAIN;
              end
            end
            POST_DRAIN: begin
              if (post_drain_done) begin
                post <= POST_IDLE;
                pac_done <= 1'b1;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Check each pass's saturation once its last lane has passed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_valid_pipe <= {SAT_DELAY{1'b0}};
      sat_commit_pipe <= {SAT_DELAY{1'b0}};
      sat_par_pipe <= {SAT_DELAY{1'b0}};
      rmw_sat_clear <= 2'b00;
    end else begin
      sat_valid_pipe  <= {sat_valid_pipe[SAT_DELAY-2:0], boundary & (mode == TRN_MODE_COHERENT)};
      sat_commit_pipe <= {sat_commit_pipe[SAT_DELAY-2:0], commit_taken};
      if (seq_start || undo_stop || (ram_error && undo_error)) begin
        sat_commit_pipe <= {SAT_DELAY{1'b0}};
      end
      sat_par_pipe  <= {sat_par_pipe[SAT_DELAY-2:0], cur_par};
      rmw_sat_clear <= 2'b00;
      if (sat_valid_pipe[SAT_DELAY-1]) begin
        rmw_sat_clear[sat_par_pipe[SAT_DELAY-1]] <= 1'b1;
      end
      if ((mode == TRN_MODE_FROZEN) && (post == POST_FOLD) && !tag_fold_busy && !tag_scale_load) begin
        rmw_sat_clear[~cur_par] <= 1'b1;
      end
    end
  end

endmodule

// Accumulator pass results, SFD and errors

module trn_pac_result (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    plus_thr,
    false_thr,
    sfd16,
    attempt,
    mode,
    boundary,
    has_ref,
    ref_count,
    coh_strong,
    erased_now,
    commit,
    cur_par,
    cur_level,
    cur_wait,
    cur_test_last,
    pass_count,
    pass_start,
    pass_end,
    pass_time,
    pass_drift,
    post_flush,
    met_dec_valid,
    met_res_valid,
    met_res_par,
    met_res_ratio,
    met_res_dec,
    met_trk_re,
    met_trk_im,
    rmw_ram_double,
    rmw_double_par,
    rmw_read_wait,
    sfd_declare,
    sfd_reject,
    sfd_expire,
    sfd_busy,
    port_double,
    sfd_found,
    level_hit,
    level_ratio,
    band_full,
    step_test,
    ram_error,
    expire_now,
    false_now,
    undo_error,
    undo_stop,
    flush_hold,
    sfd_push,
    sfd_push_ratio,
    sfd_push_dec,
    sfd_push_erased,
    sfd_push_pass,
    sfd_push_slow,
    sfd_push_strong,
    dec_missing,
    pac_sfd,
    pac_sfd_index,
    pac_sfd_time,
    pac_error,
    pac_error_code,
    pac_reject,
    pac_freeze,
    pac_freeze_index,
    pac_trk_valid,
    pac_trk_re,
    pac_trk_im,
    pac_trk_index,
    pac_drift_ref
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire [7:0] plus_thr;
  input wire [7:0] false_thr;
  input wire sfd16;
  input wire attempt;
  input wire [TRN_MODE_W-1:0] mode;
  input wire boundary;
  input wire has_ref;
  input wire [TRN_PAC_N_W-1:0] ref_count;
  input wire coh_strong;
  input wire erased_now;
  input wire commit;
  input wire cur_par;
  input wire cur_level;
  input wire cur_wait;
  input wire cur_test_last;
  input wire [TRN_PAC_PASS_W-1:0] pass_count;
  input wire [TRN_INDEX_W-1:0] pass_start;
  input wire [TRN_INDEX_W-1:0] pass_end;
  input wire [TRN_TIME_W-1:0] pass_time;
  input wire [TRN_PAC_DRIFT_W-1:0] pass_drift;
  input wire post_flush;
  input wire met_dec_valid;
  input wire met_res_valid;
  input wire met_res_par;
  input wire [TRN_PAC_R_W-1:0] met_res_ratio;
  input wire [1:0] met_res_dec;
  input wire [TRN_INDEX_W-1:0] met_trk_re;
  input wire [TRN_INDEX_W-1:0] met_trk_im;
  input wire rmw_ram_double;
  input wire [1:0] rmw_double_par;
  input wire [1:0] rmw_read_wait;
  input wire sfd_declare;
  input wire sfd_reject;
  input wire sfd_expire;
  input wire sfd_busy;
  input wire port_double;
  output reg sfd_found;
  output reg level_hit;
  output reg [TRN_RATIO_W-1:0] level_ratio;
  output wire band_full;
  output wire step_test;
  output wire ram_error;
  output wire expire_now;
  output wire false_now;
  output wire undo_error;
  output wire undo_stop;
  output reg flush_hold;
  output reg sfd_push;
  output reg [TRN_PAC_R_W-1:0] sfd_push_ratio;
  output reg [1:0] sfd_push_dec;
  output reg sfd_push_erased;
  output reg [TRN_PAC_PASS_W-1:0] sfd_push_pass;
  output reg sfd_push_slow;
  output reg sfd_push_strong;
  output reg dec_missing;
  output reg pac_sfd;
  output reg [TRN_INDEX_W-1:0] pac_sfd_index;
  output reg [TRN_TIME_W-1:0] pac_sfd_time;
  output reg pac_error;
  output reg [TRN_CODE_W-1:0] pac_error_code;
  output reg pac_reject;
  output reg pac_freeze;
  output reg [TRN_INDEX_W-1:0] pac_freeze_index;
  output reg pac_trk_valid;
  output reg [TRN_INDEX_W-1:0] pac_trk_re;
  output reg [TRN_INDEX_W-1:0] pac_trk_im;
  output reg [TRN_INDEX_W-1:0] pac_trk_index;
  output reg [TRN_PAC_DRIFT_W-1:0] pac_drift_ref;

  reg error_sent;
  reg freeze_sent;

  // RAM error held back until the results of the pass before it are out
  reg error_wait;

  // Pass result waiting for its metric
  reg rec_valid;
  reg rec_test;
  reg rec_ref;
  reg rec_erased;
  reg rec_par;
  reg rec_level;
  reg rec_wait;
  reg rec_last;
  reg rec_strong;
  reg rec_short;
  reg [TRN_PAC_PASS_W-1:0] rec_pass;
  reg [TRN_INDEX_W-1:0] rec_start;
  reg [TRN_INDEX_W-1:0] rec_end;
  reg [TRN_TIME_W-1:0] rec_time;
  reg [TRN_PAC_DRIFT_W-1:0] rec_drift;

  // Passes counted for the commit rule since pass 0, up to 2 * N_sfd
  reg [5:0] counted;

  // Metric sum of the first test pass, and whether that pass was counted
  reg signed [TRN_PAC_R_W:0] test_sum;
  reg test_counted;

  // SFD candidate
  reg [TRN_INDEX_W-1:0] cand_start;
  reg [TRN_INDEX_W-1:0] cand_end;
  reg [TRN_TIME_W-1:0] cand_time;
  reg [TRN_PAC_DRIFT_W-1:0] cand_drift;

  // Level measured by the last level pass, and the passes in band before it
  reg [TRN_PAC_R_W:0] level_mag;
  reg [1:0] band_run;

  // Wait pass metric at the new level
  localparam integer NORM_NUM_W = TRN_PAC_R_W + 10;
  reg norm_busy;
  reg norm_ready;
  wire norm_start;
  wire norm_done;
  wire signed [TRN_PAC_R_W-1:0] norm_ratio;
  wire [NORM_NUM_W-1:0] norm_num;

  wire coh_boundary;
  wire [TRN_PAC_N_W-1:0] sfd_last;
  wire count_short;
  wire [5:0] count_limit;
  wire [5:0] count_base;
  wire count_pass;
  wire count_due;
  wire step;
  wire metric_ready;
  wire signed [TRN_PAC_R_W-1:0] raw_ratio;
  wire [1:0] raw_dec;
  wire [TRN_PAC_R_W:0] raw_mag;
  wire faint;
  wire is_level;
  wire in_band;
  wire band_hold;
  wire [TRN_PAC_R_W:0] level_next;
  wire signed [TRN_PAC_R_W-1:0] step_ratio;
  wire [1:0] step_dec;
  wire step_false;
  wire signed [TRN_PAC_R_W+1:0] test_first;
  wire signed [TRN_PAC_R_W+1:0] test_next;
  wire signed [TRN_PAC_R_W+1:0] test_total;
  wire signed [TRN_PAC_R_W+1:0] false_single;
  wire signed [TRN_PAC_R_W+1:0] false_double;
  wire signed [TRN_PAC_R_W+1:0] test_limit;
  wire test_any;
  wire own_error;
  wire other_error;
  wire results_busy;

  assign coh_boundary = boundary & (mode == TRN_MODE_COHERENT);

  // N below N_sfd after the commit decision of the ending pass
  assign sfd_last = sfd16 ? TRN_SFD_MAX[TRN_PAC_N_W-1:0] - 1'b1 :
      (TRN_SFD_MAX[TRN_PAC_N_W-1:0] >> 1) - 1'b1;
  assign count_short = (ref_count < sfd_last) | ((ref_count == sfd_last) & ~commit);

  // Result step of a pass once its metric is ready and every read of the pass is decoded
  assign metric_ready = ~rec_ref | (met_res_valid & (met_res_par == rec_par));
  assign step = rec_valid & ~rmw_read_wait[rec_par] & metric_ready & (~rec_wait | norm_ready);
  assign norm_start = rec_valid & rec_wait & metric_ready & ~norm_busy & ~norm_ready;

  // Classify the pass by its own metric
  assign raw_ratio = rec_ref ? met_res_ratio : $signed(TRN_PAC_R_ONE);
  assign raw_dec = rec_ref ? met_res_dec : TRN_TERN_PLUS;
  assign raw_mag = raw_ratio[TRN_PAC_R_W-1] ? (~{raw_ratio[TRN_PAC_R_W-1], raw_ratio} + 1'b1) :
      {1'b0, raw_ratio};
  assign norm_num = {1'b0, raw_mag, 8'd0};
  assign faint = (raw_mag <= {5'd0, plus_thr[7:2]});
  assign is_level = rec_level & rec_ref & ~rec_erased & (raw_dec != TRN_TERN_PLUS) & ~faint;
  assign in_band = rec_ref & ~rec_erased & ~is_level & ~rec_wait & ~faint &
      (raw_mag <= {3'd0, plus_thr});
  assign band_hold = rec_ref & ~rec_erased & ~rec_wait & faint;
  assign level_next = (raw_mag < 11'd16) ? 11'd16 : ((raw_mag > 11'd512) ? 11'd512 : raw_mag);
  assign band_full = (band_run == 2'd3);

  // Count the pass for the commit rule when it is not erased, level or wait
  assign count_limit = sfd16 ? 6'd32 : 6'd16;
  assign count_base = (rec_pass == {TRN_PAC_PASS_W{1'b0}}) ? 6'd0 : counted;
  assign count_pass = ~rec_erased & ~is_level & ~rec_wait;
  assign count_due = count_pass & (count_base == count_limit - 6'd1);

  // A level pass counts as a full symbol, a wait pass at the new level
  assign step_ratio = rec_wait ? norm_ratio : (is_level ? (raw_ratio[TRN_PAC_R_W-1] ? -$signed(
      TRN_PAC_R_ONE
  ) : $signed(
      TRN_PAC_R_ONE
  )) : raw_ratio);
  assign step_dec = rec_wait ? decide(
      norm_ratio
  ) : (is_level ? (raw_ratio[TRN_PAC_R_W-1] ? TRN_TERN_MINUS : TRN_TERN_PLUS) : raw_dec);

  // Test the sum of the test passes that are not erased against FALSE per pass
  assign test_first = test_counted ? {test_sum[TRN_PAC_R_W], test_sum} : {(TRN_PAC_R_W + 2) {1'b0}};
  assign test_next = rec_erased ? {(TRN_PAC_R_W + 2) {1'b0}} : {{2{step_ratio[TRN_PAC_R_W-1]}}, step_ratio};
  assign test_total = test_first + test_next;
  assign false_single = {4'b0000, false_thr};
  assign false_double = {3'b000, false_thr, 1'b0};
  assign test_limit = (test_counted & ~rec_erased) ? false_double : false_single;
  assign test_any = test_counted | ~rec_erased;
  assign step_false = step & rec_test & rec_last & test_any & (test_total > test_limit);
  assign step_test = step & rec_test & rec_last;

  // A read error of the ending pass cancels it, a later one waits for its results
  assign own_error = rec_valid & rmw_double_par[rec_par];
  assign other_error = (rmw_ram_double & ~own_error) | port_double;
  assign results_busy = rec_valid | sfd_push | sfd_busy;
  assign ram_error = attempt & ~error_sent &
      (own_error | ((other_error | error_wait) & ~results_busy));
  assign expire_now = attempt & ~error_sent & sfd_expire;
  assign false_now = attempt & ~error_sent & step_false;
  assign undo_error = own_error & ~rec_test;
  assign undo_stop = (seq_start | seq_stop) & rec_valid & ~rec_test & rmw_read_wait[rec_par];

  // Pass results, SFD and attempt errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sent <= 1'b0;
      flush_hold <= 1'b0;
      sfd_found <= 1'b0;
      freeze_sent <= 1'b0;
      error_wait <= 1'b0;
      rec_valid <= 1'b0;
      rec_test <= 1'b0;
      rec_ref <= 1'b0;
      rec_erased <= 1'b0;
      rec_par <= 1'b0;
      rec_level <= 1'b0;
      rec_wait <= 1'b0;
      rec_last <= 1'b0;
      rec_strong <= 1'b0;
      rec_short <= 1'b0;
      counted <= 6'd0;
      test_sum <= {(TRN_PAC_R_W + 1) {1'b0}};
      test_counted <= 1'b0;
      level_hit <= 1'b0;
      level_ratio <= {TRN_RATIO_W{1'b0}};
      level_mag <= 11'd256;
      band_run <= 2'd0;
      rec_pass <= {TRN_PAC_PASS_W{1'b0}};
      rec_start <= {TRN_INDEX_W{1'b0}};
      rec_end <= {TRN_INDEX_W{1'b0}};
      rec_time <= {TRN_TIME_W{1'b0}};
      rec_drift <= {TRN_PAC_DRIFT_W{1'b0}};
      cand_start <= {TRN_INDEX_W{1'b0}};
      cand_end <= {TRN_INDEX_W{1'b0}};
      cand_time <= {TRN_TIME_W{1'b0}};
      cand_drift <= {TRN_PAC_DRIFT_W{1'b0}};
      sfd_push <= 1'b0;
      sfd_push_ratio <= {TRN_PAC_R_W{1'b0}};
      sfd_push_dec <= 2'b00;
      sfd_push_erased <= 1'b0;
      sfd_push_pass <= {TRN_PAC_PASS_W{1'b0}};
      sfd_push_slow <= 1'b0;
      sfd_push_strong <= 1'b0;
      dec_missing <= 1'b0;
      pac_sfd <= 1'b0;
      pac_sfd_index <= {TRN_INDEX_W{1'b0}};
      pac_sfd_time <= {TRN_TIME_W{1'b0}};
      pac_error <= 1'b0;
      pac_error_code <= TRN_OK;
      pac_reject <= 1'b0;
      pac_freeze <= 1'b0;
      pac_freeze_index <= {TRN_INDEX_W{1'b0}};
      pac_trk_valid <= 1'b0;
      pac_trk_re <= {TRN_INDEX_W{1'b0}};
      pac_trk_im <= {TRN_INDEX_W{1'b0}};
      pac_trk_index <= {TRN_INDEX_W{1'b0}};
      pac_drift_ref <= {TRN_PAC_DRIFT_W{1'b0}};
    end else begin
      sfd_push <= 1'b0;
      level_hit <= 1'b0;
      dec_missing <= 1'b0;
      pac_sfd <= 1'b0;
      pac_error <= 1'b0;
      pac_reject <= 1'b0;
      pac_freeze <= 1'b0;
      pac_trk_valid <= 1'b0;
      flush_hold <= 1'b0;

      if (seq_start) begin
        error_sent <= 1'b0;
        sfd_found <= 1'b0;
        freeze_sent <= 1'b0;
        rec_valid <= 1'b0;
        test_counted <= 1'b0;
        counted <= 6'd0;
        band_run <= 2'd0;
        error_wait <= 1'b0;
        pac_sfd_index <= {TRN_INDEX_W{1'b0}};
        pac_sfd_time <= {TRN_TIME_W{1'b0}};
        pac_drift_ref <= {TRN_PAC_DRIFT_W{1'b0}};
      end else if (seq_stop) begin
        rec_valid  <= 1'b0;
        error_wait <= 1'b0;
      end else if (ram_error) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_RAM;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        rec_valid <= 1'b0;
        flush_hold <= 1'b1;
      end else if (expire_now) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_SFD_TIMEOUT;
        pac_reject <= sfd_reject;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        rec_valid <= 1'b0;
        flush_hold <= 1'b1;
      end else if (false_now) begin
        pac_error <= 1'b1;
        pac_error_code <= TRN_ERR_FALSE_SFD;
        error_sent <= 1'b1;
        error_wait <= 1'b0;
        rec_valid <= 1'b0;
        flush_hold <= 1'b1;
      end else begin
        // Hold a RAM error back while the results of the pass before it are due
        if (attempt && !error_sent && other_error) begin
          error_wait <= 1'b1;
        end

        // Record the ending pass
        if (coh_boundary) begin
          rec_valid <= 1'b1;
          rec_test <= sfd_found;
          rec_ref <= has_ref;
          rec_erased <= erased_now;
          rec_par <= cur_par;
          rec_level <= cur_level & ~sfd_found;
          rec_wait <= cur_wait;
          rec_last <= cur_test_last;
          rec_strong <= coh_strong;
          rec_short <= count_short;
          rec_pass <= pass_count;
          rec_start <= pass_start;
          rec_end <= pass_end;
          rec_time <= pass_time;
          rec_drift <= pass_drift;
          dec_missing <= has_ref & ~met_dec_valid & ~sfd_found;
        end

        // Report the pass once its metric is in
        if (step) begin
          rec_valid <= 1'b0;

          // Keep the first test pass for the sum
          if (rec_test && !rec_last) begin
            test_sum <= {step_ratio[TRN_PAC_R_W-1], step_ratio};
            test_counted <= ~rec_erased;
          end

          if (!rec_test) begin
            // An empty symbol keeps the run, so a drop just before the SFD is still measured
            if (in_band) begin
              band_run <= (band_run == 2'd3) ? band_run : band_run + 2'd1;
            end else if (!band_hold) begin
              band_run <= 2'd0;
            end
            if (is_level) begin
              level_hit   <= 1'b1;
              level_mag   <= level_next;
              level_ratio <= {level_next[TRN_PAC_R_W-1:0], 6'd0};
            end
            if (rec_ref && !rec_erased && (step_dec != 2'b00)) begin
              pac_trk_valid <= 1'b1;
              pac_trk_re <= met_trk_re;
              pac_trk_im <= met_trk_im;
              pac_trk_index <= rec_end + TRN_EVENT_LEAD;
            end
            if (!freeze_sent && rec_ref && (rec_erased || (step_dec != TRN_TERN_PLUS))) begin
              freeze_sent <= 1'b1;
              pac_freeze <= 1'b1;
              pac_freeze_index <= rec_end + TRN_EVENT_LEAD;
            end
            if (!sfd_found) begin
              sfd_push <= 1'b1;
              sfd_push_ratio <= step_ratio;
              sfd_push_dec <= step_dec;
              sfd_push_erased <= rec_erased;
              sfd_push_pass <= rec_pass;
              sfd_push_slow <= rec_strong & rec_short & count_due;
              sfd_push_strong <= rec_strong;
              cand_start <= rec_start;
              cand_end <= rec_end;
              cand_time <= rec_time;
              cand_drift <= rec_drift;

              // Count up to the pass that the commit rule checks
              if (count_base != count_limit) begin
                counted <= count_base + {5'd0, count_pass};
              end
            end
          end
        end

        // SFD found
        if (attempt && !error_sent && !sfd_found && sfd_declare) begin
          sfd_found <= 1'b1;
          pac_sfd <= 1'b1;
          pac_sfd_index <= cand_start;
          pac_sfd_time <= cand_time;
          pac_drift_ref <= cand_drift;
          if (!freeze_sent) begin
            freeze_sent <= 1'b1;
            pac_freeze <= 1'b1;
            pac_freeze_index <= cand_end + TRN_EVENT_LEAD;
          end
        end
        if (attempt && !error_sent && sfd_reject) begin
          pac_reject <= 1'b1;
        end

        // Drop the test pass writes when no rescale pass follows
        if (post_flush) begin
          flush_hold <= 1'b1;
        end
      end
    end
  end

  // Wait pass normaliser, held until its pass reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_busy  <= 1'b0;
      norm_ready <= 1'b0;
    end else if (seq_start || seq_stop || ram_error || expire_now || false_now) begin
      norm_busy  <= 1'b0;
      norm_ready <= 1'b0;
    end else if (step) begin
      norm_ready <= 1'b0;
    end else if (norm_start) begin
      norm_busy <= 1'b1;
    end else if (norm_done) begin
      norm_busy  <= 1'b0;
      norm_ready <= 1'b1;
    end
  end

  // Bring the wait pass metric to the new level, |r| * 256 / level
  trn_pac_div #(
      .NUM_W(NORM_NUM_W),
      .DEN_W(TRN_PAC_R_W + 1)
  ) u_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (seq_start | seq_stop | ram_error | expire_now | false_now),
      .start   (norm_start),
      .num     (norm_num),
      .den     (level_mag),
      .negative(raw_ratio[TRN_PAC_R_W-1]),
      .done    (norm_done),
      .ratio   (norm_ratio)
  );

  // Decision of a metric value
  function automatic [1:0] decide;
    input signed [TRN_PAC_R_W-1:0] value;
    begin
      if (value > $signed({2'b00, plus_thr})) begin
        decide = TRN_TERN_PLUS;
      end else if (value < -$signed({2'b00, plus_thr})) begin
        decide = TRN_TERN_MINUS;
      end else begin
        decide = TRN_TERN_ZERO;
      end
    end
  endfunction

endmodule

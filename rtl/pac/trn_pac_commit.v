// Committed set and its state

module trn_pac_commit (
    clk,
    rst_n,
    seq_start,
    seq_stop,
    ram_error,
    expire_now,
    false_now,
    undo_error,
    undo_stop,
    mode,
    start_quarter,
    coh_boundary,
    sfd_found,
    commit,
    commit_taken,
    take_late,
    cur_par,
    cur_wset,
    cur_shift,
    next_shift,
    pass_drift,
    rmw_par_busy,
    rmw_srch_sat,
    rmw_peak_tap,
    post_drain_done,
    post_sat,
    sat_hit,
    next_count,
    next_set,
    peak,
    peak_follows,
    base_shift,
    pending_shift,
    ref_count,
    read_set,
    port_set,
    rmw_keep,
    rmw_keep_par,
    pac_peak_tap,
    pac_symbols,
    pac_saturated,
    pac_slips,
    pac_drift_sum
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_start;
  input wire seq_stop;
  input wire ram_error;
  input wire expire_now;
  input wire false_now;
  input wire undo_error;
  input wire undo_stop;
  input wire [TRN_MODE_W-1:0] mode;
  input wire [TRN_POS_W-1:0] start_quarter;
  input wire coh_boundary;
  input wire sfd_found;
  input wire commit;
  input wire commit_taken;
  input wire take_late;
  input wire cur_par;
  input wire cur_wset;
  input wire cur_shift;
  input wire next_shift;
  input wire [TRN_PAC_DRIFT_W-1:0] pass_drift;
  input wire [1:0] rmw_par_busy;
  input wire rmw_srch_sat;
  input wire [TRN_POS_W-1:0] rmw_peak_tap;
  input wire post_drain_done;
  input wire post_sat;
  input wire sat_hit;
  output wire [TRN_PAC_N_W-1:0] next_count;
  output wire next_set;
  output reg [TRN_POS_W-1:0] peak;
  output wire peak_follows;
  output reg base_shift;
  output reg pending_shift;
  output reg [TRN_PAC_N_W-1:0] ref_count;
  output reg read_set;
  output wire port_set;
  output wire rmw_keep;
  output reg rmw_keep_par;
  output reg [TRN_POS_W-1:0] pac_peak_tap;
  output reg [TRN_PAC_N_W-1:0] pac_symbols;
  output reg pac_saturated;
  output reg [TRN_PAC_SLIPS_W-1:0] pac_slips;
  output reg [TRN_PAC_DRIFT_SUM_W-1:0] pac_drift_sum;

  localparam [TRN_PAC_SLIPS_W-1:0] SLIPS_MAX = 8'sd127;
  localparam [TRN_PAC_SLIPS_W-1:0] SLIPS_MIN = -8'sd128;

  // Writes of the last commit still in flight
  reg keep_valid;

  // State before the last pass boundary, restored when that pass read an uncorrectable word
  reg prev_read_set;
  reg [TRN_PAC_N_W-1:0] prev_count;
  reg [TRN_POS_W-1:0] prev_peak;
  reg prev_shift;
  reg [TRN_PAC_SLIPS_W-1:0] prev_slips;

  wire shift_after_commit;
  wire [TRN_PAC_DRIFT_SUM_W-1:0] drift_add;

  assign shift_after_commit = commit ? 1'b0 : cur_shift;
  assign next_count = (commit && (ref_count != {TRN_PAC_N_W{1'b1}})) ? ref_count + 1'b1 : ref_count;
  assign next_set = commit ? cur_wset : read_set;

  // Hold the peak on the acquisition peak until four symbols are committed
  assign peak_follows = commit && (next_count >= TRN_PAC_PEAK_SYMBOLS);

  assign drift_add = {
    {(TRN_PAC_DRIFT_SUM_W - TRN_PAC_DRIFT_W) {pass_drift[TRN_PAC_DRIFT_W-1]}}, pass_drift
  };

  assign rmw_keep = keep_valid & ~undo_stop;

  // Ports read the previous set until the last write of a new commit is done
  assign port_set = read_set ^ (keep_valid & rmw_par_busy[rmw_keep_par]);

  // Committed set, count, peak and slips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_shift <= 1'b0;
      ref_count <= {TRN_PAC_N_W{1'b0}};
      peak <= {TRN_POS_W{1'b0}};
      pending_shift <= 1'b0;
      read_set <= 1'b0;
      prev_read_set <= 1'b0;
      prev_count <= {TRN_PAC_N_W{1'b0}};
      prev_peak <= {TRN_POS_W{1'b0}};
      prev_shift <= 1'b0;
      prev_slips <= {TRN_PAC_SLIPS_W{1'b0}};
      pac_peak_tap <= {TRN_POS_W{1'b0}};
      pac_symbols <= {TRN_PAC_N_W{1'b0}};
      pac_saturated <= 1'b0;
      pac_slips <= {TRN_PAC_SLIPS_W{1'b0}};
      pac_drift_sum <= {TRN_PAC_DRIFT_SUM_W{1'b0}};
    end else begin
      if (seq_start) begin
        // Clear the attempt, a stopped pass gives back its set
        ref_count <= {TRN_PAC_N_W{1'b0}};
        peak <= start_quarter;
        pending_shift <= 1'b0;
        pac_peak_tap <= start_quarter;
        pac_symbols <= {TRN_PAC_N_W{1'b0}};
        pac_saturated <= 1'b0;
        pac_slips <= {TRN_PAC_SLIPS_W{1'b0}};
        pac_drift_sum <= {TRN_PAC_DRIFT_SUM_W{1'b0}};
        if (undo_stop) begin
          read_set <= prev_read_set;
        end
      end else if (seq_stop) begin
        if (undo_stop) begin
          restore_boundary();
        end
      end else if (ram_error) begin
        if (undo_error) begin
          restore_boundary();
        end
      end else if (!expire_now && !false_now) begin
        // The test pass ends
        if (coh_boundary && sfd_found) begin
          pending_shift <= base_shift;
        end else if (coh_boundary) begin
          // Commit or discard the ending pass
          base_shift <= shift_after_commit;
          prev_read_set <= read_set;
          prev_count <= ref_count;
          prev_peak <= peak;
          prev_shift <= pending_shift;
          prev_slips <= pac_slips;
          read_set <= next_set;
          ref_count <= next_count;
          pending_shift <= next_shift;
          if (peak_follows) begin
            peak <= rmw_peak_tap;
            pac_peak_tap <= rmw_peak_tap;
          end
          if (commit) begin
            pac_symbols   <= next_count;
            pac_drift_sum <= pac_drift_sum + drift_add;
          end
          if (commit && cur_shift && !take_late) begin
            pac_slips <= sat_slips(pac_slips, 1'b1);
          end else if (take_late && !(commit && cur_shift)) begin
            pac_slips <= sat_slips(pac_slips, 1'b0);
          end
        end

        // Commit the rescale pass
        if (post_drain_done) begin
          read_set <= ~read_set;
          if (ref_count >= TRN_PAC_PEAK_SYMBOLS) begin
            peak <= rmw_peak_tap;
            pac_peak_tap <= rmw_peak_tap;
          end
          pending_shift <= 1'b0;
          if (pending_shift) begin
            pac_slips <= sat_slips(pac_slips, 1'b1);
          end
          if (post_sat) begin
            pac_saturated <= 1'b1;
          end
        end

        // Search saturation and committed saturation
        if (rmw_srch_sat && (mode == TRN_MODE_SEARCH)) begin
          pac_saturated <= 1'b1;
        end
        if (sat_hit) begin
          pac_saturated <= 1'b1;
        end
      end
    end
  end

  // Step the net slip count
  function automatic [TRN_PAC_SLIPS_W-1:0] sat_slips;
    input [TRN_PAC_SLIPS_W-1:0] count;
    input down;
    begin
      if (down) begin
        sat_slips = (count == SLIPS_MIN) ? count : count - 1'b1;
      end else begin
        sat_slips = (count == SLIPS_MAX) ? count : count + 1'b1;
      end
    end
  endfunction

  // Return to the state before the last pass boundary
  task restore_boundary;
    begin
      read_set <= prev_read_set;
      ref_count <= prev_count;
      pac_symbols <= prev_count;
      peak <= prev_peak;
      pac_peak_tap <= prev_peak;
      pending_shift <= prev_shift;
      pac_slips <= prev_slips;
    end
  endtask

  // Keep the writes of a committed pass through a flush until its last lane is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid   <= 1'b0;
      rmw_keep_par <= 1'b0;
    end else if (undo_stop || (ram_error && undo_error)) begin
      keep_valid <= 1'b0;
    end else if (commit_taken) begin
      keep_valid   <= 1'b1;
      rmw_keep_par <= cur_par;
    end else if (!rmw_par_busy[rmw_keep_par]) begin
      keep_valid <= 1'b0;
    end
  end

endmodule

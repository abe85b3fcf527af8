// Sequence unit drift fractions for the timestamp

module trn_sts_drift (
    clk,
    rst_n,
    ctl_state,
    ctl_clear,
    ctl_kill,
    ctl_blocks,
    ctl_reference,
    fe_drift_valid,
    fe_drift_frac,
    fe_drift_index,
    sts_drift_ref,
    sts_drift_sum,
    sts_drift_count
);

  `include "trn_defs.vh"
  `include "trn_sts_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRN_STS_STATE_W-1:0] ctl_state;
  input wire ctl_clear;
  input wire ctl_kill;
  input wire [TRN_STS_BLOCK_W-1:0] ctl_blocks;
  input wire [TRN_STS_POS_W-1:0] ctl_reference;
  input wire fe_drift_valid;
  input wire [TRN_STS_DRIFT_W-1:0] fe_drift_frac;
  input wire [TRN_INDEX_W-1:0] fe_drift_index;
  output reg [TRN_STS_DRIFT_W-1:0] sts_drift_ref;
  output reg [TRN_STS_DSUM_W-1:0] sts_drift_sum;
  output reg [TRN_STS_DCOUNT_W-1:0] sts_drift_count;

  reg event_valid;
  reg [TRN_STS_DRIFT_W-1:0] event_frac;
  reg [TRN_INDEX_W-1:0] event_index;
  reg count_valid;
  reg [TRN_STS_DRIFT_W-1:0] count_frac;

  wire [TRN_STS_POS_W-1:0] offset;
  wire [TRN_STS_POS_W-1:0] span;
  wire on_path;

  // Register the event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_frac  <= {TRN_STS_DRIFT_W{1'b0}};
      event_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      event_valid <= fe_drift_valid;
      event_frac  <= fe_drift_frac;
      event_index <= fe_drift_index;
    end
  end

  // Keep the events on the pulse paths, 0 <= X - R <= 16 (K - 1)
  assign offset = event_index - ctl_reference;
  assign span = {{(TRN_STS_POS_W - TRN_STS_BLOCK_W - TRN_STS_BIT_W - 4) {1'b0}}, ctl_blocks,
                 {(TRN_STS_BIT_W + 4) {1'b0}}} - TRN_STS_PULSE_SPACING[TRN_STS_POS_W-1:0];
  assign on_path = !offset[TRN_STS_POS_W-1] && (offset <= span);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
      count_frac  <= {TRN_STS_DRIFT_W{1'b0}};
    end else begin
      count_valid <= event_valid && on_path && (ctl_state == TRN_STS_RUN) && !ctl_kill;
      count_frac  <= event_frac;
    end
  end

  // Count and sum the kept fractions, the first one is the reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_drift_ref   <= {TRN_STS_DRIFT_W{1'b0}};
      sts_drift_sum   <= {TRN_STS_DSUM_W{1'b0}};
      sts_drift_count <= {TRN_STS_DCOUNT_W{1'b0}};
    end else if (ctl_clear) begin
      sts_drift_ref   <= {TRN_STS_DRIFT_W{1'b0}};
      sts_drift_sum   <= {TRN_STS_DSUM_W{1'b0}};
      sts_drift_count <= {TRN_STS_DCOUNT_W{1'b0}};
    end else if (count_valid && !ctl_kill) begin
      if (sts_drift_count == {TRN_STS_DCOUNT_W{1'b0}}) begin
        sts_drift_ref <= count_frac;
      end
      sts_drift_sum <= sts_drift_sum +
          {{(TRN_STS_DSUM_W - TRN_STS_DRIFT_W) {count_frac[TRN_STS_DRIFT_W-1]}}, count_frac};
      sts_drift_count <= sts_drift_count + 1'b1;
    end
  end

endmodule

// Gain tag queue and scale fold

module trn_pac_tagq (
    clk,
    rst_n,
    clear,
    push,
    push_index,
    push_ratio,
    fold_run,
    fold_limit,
    fold_floor,
    end_index,
    scale_load,
    scale_value,
    level_valid,
    level_ratio,
    scale,
    fold_hit,
    fold_busy,
    head_before_end
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push;
  input wire [TRN_INDEX_W-1:0] push_index;
  input wire [TRN_RATIO_W-1:0] push_ratio;
  input wire fold_run;
  input wire [TRN_INDEX_W-1:0] fold_limit;
  input wire [TRN_INDEX_W-1:0] fold_floor;
  input wire [TRN_INDEX_W-1:0] end_index;
  input wire scale_load;
  input wire [TRN_PAC_SCALE_W-1:0] scale_value;
  input wire level_valid;
  input wire [TRN_RATIO_W-1:0] level_ratio;
  output reg [TRN_PAC_SCALE_W-1:0] scale;
  output reg fold_hit;
  output wire fold_busy;
  output reg head_before_end;

  localparam integer PROD_W = TRN_PAC_SCALE_W + TRN_RATIO_W;

  reg [TRN_INDEX_W-1:0] tag_index[0:TRN_PAC_TAG_DEPTH-1];
  reg [TRN_RATIO_W-1:0] tag_ratio[0:TRN_PAC_TAG_DEPTH-1];
  reg [TRN_PAC_TAG_DEPTH-1:0] tag_valid;
  reg mult_busy;
  reg level_pending;
  reg [TRN_RATIO_W-1:0] level_value;
  reg [PROD_W-1:0] product;
  integer slot_0;

  wire [TRN_INDEX_W-1:0] head_minus_limit;
  wire [TRN_INDEX_W-1:0] head_minus_floor;
  wire [TRN_INDEX_W-1:0] head_minus_end;
  wire head_due;
  wire pop;
  wire full;
  wire level_fold;
  // The fraction bits of the rounded product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRN_PAC_TAG_DEPTH-1:0] valid_above;
  wire [TRN_PAC_TAG_DEPTH-1:0] valid_below;

  assign valid_above = {1'b0, tag_valid[TRN_PAC_TAG_DEPTH-1:1]};
  assign valid_below = {tag_valid[TRN_PAC_TAG_DEPTH-2:0], 1'b1};

  assign head_minus_limit = tag_index[0] - fold_limit;
  assign head_minus_floor = tag_index[0] - fold_floor;
  assign head_minus_end = tag_index[0] - end_index;
  assign head_due = tag_valid[0] & (head_minus_limit[TRN_INDEX_W-1] | (head_minus_limit == {TRN_INDEX_W{1'b0}}));
  assign pop = fold_run & head_due & ~mult_busy & ~scale_load;
  assign full = tag_valid[TRN_PAC_TAG_DEPTH-1];
  assign fold_busy = head_due | mult_busy | level_pending;

  // Fold a measured level once the due tags are folded
  assign level_fold = fold_run & level_pending & ~head_due & ~mult_busy & ~scale_load;
  assign rounded = {1'b0, product} + (1 << (TRN_PAC_SCALE_FRAC - 1));

  // Queue the tags in arrival order, a full queue loses its oldest
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {TRN_PAC_TAG_DEPTH{1'b0}};
      for (slot_0 = 0; slot_0 < TRN_PAC_TAG_DEPTH; slot_0 = slot_0 + 1) begin
        tag_index[slot_0] <= {TRN_INDEX_W{1'b0}};
        tag_ratio[slot_0] <= {TRN_RATIO_W{1'b0}};
      end
    end else if (clear) begin
      tag_valid <= {TRN_PAC_TAG_DEPTH{1'b0}};
    end else if (pop || (push && full)) begin
      for (slot_0 = 0; slot_0 < TRN_PAC_TAG_DEPTH - 1; slot_0 = slot_0 + 1) begin
        tag_index[slot_0] <= tag_index[slot_0+1];
        tag_ratio[slot_0] <= tag_ratio[slot_0+1];
        tag_valid[slot_0] <= tag_valid[slot_0+1];
      end
      tag_valid[TRN_PAC_TAG_DEPTH-1] <= 1'b0;
      if (push) begin
        for (slot_0 = 0; slot_0 < TRN_PAC_TAG_DEPTH; slot_0 = slot_0 + 1) begin
          if (tag_valid[slot_0] && !valid_above[slot_0]) begin
            tag_index[slot_0] <= push_index;
            tag_ratio[slot_0] <= push_ratio;
            tag_valid[slot_0] <= 1'b1;
          end
        end
      end
    end else if (push) begin
      for (slot_0 = TRN_PAC_TAG_DEPTH - 1; slot_0 >= 0; slot_0 = slot_0 - 1) begin
        if (!tag_valid[slot_0] && valid_below[slot_0]) begin
          tag_index[slot_0] <= push_index;
          tag_ratio[slot_0] <= push_ratio;
          tag_valid[slot_0] <= 1'b1;
        end
      end
    end
  end

  // Fold one tag every two cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_busy <= 1'b0;
      product <= {PROD_W{1'b0}};
      scale <= TRN_PAC_SCALE_ONE;
      fold_hit <= 1'b0;
    end else begin
      fold_hit <= 1'b0;
      if (clear) begin
        mult_busy <= 1'b0;
        scale <= TRN_PAC_SCALE_ONE;
      end else if (scale_load) begin
        mult_busy <= 1'b0;
        scale <= scale_value;
      end else if (mult_busy) begin
        mult_busy <= 1'b0;
        if (rounded[PROD_W:TRN_PAC_SCALE_FRAC] > {{(PROD_W - TRN_PAC_SCALE_FRAC - TRN_PAC_SCALE_W + 1) {1'b0}}, TRN_PAC_SCALE_MAX}) begin
          scale <= TRN_PAC_SCALE_MAX;
        end else begin
          scale <= rounded[TRN_PAC_SCALE_FRAC+:TRN_PAC_SCALE_W];
        end
      end else if (pop && !head_minus_floor[TRN_INDEX_W-1] && (head_minus_floor != {TRN_INDEX_W{1'b0}})) begin
        mult_busy <= 1'b1;
        product   <= scale * tag_ratio[0];
        fold_hit  <= 1'b1;
      end else if (level_fold) begin
        mult_busy <= 1'b1;
        product   <= scale * level_value;
      end
    end
  end

  // Hold a measured level until it is folded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_pending <= 1'b0;
      level_value   <= {TRN_RATIO_W{1'b0}};
    end else if (clear) begin
      level_pending <= 1'b0;
    end else if (level_valid) begin
      level_pending <= 1'b1;
      level_value   <= level_ratio;
    end else if (level_fold) begin
      level_pending <= 1'b0;
    end
  end

  // Compare the oldest tag with the end of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_before_end <= 1'b0;
    end else begin
      head_before_end <= tag_valid[0] & head_minus_end[TRN_INDEX_W-1] & ~clear;
    end
  end

endmodule

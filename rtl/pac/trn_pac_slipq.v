// Drift slip queue

module trn_pac_slipq (
    clk,
    rst_n,
    clear,
    push,
    push_index,
    push_late,
    pop,
    head_valid,
    head_index,
    head_late
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push;
  input wire [TRN_INDEX_W-1:0] push_index;
  input wire push_late;
  input wire pop;
  output wire head_valid;
  output wire [TRN_INDEX_W-1:0] head_index;
  output wire head_late;

  reg [TRN_INDEX_W-1:0] slip_index[0:TRN_PAC_SLIP_DEPTH-1];
  reg [TRN_PAC_SLIP_DEPTH-1:0] slip_late;
  reg [TRN_PAC_SLIP_DEPTH-1:0] slip_valid;
  wire [TRN_PAC_SLIP_DEPTH-1:0] valid_above;
  wire [TRN_PAC_SLIP_DEPTH-1:0] valid_below;
  wire full;
  integer slot_0;

  assign valid_above = {1'b0, slip_valid[TRN_PAC_SLIP_DEPTH-1:1]};
  assign valid_below = {slip_valid[TRN_PAC_SLIP_DEPTH-2:0], 1'b1};
  assign full = slip_valid[TRN_PAC_SLIP_DEPTH-1];

  // Queue the slips, a slip that finds the queue full is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_valid <= {TRN_PAC_SLIP_DEPTH{1'b0}};
      slip_late  <= {TRN_PAC_SLIP_DEPTH{1'b0}};
      for (slot_0 = 0; slot_0 < TRN_PAC_SLIP_DEPTH; slot_0 = slot_0 + 1) begin
        slip_index[slot_0] <= {TRN_INDEX_W{1'b0}};
      end
    end else if (clear) begin
      slip_valid <= {TRN_PAC_SLIP_DEPTH{1'b0}};
    end else if (pop && slip_valid[0]) begin
      for (slot_0 = 0; slot_0 < TRN_PAC_SLIP_DEPTH - 1; slot_0 = slot_0 + 1) begin
        slip_index[slot_0] <= slip_index[slot_0+1];
        slip_late[slot_0]  <= slip_late[slot_0+1];
        slip_valid[slot_0] <= slip_valid[slot_0+1];
      end
      slip_valid[TRN_PAC_SLIP_DEPTH-1] <= 1'b0;
      if (push) begin
        for (slot_0 = 0; slot_0 < TRN_PAC_SLIP_DEPTH; slot_0 = slot_0 + 1) begin
          if (slip_valid[slot_0] && !valid_above[slot_0]) begin
            slip_index[slot_0] <= push_index;
            slip_late[slot_0]  <= push_late;
            slip_valid[slot_0] <= 1'b1;
          end
        end
      end
    end else if (push && !full) begin
      for (slot_0 = 0; slot_0 < TRN_PAC_SLIP_DEPTH; slot_0 = slot_0 + 1) begin
        if (!slip_valid[slot_0] && valid_below[slot_0]) begin
          slip_index[slot_0] <= push_index;
          slip_late[slot_0]  <= push_late;
          slip_valid[slot_0] <= 1'b1;
        end
      end
    end
  end

  assign head_valid = slip_valid[0];
  assign head_index = slip_index[0];
  assign head_late  = slip_late[0];

endmodule

// Trnava-UWB shared functions

// STS block count held to its range
function automatic [TRN_STS_BLOCK_W-1:0] trn_sts_blocks_clamp;
  input [TRN_STS_BLOCK_W-1:0] blocks;
  begin
    if (blocks < TRN_STS_BLOCKS_MIN[TRN_STS_BLOCK_W-1:0]) begin
      trn_sts_blocks_clamp = TRN_STS_BLOCKS_MIN[TRN_STS_BLOCK_W-1:0];
    end else if (blocks > TRN_STS_BLOCKS_MAX[TRN_STS_BLOCK_W-1:0]) begin
      trn_sts_blocks_clamp = TRN_STS_BLOCKS_MAX[TRN_STS_BLOCK_W-1:0];
    end else begin
      trn_sts_blocks_clamp = blocks;
    end
  end
endfunction

// Offset of a lane from lane 0, moved by a slip in this cycle at or before it
function automatic [TRN_LANE_OFFSET_W-1:0] trn_lane_offset;
  input [1:0] lane;
  input slip;
  input late;
  input [1:0] slip_lane;
  begin
    trn_lane_offset = {1'b0, lane};
    if (slip && lane >= slip_lane) begin
      trn_lane_offset = late ? trn_lane_offset - 1'b1 : trn_lane_offset + 1'b1;
    end
  end
endfunction

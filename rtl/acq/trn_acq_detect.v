// Search detector

module trn_acq_detect (
    clk,
    rst_n,
    clear,
    enable,
    period,
    open_index,
    restart_span,
    confirm,
    tag_enable,
    testing,
    block,
    fe_tag_valid,
    fe_tag_index,
    fe_tag_ratio,
    pac_srch_valid,
    pac_srch_sum,
    pac_srch_pos,
    pac_srch_index,
    floor_value,
    floor_pass,
    floor_valid,
    floor_done,
    thr_value,
    thr_pass,
    thr_valid,
    pass_end,
    pass_sum,
    pass_number,
    candidate,
    candidate_index,
    candidate_pos,
    candidate_strong,
    strong_wait,
    request,
    request_far,
    search_restart,
    search_origin,
    stream_gap,
    thr_late,
    floor_late
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_acq_defs.vh"

  localparam [1:0] SEL_LANE0 = 2'd0;
  localparam [1:0] SEL_LANE1 = 2'd1;
  localparam [1:0] SEL_LANE2 = 2'd2;
  localparam [1:0] SEL_RUN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire enable;
  input wire [ACQ_P_W-1:0] period;
  input wire [TRN_INDEX_W-1:0] open_index;
  input wire [ACQ_P_W-1:0] restart_span;
  input wire [TRN_ACQ_CONFIRM_W-1:0] confirm;
  input wire tag_enable;
  input wire testing;
  input wire block;
  input wire fe_tag_valid;
  input wire [TRN_INDEX_W-1:0] fe_tag_index;
  input wire [TRN_RATIO_W-1:0] fe_tag_ratio;
  input wire [TRN_LANES-1:0] pac_srch_valid;
  input wire [TRN_LANES*TRN_ESUM_W-1:0] pac_srch_sum;
  input wire [TRN_LANES*TRN_POS_W-1:0] pac_srch_pos;
  input wire [TRN_INDEX_W-1:0] pac_srch_index;
  input wire [ACQ_MEAN_W-1:0] floor_value;
  input wire [ACQ_PASS_W-1:0] floor_pass;
  input wire floor_valid;
  input wire floor_done;
  input wire [ACQ_THRV_W-1:0] thr_value;
  input wire [ACQ_PASS_W-1:0] thr_pass;
  input wire thr_valid;
  output reg pass_end;
  output reg [ACQ_PSUM_W-1:0] pass_sum;
  output reg [ACQ_PASS_W-1:0] pass_number;
  output wire candidate;
  output wire [TRN_INDEX_W-1:0] candidate_index;
  output wire [TRN_POS_W-1:0] candidate_pos;
  output reg candidate_strong;
  output reg strong_wait;
  output reg request;
  output reg request_far;
  output reg search_restart;
  output reg [TRN_INDEX_W-1:0] search_origin;
  output wire stream_gap;
  output wire thr_late;
  output wire floor_late;

  // Returned sums, stage 0
  reg [TRN_LANES-1:0] valid_s0;
  reg [TRN_LANES*TRN_ESUM_W-1:0] sum_s0;
  reg [TRN_LANES*TRN_POS_W-1:0] pos_s0;
  reg [TRN_INDEX_W-1:0] index_s0;
  reg started;

  // Clipped sums, stage 1
  reg [ACQ_PASS_W-1:0] clip_pass;
  reg [TRN_ESUM_W-1:0] clip_run;
  wire [TRN_ESUM_W-1:0] clip_next;
  wire [ACQ_PASS_W-1:0] clip_pass_next;
  wire [TRN_LANES-1:0] end_s0;
  wire [TRN_LANES-1:0] new_s0;
  wire [TRN_LANES*TRN_ESUM_W-1:0] clipped_s0;
  reg [TRN_LANES-1:0] valid_s1;
  reg [TRN_LANES*TRN_ESUM_W-1:0] element_s1;
  reg [TRN_LANES*TRN_ESUM_W-1:0] clipped_s1;
  reg [TRN_LANES*TRN_POS_W-1:0] pos_s1;
  reg [TRN_INDEX_W-1:0] index_s1;

  // Pass tracking, stage 2
  reg run_empty;
  reg [TRN_ESUM_W-1:0] run_max;
  reg [TRN_POS_W-1:0] run_pos;
  reg [TRN_INDEX_W-1:0] run_index;
  reg [ACQ_PSUM_W-1:0] run_sum;
  reg [ACQ_PASS_W-1:0] pass_count;
  reg [TRN_ESUM_W-1:0] end_max;
  reg [TRN_POS_W-1:0] end_pos;
  reg [TRN_INDEX_W-1:0] end_index;
  reg [TRN_INDEX_W-1:0] end_last;
  reg end_quiet;
  reg end_search_restart;

  // Gain steps
  reg tag_valid_r;
  reg [TRN_INDEX_W-1:0] tag_index_r;
  reg [TRN_INDEX_W-1:0] tag_restart_r;
  reg step_pending;
  reg [TRN_INDEX_W-1:0] step_first;
  reg [TRN_INDEX_W-1:0] step_last;
  reg [TRN_INDEX_W-1:0] step_quiet_end;
  reg quiet_s1;
  reg restart_s1;
  wire [TRN_LANES-1:0] lane_quiet;
  wire [TRN_LANES-1:0] lane_restart;
  wire tag_counts;
  wire quiet_s0;
  wire restart_s0;

  // Search restarts
  reg search_pending;
  reg [TRN_INDEX_W-1:0] search_last;
  reg search_restart_s1;
  wire [TRN_LANES-1:0] lane_search_restart;
  wire search_restart_s0;
  wire renumber_s0;

  // Decision, stage 3
  reg [ACQ_COUNT_W-1:0] confirm_count;
  reg [TRN_POS_W-1:0] last_pos;
  reg hold;

  // Candidate, stage 4
  reg [TRN_INDEX_W-1:0] request_index;
  reg [TRN_POS_W-1:0] request_pos;
  reg [TRN_INDEX_W-1:0] request_origin;
  reg [TRN_POS_W-1:0] test_pos;
  reg [ACQ_P_W:0] restart_reach;
  reg [ACQ_P_W-1:0] far_limit;

  integer lane;
  genvar lane_gen;

  // Register the returned sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= {TRN_LANES{1'b0}};
      sum_s0   <= {(TRN_LANES * TRN_ESUM_W) {1'b0}};
      pos_s0   <= {(TRN_LANES * TRN_POS_W) {1'b0}};
      index_s0 <= {TRN_INDEX_W{1'b0}};
    end else begin
      valid_s0 <= (enable && !clear) ? pac_srch_valid : {TRN_LANES{1'b0}};
      sum_s0   <= pac_srch_sum;
      pos_s0   <= pac_srch_pos;
      index_s0 <= pac_srch_index;
    end
  end

  // Flag a lane missing after the stream has started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (clear || !enable) begin
      started <= 1'b0;
    end else if (|valid_s0) begin
      started <= 1'b1;
    end
  end

  assign stream_gap = enable && (started ? (valid_s0 != {TRN_LANES{1'b1}}) :
      ((valid_s0[0] && !valid_s0[1]) || (valid_s0[1] && !valid_s0[2])));

  // Find the lane that ends a pass and the lanes after it
  wire [ACQ_P_W-1:0] last_position = period - {{(ACQ_P_W - 1) {1'b0}}, 1'b1};

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_end
      assign end_s0[lane_gen] = valid_s0[lane_gen] &&
          ({1'b0, pos_s0[lane_gen*TRN_POS_W+:TRN_POS_W]} == last_position);
    end
  endgenerate

  assign new_s0[0] = 1'b0;
  assign new_s0[1] = end_s0[0];
  assign new_s0[2] = end_s0[0] | end_s0[1];

  // Register the up steps and the index where their clean magnitudes start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_r   <= 1'b0;
      tag_index_r   <= {TRN_INDEX_W{1'b0}};
      tag_restart_r <= {TRN_INDEX_W{1'b0}};
    end else begin
      tag_valid_r   <= fe_tag_valid && (fe_tag_ratio > ACQ_RATIO_ONE) && !clear;
      tag_index_r   <= fe_tag_index;
      tag_restart_r <= fe_tag_index + {{(TRN_INDEX_W - ACQ_P_W) {1'b0}}, restart_span};
    end
  end

  assign tag_counts = tag_valid_r && tag_enable && !clear && ($signed(
      tag_restart_r - open_index
  ) > 0);

  // Compare the index of each lane with the range, one add per compare
  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_range
      wire [TRN_INDEX_W-1:0] from_first = index_s0 - step_first + lane_gen;
      wire [TRN_INDEX_W-1:0] from_quiet_end = index_s0 - step_quiet_end + lane_gen;
      wire [TRN_INDEX_W-1:0] from_last = index_s0 - step_last + lane_gen;
      wire [TRN_INDEX_W-1:0] from_search = index_s0 - search_last + lane_gen;
      assign lane_quiet[lane_gen] = end_s0[lane_gen] && !from_first[TRN_INDEX_W-1] &&
          from_quiet_end[TRN_INDEX_W-1];
      assign lane_restart[lane_gen] = end_s0[lane_gen] && !from_last[TRN_INDEX_W-1];
      assign lane_search_restart[lane_gen] = end_s0[lane_gen] && !from_search[TRN_INDEX_W-1];
    end
  endgenerate

  // Quiet a pass that holds a stepped magnitude and starts before the clean one, then restart
  assign quiet_s0 = step_pending && (|lane_quiet);
  assign restart_s0 = step_pending && (|lane_restart);
  assign search_restart_s0 = search_pending && (|lane_search_restart);
  assign renumber_s0 = restart_s0 || search_restart_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending   <= 1'b0;
      step_first     <= {TRN_INDEX_W{1'b0}};
      step_last      <= {TRN_INDEX_W{1'b0}};
      step_quiet_end <= {TRN_INDEX_W{1'b0}};
      quiet_s1       <= 1'b0;
      restart_s1     <= 1'b0;
    end else begin
      quiet_s1   <= quiet_s0 && !clear;
      restart_s1 <= restart_s0 && !clear;
      if (clear) begin
        step_pending <= 1'b0;
      end else if (tag_counts) begin
        step_pending   <= 1'b1;
        step_last      <= tag_restart_r - 32'd1;
        step_quiet_end <= tag_restart_r + {{(TRN_INDEX_W - ACQ_P_W) {1'b0}}, period} - 32'd1;
        if (!step_pending || restart_s0) begin
          step_first <= tag_index_r + ACQ_STEP_FIRST;
        end
      end else if (restart_s0) begin
        step_pending <= 1'b0;
      end
    end
  end

  // Number the passes again from the restart origin, which starts a pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pending    <= 1'b0;
      search_last       <= {TRN_INDEX_W{1'b0}};
      search_restart_s1 <= 1'b0;
    end else begin
      search_restart_s1 <= search_restart_s0 && !clear;
      if (clear) begin
        search_pending <= 1'b0;
      end else if (search_restart) begin
        search_pending <= 1'b1;
        search_last    <= search_origin - 32'd1;
      end else if (search_restart_s0) begin
        search_pending <= 1'b0;
      end
    end
  end

  // Clip at 16 times the floor of two passes before, not in the first two passes. The lanes
  // after a restarting end belong to pass 1, so they take the open clip in the same cycle.
  assign clip_pass_next = renumber_s0 ? 6'd1 :
      (clip_pass == {ACQ_PASS_W{1'b1}}) ? clip_pass : clip_pass + 1'b1;
  assign clip_next = (clip_pass_next < ACQ_CLIP_FIRST) ? {TRN_ESUM_W{1'b1}} :
      (floor_value >= ACQ_CLIP_OPEN) ? {TRN_ESUM_W{1'b1}} :
      {floor_value[TRN_ESUM_W-ACQ_CLIP_SHIFT-1:0], {ACQ_CLIP_SHIFT{1'b0}}};

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_clip
      wire [TRN_ESUM_W-1:0] element = sum_s0[lane_gen*TRN_ESUM_W+:TRN_ESUM_W];
      wire [TRN_ESUM_W-1:0] clip = new_s0[lane_gen] ? clip_next : clip_run;
      assign clipped_s0[lane_gen*TRN_ESUM_W+:TRN_ESUM_W] = (element > clip) ? clip : element;
    end
  endgenerate

  // The floor of the pass before the ending one must be known when the clip moves on
  assign floor_late = (|end_s0) && (clip_pass_next >= ACQ_CLIP_FIRST) &&
      !(floor_valid && ((floor_pass + 1'b1 == clip_pass) || (clip_pass == {ACQ_PASS_W{1'b1}})));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_pass <= 6'd1;
      clip_run  <= {TRN_ESUM_W{1'b1}};
    end else if (clear) begin
      clip_pass <= 6'd1;
      clip_run  <= {TRN_ESUM_W{1'b1}};
    end else if (|end_s0) begin
      clip_pass <= clip_pass_next;
      clip_run  <= clip_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= {TRN_LANES{1'b0}};
      element_s1 <= {(TRN_LANES * TRN_ESUM_W) {1'b0}};
      clipped_s1 <= {(TRN_LANES * TRN_ESUM_W) {1'b0}};
      pos_s1     <= {(TRN_LANES * TRN_POS_W) {1'b0}};
      index_s1   <= {TRN_INDEX_W{1'b0}};
    end else begin
      valid_s1   <= clear ? {TRN_LANES{1'b0}} : valid_s0;
      element_s1 <= sum_s0;
      clipped_s1 <= clipped_s0;
      pos_s1     <= pos_s0;
      index_s1   <= index_s0;
    end
  end

  // Compare the elements with each other and with the running maximum
  wire [TRN_ESUM_W-1:0] element0 = element_s1[0*TRN_ESUM_W+:TRN_ESUM_W];
  wire [TRN_ESUM_W-1:0] element1 = element_s1[1*TRN_ESUM_W+:TRN_ESUM_W];
  wire [TRN_ESUM_W-1:0] element2 = element_s1[2*TRN_ESUM_W+:TRN_ESUM_W];
  wire above0_run = element0 > run_max;
  wire above1_run = element1 > run_max;
  wire above2_run = element2 > run_max;
  wire above1_0 = element1 > element0;
  wire above2_0 = element2 > element0;
  wire above2_1 = element2 > element1;
  wire [TRN_LANES-1:0] lane_end;

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_lane_end
      assign lane_end[lane_gen] = valid_s1[lane_gen] &&
          ({1'b0, pos_s1[lane_gen*TRN_POS_W+:TRN_POS_W]} == last_position);
    end
  endgenerate

  // Fold the three lanes into the running and the ended pass, the first on a tie
  reg fold_empty;
  reg [1:0] fold_select;
  reg [1:0] end_select;
  reg fold_ended;
  reg [TRN_LANES-1:0] in_old;
  reg [TRN_LANES-1:0] in_new;
  reg fold_above;

  always @(*) begin
    fold_empty = run_empty;
    fold_select = SEL_RUN;
    end_select = SEL_RUN;
    fold_ended = 1'b0;
    in_old = {TRN_LANES{1'b0}};
    in_new = {TRN_LANES{1'b0}};
    for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
      case (lane)
        0: fold_above = above0_run;
        1: fold_above = (fold_select == SEL_LANE0) ? above1_0 : above1_run;
        default:
        fold_above = (fold_select == SEL_LANE0) ? above2_0 :
            (fold_select == SEL_LANE1) ? above2_1 : above2_run;
      endcase
      if (valid_s1[lane]) begin
        if (fold_ended) begin
          in_new[lane] = 1'b1;
        end else begin
          in_old[lane] = 1'b1;
        end
        if (fold_empty || fold_above) begin
          fold_select = lane[1:0];
          fold_empty  = 1'b0;
        end
        if (lane_end[lane]) begin
          end_select  = fold_select;
          fold_ended  = 1'b1;
          fold_empty  = 1'b1;
          fold_select = SEL_RUN;
        end
      end
    end
  end

  // Select values by lane
  reg [ TRN_ESUM_W-1:0] end_value;
  reg [  TRN_POS_W-1:0] end_position;
  reg [TRN_INDEX_W-1:0] end_idx;
  reg [ TRN_ESUM_W-1:0] next_value;
  reg [  TRN_POS_W-1:0] next_position;
  reg [TRN_INDEX_W-1:0] next_idx;

  always @(*) begin
    case (end_select)
      SEL_LANE0: begin
        end_value = element0;
        end_position = pos_s1[0*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1;
      end
      SEL_LANE1: begin
        end_value = element1;
        end_position = pos_s1[1*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1 + 32'd1;
      end
      SEL_LANE2: begin
        end_value = element2;
        end_position = pos_s1[2*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1 + 32'd2;
      end
      default: begin
        end_value = run_max;
        end_position = run_pos;
        end_idx = run_index;
      end
    endcase
    case (fold_select)
      SEL_LANE0: begin
        next_value = element0;
        next_position = pos_s1[0*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1;
      end
      SEL_LANE1: begin
        next_value = element1;
        next_position = pos_s1[1*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1 + 32'd1;
      end
      SEL_LANE2: begin
        next_value = element2;
        next_position = pos_s1[2*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1 + 32'd2;
      end
      default: begin
        next_value = run_max;
        next_position = run_pos;
        next_idx = run_index;
      end
    endcase
  end

  // Index of the element that ends the pass
  wire [TRN_INDEX_W-1:0] end_element_index = lane_end[0] ? index_s1 :
      lane_end[1] ? index_s1 + 32'd1 : index_s1 + 32'd2;

  // Add the clipped elements of the ended and of the running pass
  wire [4*ACQ_PSUM_W-1:0] old_operands;
  wire [3*ACQ_PSUM_W-1:0] new_operands;
  wire [ACQ_PSUM_W-1:0] old_carry_save;
  wire [ACQ_PSUM_W-1:0] old_carry;
  wire [ACQ_PSUM_W-1:0] new_carry_save;
  wire [ACQ_PSUM_W-1:0] new_carry;
  wire [ACQ_PSUM_W-1:0] old_total;
  wire [ACQ_PSUM_W-1:0] new_total;

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_sum
      assign old_operands[lane_gen*ACQ_PSUM_W+:ACQ_PSUM_W] = in_old[lane_gen] ? {
        {(ACQ_PSUM_W - TRN_ESUM_W) {1'b0}}, clipped_s1[lane_gen*TRN_ESUM_W+:TRN_ESUM_W]
      } : {ACQ_PSUM_W{1'b0}};
      assign new_operands[lane_gen*ACQ_PSUM_W+:ACQ_PSUM_W] = in_new[lane_gen] ? {
        {(ACQ_PSUM_W - TRN_ESUM_W) {1'b0}}, clipped_s1[lane_gen*TRN_ESUM_W+:TRN_ESUM_W]
      } : {ACQ_PSUM_W{1'b0}};
    end
  endgenerate

  assign old_operands[3*ACQ_PSUM_W+:ACQ_PSUM_W] = run_sum;

  trn_acq_csa_tree #(
      .COUNT(4),
      .WIDTH(ACQ_PSUM_W)
  ) old_tree (
      .operands(old_operands),
      .sum     (old_carry_save),
      .carry   (old_carry)
  );

  trn_acq_csa_tree #(
      .COUNT(3),
      .WIDTH(ACQ_PSUM_W)
  ) new_tree (
      .operands(new_operands),
      .sum     (new_carry_save),
      .carry   (new_carry)
  );

  assign old_total = old_carry_save + old_carry;
  assign new_total = new_carry_save + new_carry;

  // Track the running pass and hand out the ended one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_empty <= 1'b1;
      run_max <= {TRN_ESUM_W{1'b0}};
      run_pos <= {TRN_POS_W{1'b0}};
      run_index <= {TRN_INDEX_W{1'b0}};
      run_sum <= {ACQ_PSUM_W{1'b0}};
      pass_count <= {ACQ_PASS_W{1'b0}};
      pass_end <= 1'b0;
      pass_sum <= {ACQ_PSUM_W{1'b0}};
      pass_number <= {ACQ_PASS_W{1'b0}};
      end_max <= {TRN_ESUM_W{1'b0}};
      end_pos <= {TRN_POS_W{1'b0}};
      end_index <= {TRN_INDEX_W{1'b0}};
      end_last <= {TRN_INDEX_W{1'b0}};
      end_quiet <= 1'b0;
      end_search_restart <= 1'b0;
    end else if (clear) begin
      run_empty <= 1'b1;
      run_max <= {TRN_ESUM_W{1'b0}};
      run_sum <= {ACQ_PSUM_W{1'b0}};
      pass_count <= {ACQ_PASS_W{1'b0}};
      pass_end <= 1'b0;
    end else begin
      pass_end <= fold_ended;
      if (!fold_empty) begin
        run_max   <= next_value;
        run_pos   <= next_position;
        run_index <= next_idx;
      end
      run_empty <= fold_empty;
      if (fold_ended) begin
        run_sum <= new_total;
        pass_sum <= old_total;
        end_max <= end_value;
        end_pos <= end_position;
        end_index <= end_idx;
        end_last <= end_element_index;
        end_quiet <= quiet_s1;
        end_search_restart <= search_restart_s1;
        if (restart_s1 || search_restart_s1) begin
          pass_count <= {ACQ_PASS_W{1'b0}};
        end else if (pass_count != {ACQ_PASS_W{1'b1}}) begin
          pass_count <= pass_count + 1'b1;
        end
        pass_number <= (pass_count != {ACQ_PASS_W{1'b1}}) ? pass_count + 1'b1 : pass_count;
      end else begin
        run_sum <= old_total;
      end
    end
  end

  // Test the ended pass against its threshold
  wire threshold_ready = thr_valid && (thr_pass == pass_number);
  wire crossing = (pass_number >= 6'd2) && !end_quiet && threshold_ready &&
      ({{(ACQ_THRV_W - TRN_ESUM_W) {1'b0}}, end_max} > thr_value);
  wire [TRN_POS_W:0] pos_step = {1'b0, end_pos} - {1'b0, last_pos};
  wire [ACQ_P_W-1:0] wrap_up = period - {{(ACQ_P_W - 1) {1'b0}}, 1'b1};
  wire [ACQ_P_W-1:0] wrap_down = {{(ACQ_P_W - 1) {1'b0}}, 1'b1} - period;
  wire near = (pos_step == 11'd0) || (pos_step == 11'd1) || (pos_step == {(TRN_POS_W + 1) {1'b1}}) ||
      (pos_step == wrap_up) || (pos_step == wrap_down);
  wire [ACQ_COUNT_W-1:0] count_up = (confirm_count == {ACQ_COUNT_W{1'b1}}) ? confirm_count :
      confirm_count + 1'b1;
  wire [ACQ_COUNT_W-1:0] count_next = !crossing ? {ACQ_COUNT_W{1'b0}} :
      ((confirm_count != {ACQ_COUNT_W{1'b0}}) && near) ? count_up :
      {{(ACQ_COUNT_W - 1) {1'b0}}, 1'b1};
  wire [ACQ_COUNT_W-1:0] confirm_passes = {1'b0, confirm} + 1'b1;

  // Circular distance from the candidate under test, far when above the span both ways
  wire [TRN_POS_W:0] test_step = {1'b0, end_pos} - {1'b0, test_pos};
  wire [TRN_POS_W:0] test_distance = test_step[TRN_POS_W] ? -test_step : test_step;
  wire far = (test_distance > TRN_ACQ_SPAN[TRN_POS_W:0]) && (test_distance < far_limit);

  assign thr_late = pass_end && enable && !hold && (pass_number >= 6'd2) && !end_quiet &&
      !threshold_ready;

  // A confirmed crossing is a candidate unless it is near the one under test
  assign candidate = request && enable && !clear && !block && (!testing || request_far);
  assign candidate_index = request_index;
  assign candidate_pos = request_pos;

  // Restart the search one pass after the candidate pass, two below 256 positions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_reach <= {(ACQ_P_W + 1) {1'b0}};
      far_limit <= {ACQ_P_W{1'b0}};
    end else begin
      restart_reach <= (period >= ACQ_RESTART_ONE_PASS) ? {1'b0, period} + 1'b1 : {period, 1'b1};
      far_limit <= period - TRN_ACQ_SPAN[ACQ_P_W-1:0];
    end
  end

  // Hold the decisions from a candidate until the pass that ends before the restart origin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_count <= {ACQ_COUNT_W{1'b0}};
      last_pos <= {TRN_POS_W{1'b0}};
      hold <= 1'b0;
      request <= 1'b0;
      request_far <= 1'b0;
      request_index <= {TRN_INDEX_W{1'b0}};
      request_pos <= {TRN_POS_W{1'b0}};
      request_origin <= {TRN_INDEX_W{1'b0}};
      test_pos <= {TRN_POS_W{1'b0}};
      search_restart <= 1'b0;
      search_origin <= {TRN_INDEX_W{1'b0}};
    end else if (clear) begin
      confirm_count <= {ACQ_COUNT_W{1'b0}};
      hold <= 1'b0;
      request <= 1'b0;
      search_restart <= 1'b0;
    end else begin
      request <= 1'b0;
      search_restart <= candidate;
      if (pass_end && end_search_restart) begin
        hold <= 1'b0;
      end
      if (pass_end && enable && !hold) begin
        confirm_count <= count_next;
        if (crossing) begin
          last_pos <= end_pos;
        end
        request <= crossing && (count_next >= confirm_passes);
        request_far <= far;
        request_index <= end_index - ACQ_PEAK_LAG;
        request_pos <= end_pos;
        request_origin <= end_last + {{(TRN_INDEX_W - ACQ_P_W - 1) {1'b0}}, restart_reach};
      end

      // Take the candidate and restart the search and the count
      if (candidate) begin
        hold <= 1'b1;
        confirm_count <= {ACQ_COUNT_W{1'b0}};
        test_pos <= request_pos;
        search_origin <= request_origin;
      end
    end
  end

  // Call the candidate strong from its pass maximum and the floor of the same pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_strong <= 1'b0;
      strong_wait <= 1'b0;
    end else if (clear) begin
      strong_wait <= 1'b0;
    end else if (candidate) begin
      strong_wait <= 1'b1;
    end else if (strong_wait && floor_done) begin
      strong_wait <= 1'b0;
      candidate_strong <= {{(ACQ_MEAN_W + ACQ_STRONG_SHIFT - TRN_ESUM_W) {1'b0}}, end_max} >=
          {floor_value, {ACQ_STRONG_SHIFT{1'b0}}};
    end
  end

endmodule

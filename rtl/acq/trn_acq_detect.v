// Search detector

module trn_acq_detect (
    clk,
    rst_n,
    clear,
    enable,
    period,
    win,
    confirm,
    pac_srch_valid,
    pac_srch_sum,
    pac_srch_pos,
    pac_srch_index,
    thr_value,
    thr_pass,
    thr_valid,
    pass_end,
    pass_sum,
    pass_number,
    detect,
    peak_index,
    stream_gap,
    thr_late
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
  input wire [TRN_ACQ_WIN_W-1:0] win;
  input wire [TRN_ACQ_CONFIRM_W-1:0] confirm;
  input wire [TRN_LANES-1:0] pac_srch_valid;
  input wire [TRN_LANES*TRN_ESUM_W-1:0] pac_srch_sum;
  input wire [TRN_LANES*TRN_POS_W-1:0] pac_srch_pos;
  input wire [TRN_INDEX_W-1:0] pac_srch_index;
  input wire [ACQ_THRV_W-1:0] thr_value;
  input wire [ACQ_PASS_W-1:0] thr_pass;
  input wire thr_valid;
  output reg pass_end;
  output reg [ACQ_PSUM_W-1:0] pass_sum;
  output reg [ACQ_PASS_W-1:0] pass_number;
  output reg detect;
  output reg [TRN_INDEX_W-1:0] peak_index;
  output wire stream_gap;
  output wire thr_late;

  // Returned sums, stage 0
  reg [TRN_LANES-1:0] valid_s0;
  reg [TRN_LANES*TRN_ESUM_W-1:0] sum_s0;
  reg [TRN_LANES*TRN_POS_W-1:0] pos_s0;
  reg [TRN_INDEX_W-1:0] index_s0;
  reg started;

  // Window sums, stage 1
  reg [TRN_ESUM_W-1:0] history[1:ACQ_HIST];
  wire [TRN_LANES*TRN_ESUM_W-1:0] element_s0;
  wire [TRN_LANES*ACQ_WSUM_W-1:0] window_sum;
  reg [TRN_LANES-1:0] valid_s1;
  reg [TRN_LANES*TRN_ESUM_W-1:0] element_s1;
  reg [TRN_LANES*ACQ_WSUM_W-1:0] window_s1;
  reg [TRN_LANES*TRN_POS_W-1:0] pos_s1;
  reg [TRN_INDEX_W-1:0] index_s1;
  reg [TRN_LANES*2*ACQ_KEY_W-1:0] half_key_s1;
  reg [TRN_LANES*2*(ACQ_OFFSET_W-1)-1:0] half_offset_s1;
  wire [TRN_LANES*2*ACQ_KEY_W-1:0] half_key;
  wire [TRN_LANES*2*(ACQ_OFFSET_W-1)-1:0] half_offset;
  wire [TRN_LANES*ACQ_OFFSET_W-1:0] best_offset;

  // Pass tracking, stage 2
  reg run_empty;
  reg [ACQ_WSUM_W-1:0] run_max;
  reg [TRN_POS_W-1:0] run_pos;
  reg [TRN_INDEX_W-1:0] run_index;
  reg [ACQ_OFFSET_W-1:0] run_offset;
  reg [ACQ_PSUM_W-1:0] run_sum;
  reg [ACQ_PASS_W-1:0] pass_count;
  reg [ACQ_WSUM_W-1:0] end_max;
  reg [TRN_POS_W-1:0] end_pos;
  reg [TRN_INDEX_W-1:0] end_index;
  reg [ACQ_OFFSET_W-1:0] end_offset;

  // Decision, stage 3
  reg [ACQ_COUNT_W-1:0] confirm_count;
  reg [TRN_POS_W-1:0] last_pos;
  reg detected;

  integer lane;
  integer hist;
  genvar lane_gen;
  genvar slot;
  genvar pair;
  genvar half;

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

  // Zero the lanes before the stream starts
  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_element
      assign element_s0[lane_gen*TRN_ESUM_W+:TRN_ESUM_W] = valid_s0[lane_gen] ?
          sum_s0[lane_gen*TRN_ESUM_W+:TRN_ESUM_W] : {TRN_ESUM_W{1'b0}};
    end
  endgenerate

  // Add the last A elements of each lane
  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_window
      wire [ACQ_WIN_MAX*ACQ_WSUM_W-1:0] operands;
      wire [ACQ_WIN_MAX*ACQ_KEY_W-1:0] keys;
      wire [ACQ_WSUM_W-1:0] window_carry_save;
      wire [ACQ_WSUM_W-1:0] window_carry;
      wire [ACQ_WIN_MAX/2-1:0] pair_older;
      wire [ACQ_WIN_MAX/2*ACQ_KEY_W-1:0] pair_key;

      for (slot = 0; slot < ACQ_WIN_MAX; slot = slot + 1) begin : g_slot
        wire [TRN_ESUM_W-1:0] element;
        if (slot <= lane_gen) begin : g_current
          assign element = element_s0[(lane_gen-slot)*TRN_ESUM_W+:TRN_ESUM_W];
        end else begin : g_history
          assign element = history[slot-lane_gen];
        end
        if (slot == 0) begin : g_newest
          assign operands[slot*ACQ_WSUM_W+:ACQ_WSUM_W] = {
            {(ACQ_WSUM_W - TRN_ESUM_W) {1'b0}}, element
          };
          assign keys[slot*ACQ_KEY_W+:ACQ_KEY_W] = {1'b1, element};
        end else begin : g_older
          assign operands[slot*ACQ_WSUM_W+:ACQ_WSUM_W] = (win >= slot) ?
              {{(ACQ_WSUM_W - TRN_ESUM_W) {1'b0}}, element} : {ACQ_WSUM_W{1'b0}};
          assign keys[slot*ACQ_KEY_W+:ACQ_KEY_W] = {win >= slot, element};
        end
      end

      // Keep the older element of each pair on a tie
      for (pair = 0; pair < ACQ_WIN_MAX / 2; pair = pair + 1) begin : g_pair
        assign pair_older[pair] = keys[(2*pair+1)*ACQ_KEY_W+:ACQ_KEY_W] >=
            keys[2*pair*ACQ_KEY_W+:ACQ_KEY_W];
        assign pair_key[pair*ACQ_KEY_W+:ACQ_KEY_W] = pair_older[pair] ?
            keys[(2*pair+1)*ACQ_KEY_W+:ACQ_KEY_W] : keys[2*pair*ACQ_KEY_W+:ACQ_KEY_W];
      end

      // Reduce the pairs to the newer and the older half of the window
      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire older = pair_key[(2*half+1)*ACQ_KEY_W+:ACQ_KEY_W] >=
            pair_key[2*half*ACQ_KEY_W+:ACQ_KEY_W];
        assign half_key[(2*lane_gen+half)*ACQ_KEY_W+:ACQ_KEY_W] = older ?
            pair_key[(2*half+1)*ACQ_KEY_W+:ACQ_KEY_W] : pair_key[2*half*ACQ_KEY_W+:ACQ_KEY_W];
        assign half_offset[(2*lane_gen+half)*(ACQ_OFFSET_W-1)+:(ACQ_OFFSET_W-1)] = {
          older, older ? pair_older[2*half+1] : pair_older[2*half]
        };
      end

      trn_acq_csa_tree #(
          .COUNT(ACQ_WIN_MAX),
          .WIDTH(ACQ_WSUM_W)
      ) tree (
          .operands(operands),
          .sum     (window_carry_save),
          .carry   (window_carry)
      );

      assign window_sum[lane_gen*ACQ_WSUM_W+:ACQ_WSUM_W] = window_carry_save + window_carry;
    end
  endgenerate

  // Keep the last seven elements
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hist = 1; hist <= ACQ_HIST; hist = hist + 1) begin
        history[hist] <= {TRN_ESUM_W{1'b0}};
      end
    end else if (clear) begin
      for (hist = 1; hist <= ACQ_HIST; hist = hist + 1) begin
        history[hist] <= {TRN_ESUM_W{1'b0}};
      end
    end else if (|valid_s0) begin
      history[1] <= element_s0[2*TRN_ESUM_W+:TRN_ESUM_W];
      history[2] <= element_s0[1*TRN_ESUM_W+:TRN_ESUM_W];
      history[3] <= element_s0[0*TRN_ESUM_W+:TRN_ESUM_W];
      for (hist = 4; hist <= ACQ_HIST; hist = hist + 1) begin
        history[hist] <= history[hist-3];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= {TRN_LANES{1'b0}};
      element_s1 <= {(TRN_LANES * TRN_ESUM_W) {1'b0}};
      window_s1 <= {(TRN_LANES * ACQ_WSUM_W) {1'b0}};
      pos_s1 <= {(TRN_LANES * TRN_POS_W) {1'b0}};
      index_s1 <= {TRN_INDEX_W{1'b0}};
      half_key_s1 <= {(TRN_LANES * 2 * ACQ_KEY_W) {1'b0}};
      half_offset_s1 <= {(TRN_LANES * 2 * (ACQ_OFFSET_W - 1)) {1'b0}};
    end else begin
      valid_s1 <= clear ? {TRN_LANES{1'b0}} : valid_s0;
      element_s1 <= element_s0;
      window_s1 <= window_sum;
      pos_s1 <= pos_s0;
      index_s1 <= index_s0;
      half_key_s1 <= half_key;
      half_offset_s1 <= half_offset;
    end
  end

  // Finish the largest element of each window, oldest on a tie
  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_best
      wire older = half_key_s1[(2*lane_gen+1)*ACQ_KEY_W+:ACQ_KEY_W] >=
          half_key_s1[2*lane_gen*ACQ_KEY_W+:ACQ_KEY_W];
      assign best_offset[lane_gen*ACQ_OFFSET_W+:ACQ_OFFSET_W] = older ? {
        1'b1, half_offset_s1[(2*lane_gen+1)*(ACQ_OFFSET_W-1)+:(ACQ_OFFSET_W-1)]
      } : {
        1'b0, half_offset_s1[2*lane_gen*(ACQ_OFFSET_W-1)+:(ACQ_OFFSET_W-1)]
      };
    end
  endgenerate

  // Compare the windows with each other and with the running maximum
  wire [ACQ_WSUM_W-1:0] window0 = window_s1[0*ACQ_WSUM_W+:ACQ_WSUM_W];
  wire [ACQ_WSUM_W-1:0] window1 = window_s1[1*ACQ_WSUM_W+:ACQ_WSUM_W];
  wire [ACQ_WSUM_W-1:0] window2 = window_s1[2*ACQ_WSUM_W+:ACQ_WSUM_W];
  wire above0_run = window0 > run_max;
  wire above1_run = window1 > run_max;
  wire above2_run = window2 > run_max;
  wire above1_0 = window1 > window0;
  wire above2_0 = window2 > window0;
  wire above2_1 = window2 > window1;
  wire [ACQ_P_W-1:0] last_position = period - {{(ACQ_P_W - 1) {1'b0}}, 1'b1};
  wire [TRN_LANES-1:0] lane_end;

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_end
      assign lane_end[lane_gen] = valid_s1[lane_gen] &&
          ({1'b0, pos_s1[lane_gen*TRN_POS_W+:TRN_POS_W]} == last_position);
    end
  endgenerate

  // Fold the three lanes into the running and the ended pass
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
  reg [ACQ_WSUM_W-1:0] end_value;
  reg [TRN_POS_W-1:0] end_position;
  reg [TRN_INDEX_W-1:0] end_idx;
  reg [ACQ_OFFSET_W-1:0] ended_offset;
  reg [ACQ_WSUM_W-1:0] next_value;
  reg [TRN_POS_W-1:0] next_position;
  reg [TRN_INDEX_W-1:0] next_idx;
  reg [ACQ_OFFSET_W-1:0] next_offset;

  always @(*) begin
    case (end_select)
      SEL_LANE0: begin
        end_value = window0;
        end_position = pos_s1[0*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1;
        ended_offset = best_offset[0*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      SEL_LANE1: begin
        end_value = window1;
        end_position = pos_s1[1*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1 + 32'd1;
        ended_offset = best_offset[1*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      SEL_LANE2: begin
        end_value = window2;
        end_position = pos_s1[2*TRN_POS_W+:TRN_POS_W];
        end_idx = index_s1 + 32'd2;
        ended_offset = best_offset[2*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      default: begin
        end_value = run_max;
        end_position = run_pos;
        end_idx = run_index;
        ended_offset = run_offset;
      end
    endcase
    case (fold_select)
      SEL_LANE0: begin
        next_value = window0;
        next_position = pos_s1[0*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1;
        next_offset = best_offset[0*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      SEL_LANE1: begin
        next_value = window1;
        next_position = pos_s1[1*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1 + 32'd1;
        next_offset = best_offset[1*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      SEL_LANE2: begin
        next_value = window2;
        next_position = pos_s1[2*TRN_POS_W+:TRN_POS_W];
        next_idx = index_s1 + 32'd2;
        next_offset = best_offset[2*ACQ_OFFSET_W+:ACQ_OFFSET_W];
      end
      default: begin
        next_value = run_max;
        next_position = run_pos;
        next_idx = run_index;
        next_offset = run_offset;
      end
    endcase
  end

  // Add the elements of the ended and of the running pass
  wire [4*ACQ_PSUM_W-1:0] old_operands;
  wire [3*ACQ_PSUM_W-1:0] new_operands;
  wire [  ACQ_PSUM_W-1:0] old_carry_save;
  wire [  ACQ_PSUM_W-1:0] old_carry;
  wire [  ACQ_PSUM_W-1:0] new_carry_save;
  wire [  ACQ_PSUM_W-1:0] new_carry;
  wire [  ACQ_PSUM_W-1:0] old_total;
  wire [  ACQ_PSUM_W-1:0] new_total;

  generate
    for (lane_gen = 0; lane_gen < TRN_LANES; lane_gen = lane_gen + 1) begin : g_sum
      assign old_operands[lane_gen*ACQ_PSUM_W+:ACQ_PSUM_W] = in_old[lane_gen] ? {
        {(ACQ_PSUM_W - TRN_ESUM_W) {1'b0}}, element_s1[lane_gen*TRN_ESUM_W+:TRN_ESUM_W]
      } : {ACQ_PSUM_W{1'b0}};
      assign new_operands[lane_gen*ACQ_PSUM_W+:ACQ_PSUM_W] = in_new[lane_gen] ? {
        {(ACQ_PSUM_W - TRN_ESUM_W) {1'b0}}, element_s1[lane_gen*TRN_ESUM_W+:TRN_ESUM_W]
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
      run_max <= {ACQ_WSUM_W{1'b0}};
      run_pos <= {TRN_POS_W{1'b0}};
      run_index <= {TRN_INDEX_W{1'b0}};
      run_offset <= {ACQ_OFFSET_W{1'b0}};
      run_sum <= {ACQ_PSUM_W{1'b0}};
      pass_count <= {ACQ_PASS_W{1'b0}};
      pass_end <= 1'b0;
      pass_sum <= {ACQ_PSUM_W{1'b0}};
      pass_number <= {ACQ_PASS_W{1'b0}};
      end_max <= {ACQ_WSUM_W{1'b0}};
      end_pos <= {TRN_POS_W{1'b0}};
      end_index <= {TRN_INDEX_W{1'b0}};
      end_offset <= {ACQ_OFFSET_W{1'b0}};
    end else if (clear) begin
      run_empty <= 1'b1;
      run_max <= {ACQ_WSUM_W{1'b0}};
      run_sum <= {ACQ_PSUM_W{1'b0}};
      pass_count <= {ACQ_PASS_W{1'b0}};
      pass_end <= 1'b0;
    end else begin
      pass_end <= fold_ended;
      if (!fold_empty) begin
        run_max <= next_value;
        run_pos <= next_position;
        run_index <= next_idx;
        run_offset <= next_offset;
      end
      run_empty <= fold_empty;
      if (fold_ended) begin
        run_sum <= new_total;
        pass_sum <= old_total;
        end_max <= end_value;
        end_pos <= end_position;
        end_index <= end_idx;
        end_offset <= ended_offset;
        if (pass_count != {ACQ_PASS_W{1'b1}}) begin
          pass_count  <= pass_count + 1'b1;
          pass_number <= pass_count + 1'b1;
        end else begin
          pass_number <= pass_count;
        end
      end else begin
        run_sum <= old_total;
      end
    end
  end

  // Test the ended pass against its threshold
  wire threshold_ready = thr_valid && (thr_pass == pass_number);
  wire crossing = (pass_number >= 6'd2) && threshold_ready &&
      ({{(ACQ_THRV_W - ACQ_WSUM_W) {1'b0}}, end_max} > thr_value);
  wire [TRN_POS_W:0] pos_step = {1'b0, end_pos} - {1'b0, last_pos};
  wire [ACQ_P_W-1:0] wrap_up = period - {{(ACQ_P_W - 1) {1'b0}}, 1'b1};
  wire [ACQ_P_W-1:0] wrap_down = {{(ACQ_P_W - 1) {1'b0}}, 1'b1} - period;
  wire near = (pos_step == 11'd0) || (pos_step == 11'd1) || (pos_step == {(TRN_POS_W + 1) {1'b1}}) ||
      (pos_step == wrap_up) || (pos_step == wrap_down);
  wire [ACQ_COUNT_W-1:0] count_next = !crossing ? {ACQ_COUNT_W{1'b0}} :
      ((confirm_count != {ACQ_COUNT_W{1'b0}}) && near) ? confirm_count + 1'b1 :
      {{(ACQ_COUNT_W - 1) {1'b0}}, 1'b1};
  wire [ACQ_COUNT_W-1:0] confirm_passes = {1'b0, confirm} + 1'b1;
  wire [TRN_INDEX_W-1:0] peak_offset = {{(TRN_INDEX_W - ACQ_OFFSET_W) {1'b0}}, end_offset};

  assign thr_late = pass_end && (pass_number >= 6'd2) && !threshold_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_count <= {ACQ_COUNT_W{1'b0}};
      last_pos <= {TRN_POS_W{1'b0}};
      detected <= 1'b0;
      detect <= 1'b0;
      peak_index <= {TRN_INDEX_W{1'b0}};
    end else if (clear) begin
      confirm_count <= {ACQ_COUNT_W{1'b0}};
      detected <= 1'b0;
      detect <= 1'b0;
    end else begin
      detect <= 1'b0;
      if (pass_end && enable && !detected) begin
        confirm_count <= count_next;
        if (crossing) begin
          last_pos <= end_pos;
        end
        if (crossing && (count_next == confirm_passes)) begin
          detected <= 1'b1;
          detect <= 1'b1;
          peak_index <= end_index - peak_offset;
        end
      end
    end
  end

endmodule

// Payload unit checker

module trn_pld_checker (
    input logic clk,
    input logic rst_n,
    input logic seq_start,
    input logic seq_stop,
    input logic ctl_enable,
    input logic ctl_kill,
    input logic [31:0] fe_index,
    input logic pld_rd_req,
    input logic [9:0] pld_rd_tap,
    input logic pac_pld_rd_valid,
    input logic pos_run,
    input logic [2:0] pos_keep,
    input logic cmb_valid,
    input logic [11:0] cmb_number,
    input logic vit_start,
    input logic vit_stop,
    input logic vit_soft_valid,
    input logic vit_end_valid,
    input logic vit_bit_valid,
    input logic vit_bit_last,
    input logic buf_steps_known,
    input logic [10:0] buf_steps,
    input logic [10:0] bit_count,
    input logic pld_trk_valid,
    input logic [31:0] pld_trk_re,
    input logic [31:0] pld_trk_im,
    input logic [31:0] pld_trk_index,
    input logic pld_length_valid,
    input logic pld_done,
    input logic pld_error,
    input logic [3:0] pld_error_code
);

  localparam int FeLatencySamples = 36;
  localparam int PinLeadSamples = 192;
  localparam int StepSpacing = 8;
  localparam int EndBeforeStep = 79;
  localparam int LengthKnownBit = 160;

  localparam logic [3:0] LengthCode = 4'd7;

  logic outcome_seen;
  logic length_stopped;
  logic length_seen;
  logic trk_seen;
  logic [31:0] last_trk_index;
  int unsigned steps;
  int unsigned step_gap;
  logic [31:0] trk_magnitude;

  // Track the attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_seen <= 1'b0;
      length_stopped <= 1'b0;
      length_seen <= 1'b0;
      trk_seen <= 1'b0;
      last_trk_index <= '0;
      steps <= 0;
      step_gap <= StepSpacing;
    end else if (seq_start) begin
      outcome_seen <= 1'b0;
      length_stopped <= 1'b0;
      length_seen <= 1'b0;
      trk_seen <= 1'b0;
      steps <= 0;
      step_gap <= StepSpacing;
    end else begin
      if (pld_done || pld_error) outcome_seen <= 1'b1;
      if (pld_error && pld_error_code == LengthCode) length_stopped <= 1'b1;
      if (pld_length_valid) length_seen <= 1'b1;
      if (pld_trk_valid) begin
        trk_seen <= 1'b1;
        last_trk_index <= pld_trk_index;
      end
      if (vit_soft_valid) begin
        steps <= steps + 1;
        step_gap <= 1;
      end else if (step_gap < StepSpacing) begin
        step_gap <= step_gap + 1;
      end
    end
  end

  assign trk_magnitude = ($signed(pld_trk_re) < 0 ? -pld_trk_re : pld_trk_re) |
      ($signed(pld_trk_im) < 0 ? -pld_trk_im : pld_trk_im);

  // Accumulator read port
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pld_rd_req && !pac_pld_rd_valid && !ctl_kill |=> pld_rd_req && $stable(pld_rd_tap));

  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) pld_rd_req |-> pld_rd_tap[2:0] == 3'd0);

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) pac_pld_rd_valid |-> $past(pld_rd_req, 3));

  a_read_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pld_rd_req |-> ctl_enable);

  // Weights are ready before the first payload sample
  a_weights_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pos_run) |-> pos_keep == 3'b000);

  // Decoder handshake
  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_soft_valid |-> step_gap >= StepSpacing);

  a_end_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_soft_valid && steps == EndBeforeStep && !outcome_seen |-> buf_steps_known || length_seen);

  a_length_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmb_valid && cmb_number >= LengthKnownBit && !ctl_kill |-> buf_steps_known);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) vit_end_valid |-> !length_seen);

  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) vit_start |-> ctl_enable || seq_start);

  a_last_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_bit_valid && vit_bit_last && buf_steps_known && !vit_stop |->
      bit_count == buf_steps - 11'd7);

  // Outcome
  a_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n) pld_done || pld_error |-> !outcome_seen);

  a_outcome_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(pld_done && pld_error));

  a_length_stops_decoder :
  assert property (@(posedge clk) disable iff (!rst_n)
      length_stopped && !seq_start |-> !vit_bit_valid && !vit_soft_valid && !pld_trk_valid);

  a_done_after_length :
  assert property (@(posedge clk) disable iff (!rst_n) pld_done |-> length_seen);

  a_quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_enable && !seq_start |-> !pld_length_valid && !pld_done && !pld_error && !pld_trk_valid);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_stop && !seq_start |=> !pld_done && !pld_error && !pld_trk_valid && !vit_soft_valid);

  // Tracking events
  a_trk_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      pld_trk_valid |-> $signed(pld_trk_index - fe_index) >= FeLatencySamples + PinLeadSamples);

  a_trk_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pld_trk_valid && trk_seen |-> $signed(pld_trk_index - last_trk_index) > 0);

  a_trk_normalised :
  assert property (@(posedge clk) disable iff (!rst_n)
      pld_trk_valid |-> trk_magnitude >= 32'h2000_0000 && trk_magnitude < 32'h4000_0000);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pld_error);
  c_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) pld_trk_valid);
  c_stop_in_payload :
  cover property (@(posedge clk) disable iff (!rst_n) seq_stop && pos_run);

endmodule

bind trn_pld trn_pld_checker u_pld_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_start(seq_start),
    .seq_stop(seq_stop),
    .ctl_enable(ctl_enable),
    .ctl_kill(ctl_kill),
    .fe_index(fe_index),
    .pld_rd_req(pld_rd_req),
    .pld_rd_tap(pld_rd_tap),
    .pac_pld_rd_valid(pac_pld_rd_valid),
    .pos_run(pos_run),
    .pos_keep(pos_keep),
    .cmb_valid(cmb_valid),
    .cmb_number(cmb_number),
    .vit_start(vit_start),
    .vit_stop(decoder_stop),
    .vit_soft_valid(vit_soft_valid),
    .vit_end_valid(buf_end_valid),
    .vit_bit_valid(vit_bit_valid),
    .vit_bit_last(vit_bit_last),
    .buf_steps_known(buf_steps_known),
    .buf_steps(buf_steps),
    .bit_count(u_buf.bit_count),
    .pld_trk_valid(pld_trk_valid),
    .pld_trk_re(pld_trk_re),
    .pld_trk_im(pld_trk_im),
    .pld_trk_index(pld_trk_index),
    .pld_length_valid(pld_length_valid),
    .pld_done(pld_done),
    .pld_error(pld_error),
    .pld_error_code(pld_error_code)
);

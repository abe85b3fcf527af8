// Payload carrier tracking error

module trn_pld_soft_trk (
    clk,
    rst_n,
    ctl_init,
    ctl_kill,
    ctl_burst,
    ctl_trk_en,
    ctl_allow,
    cmb_valid,
    cmb_re,
    cmb_im,
    cmb_index,
    cmb_number,
    pld_trk_valid,
    pld_trk_re,
    pld_trk_im,
    pld_trk_index
);

  `include "trn_defs.vh"
  `include "trn_pld_defs.vh"

  localparam integer NUMBER_W = TRN_PLD_STEP_W + 1;
  localparam integer BITS_W = 5;
  localparam integer FIRST_BITS = 2 * TRN_PLD_STEPS_MIN;
  localparam integer AGAIN_BITS = 2 * TRN_PLD_TRK_AGAIN_STEP;
  localparam [NUMBER_W-1:0] ALLOW_FIRST = FIRST_BITS[NUMBER_W-1:0];
  localparam [NUMBER_W-1:0] ALLOW_AGAIN = AGAIN_BITS[NUMBER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_init;
  input wire ctl_kill;
  input wire [TRN_PLD_BURST_W-1:0] ctl_burst;
  input wire ctl_trk_en;
  input wire [NUMBER_W-1:0] ctl_allow;
  input wire cmb_valid;
  input wire [TRN_PLD_COMB_W-1:0] cmb_re;
  input wire [TRN_PLD_COMB_W-1:0] cmb_im;
  input wire [TRN_INDEX_W-1:0] cmb_index;
  input wire [NUMBER_W-1:0] cmb_number;
  output reg pld_trk_valid;
  output reg [TRN_PLD_TRK_W-1:0] pld_trk_re;
  output reg [TRN_PLD_TRK_W-1:0] pld_trk_im;
  output reg [TRN_INDEX_W-1:0] pld_trk_index;

  // Group sum
  reg signed [TRN_PLD_ERR_W-1:0] group_re;
  reg signed [TRN_PLD_ERR_W-1:0] group_im;

  // Group result
  reg grp_valid;
  reg signed [TRN_PLD_ERR_W-1:0] grp_re;
  reg signed [TRN_PLD_ERR_W-1:0] grp_im;
  reg [TRN_INDEX_W-1:0] grp_index;

  // Magnitude stage
  reg mag_valid;
  reg signed [TRN_PLD_ERR_W-1:0] mag_re;
  reg signed [TRN_PLD_ERR_W-1:0] mag_im;
  reg [TRN_PLD_ERR_W-1:0] mag_or;
  reg [TRN_INDEX_W-1:0] mag_index;

  // Shift stage
  reg nrm_valid;
  reg signed [TRN_PLD_ERR_W-1:0] nrm_re;
  reg signed [TRN_PLD_ERR_W-1:0] nrm_im;
  reg [BITS_W-1:0] nrm_shift;
  reg [TRN_INDEX_W-1:0] nrm_index;

  wire signed [TRN_PLD_ERR_W-1:0] wide_bit_re;
  wire signed [TRN_PLD_ERR_W-1:0] wide_bit_im;
  wire signed [TRN_PLD_ERR_W-1:0] term_re;
  wire signed [TRN_PLD_ERR_W-1:0] term_im;
  wire signed [TRN_PLD_ERR_W-1:0] total_re;
  wire signed [TRN_PLD_ERR_W-1:0] total_im;
  wire group_last;
  wire [TRN_PLD_ERR_W-1:0] abs_re;
  wire [TRN_PLD_ERR_W-1:0] abs_im;
  wire [BITS_W-1:0] magnitude_bits;
  wire [TRN_PLD_TRK_W-1:0] wide_re;
  wire [TRN_PLD_TRK_W-1:0] wide_im;

  // Number of significant bits of an unsigned value
  function automatic [BITS_W-1:0] bit_count;
    input [TRN_PLD_ERR_W-1:0] value;
    integer bit_index;
    begin
      bit_count = {BITS_W{1'b0}};
      for (bit_index = 0; bit_index < TRN_PLD_ERR_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_count = bit_index[BITS_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Turn each coded bit by its decision and sum the group
  assign wide_bit_re = {{(TRN_PLD_ERR_W - TRN_PLD_COMB_W) {cmb_re[TRN_PLD_COMB_W-1]}}, cmb_re};
  assign wide_bit_im = {{(TRN_PLD_ERR_W - TRN_PLD_COMB_W) {cmb_im[TRN_PLD_COMB_W-1]}}, cmb_im};
  assign term_re = cmb_re[TRN_PLD_COMB_W-1] ? -wide_bit_re : wide_bit_re;
  assign term_im = cmb_re[TRN_PLD_COMB_W-1] ? -wide_bit_im : wide_bit_im;
  assign total_re = group_re + term_re;
  assign total_im = group_im + term_im;
  assign group_last = (ctl_burst == 3'd0) ? (&cmb_number[2:0]) :
      (ctl_burst == 3'd1) ? (&cmb_number[1:0]) : (ctl_burst == 3'd2) ? cmb_number[0] : 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_re <= {TRN_PLD_ERR_W{1'b0}};
      group_im <= {TRN_PLD_ERR_W{1'b0}};
      grp_valid <= 1'b0;
      grp_re <= {TRN_PLD_ERR_W{1'b0}};
      grp_im <= {TRN_PLD_ERR_W{1'b0}};
      grp_index <= {TRN_INDEX_W{1'b0}};
    end else if (ctl_init) begin
      group_re  <= {TRN_PLD_ERR_W{1'b0}};
      group_im  <= {TRN_PLD_ERR_W{1'b0}};
      grp_valid <= 1'b0;
    end else begin
      grp_valid <= cmb_valid && group_last && ctl_trk_en && !ctl_kill &&
          ((cmb_number < ALLOW_FIRST) || (cmb_number >= ALLOW_AGAIN && cmb_number < ctl_allow));
      if (cmb_valid && group_last) begin
        group_re <= {TRN_PLD_ERR_W{1'b0}};
        group_im <= {TRN_PLD_ERR_W{1'b0}};
        grp_re <= total_re;
        grp_im <= total_im;
        grp_index <= cmb_index + TRN_EVENT_LEAD;
      end else if (cmb_valid) begin
        group_re <= total_re;
        group_im <= total_im;
      end
    end
  end

  // Find the larger magnitude
  assign abs_re = grp_re[TRN_PLD_ERR_W-1] ? -grp_re : grp_re;
  assign abs_im = grp_im[TRN_PLD_ERR_W-1] ? -grp_im : grp_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
      mag_re <= {TRN_PLD_ERR_W{1'b0}};
      mag_im <= {TRN_PLD_ERR_W{1'b0}};
      mag_or <= {TRN_PLD_ERR_W{1'b0}};
      mag_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      mag_valid <= grp_valid && !ctl_kill && !ctl_init;
      mag_re <= grp_re;
      mag_im <= grp_im;
      mag_or <= abs_re | abs_im;
      mag_index <= grp_index;
    end
  end

  // Shift the larger part up to 30 significant bits
  assign magnitude_bits = bit_count(mag_or);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_valid <= 1'b0;
      nrm_re <= {TRN_PLD_ERR_W{1'b0}};
      nrm_im <= {TRN_PLD_ERR_W{1'b0}};
      nrm_shift <= {BITS_W{1'b0}};
      nrm_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      nrm_valid <= mag_valid && (|mag_or) && !ctl_kill && !ctl_init;
      nrm_re <= mag_re;
      nrm_im <= mag_im;
      nrm_shift <= TRN_PLD_TRK_BITS[BITS_W-1:0] - magnitude_bits;
      nrm_index <= mag_index;
    end
  end

  assign wide_re = {{(TRN_PLD_TRK_W - TRN_PLD_ERR_W) {nrm_re[TRN_PLD_ERR_W-1]}}, nrm_re};
  assign wide_im = {{(TRN_PLD_TRK_W - TRN_PLD_ERR_W) {nrm_im[TRN_PLD_ERR_W-1]}}, nrm_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pld_trk_valid <= 1'b0;
      pld_trk_re <= {TRN_PLD_TRK_W{1'b0}};
      pld_trk_im <= {TRN_PLD_TRK_W{1'b0}};
      pld_trk_index <= {TRN_INDEX_W{1'b0}};
    end else begin
      pld_trk_valid <= nrm_valid && !ctl_kill && !ctl_init;
      pld_trk_re <= wide_re << nrm_shift;
      pld_trk_im <= wide_im << nrm_shift;
      pld_trk_index <= nrm_index;
    end
  end

endmodule

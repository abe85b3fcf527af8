// APB slave and read windows

module trn_seq_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pstrb,
    prdata,
    pready,
    pslverr,
    reg_rd_data,
    reg_rd_hit,
    reg_rd_readonly,
    reg_wr_en,
    reg_wr_addr,
    reg_wr_strb,
    win_allowed,
    cfg_frame_l,
    cfg_frame_s16,
    win_launch,
    win_outstanding,
    seq_win_req,
    seq_win_tap,
    pac_win_valid,
    pac_win_data,
    pac_win_error,
    seq_sts_win_req,
    seq_sts_win_tap,
    sts_win_valid,
    sts_win_data
);

  `include "trn_defs.vh"
  `include "trn_regs.vh"
  `include "trn_seq_defs.vh"
  `include "trn_sts_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [TRN_APB_AW-1:0] paddr;
  input wire [3:0] pstrb;
  output wire [TRN_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  input wire [TRN_APB_DW-1:0] reg_rd_data;
  input wire reg_rd_hit;
  input wire reg_rd_readonly;
  output wire reg_wr_en;
  output wire [TRN_APB_AW-1:2] reg_wr_addr;
  output wire [3:0] reg_wr_strb;
  input wire win_allowed;
  input wire [TRN_L_W-1:0] cfg_frame_l;
  input wire cfg_frame_s16;
  output wire win_launch;
  output wire win_outstanding;
  output wire seq_win_req;
  output wire [TRN_POS_W-1:0] seq_win_tap;
  input wire pac_win_valid;
  input wire [TRN_CIR_DATA_W-1:0] pac_win_data;
  input wire pac_win_error;
  output wire seq_sts_win_req;
  output wire [TRN_STS_TAP_AW-1:0] seq_sts_win_tap;
  input wire sts_win_valid;
  input wire [TRN_STS_TAP_W-1:0] sts_win_data;

  localparam integer TapPad = 32 - TRN_CIR_W;
  localparam integer StsPad = 32 - TRN_STS_ACC_W;

  reg apb_ready;
  reg apb_error;
  reg [TRN_APB_DW-1:0] apb_rdata;
  reg [TRN_APB_AW-1:2] apb_addr;
  reg apb_write_ok;
  reg apb_waiting;
  reg [TRN_SEQ_WAIT_W-1:0] apb_wait_count;
  reg apb_part_q;
  reg win_req;
  reg [TRN_POS_W-1:0] win_tap;
  reg apb_sts;
  reg sts_req;
  reg [TRN_STS_TAP_AW-1:0] sts_tap;

  wire launch;
  wire in_reg_space;
  wire in_sts_window;
  wire in_pre_window;
  wire [TRN_POS_W-1:0] launch_tap;
  wire [TRN_SEQ_P_W-1:0] symbol_samples;
  wire tap_beyond;
  wire win_start;
  wire [TRN_CIR_W-1:0] win_part;
  wire [TRN_APB_DW-1:0] win_value;
  wire sts_launch;
  wire sts_start;
  wire [TRN_STS_ACC_W-1:0] sts_part;
  wire [TRN_APB_DW-1:0] sts_value;
  wire data_valid;

  // Launch at the first cycle of a transfer
  assign launch = psel && !apb_ready && !apb_waiting;

  // Classify the address
  assign in_reg_space = (paddr[TRN_APB_AW-1:8] == 6'd0);
  assign in_sts_window = (paddr[TRN_APB_AW-1:11] == TRN_WIN_STS_BASE[TRN_APB_AW-1:11]);
  assign in_pre_window = paddr[TRN_APB_AW-1];
  assign launch_tap = paddr[12:3];

  // Find taps past the symbol, P = 2 L S
  assign symbol_samples = cfg_frame_s16 ? {cfg_frame_l, 5'd0} : {2'd0, cfg_frame_l, 3'd0};
  assign tap_beyond = ({2'd0, launch_tap} >= symbol_samples);

  assign win_launch = launch && (in_pre_window || in_sts_window) && !pwrite;
  assign win_start = launch && in_pre_window && !pwrite && win_allowed && !win_req && !tap_beyond;
  assign sts_launch = launch && in_sts_window && !pwrite;
  assign sts_start = sts_launch && win_allowed && !sts_req;
  assign data_valid = apb_sts ? sts_win_valid : pac_win_valid;

  // Run the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready <= 1'b0;
      apb_error <= 1'b0;
      apb_rdata <= {TRN_APB_DW{1'b0}};
      apb_addr <= {(TRN_APB_AW - 2) {1'b0}};
      apb_write_ok <= 1'b0;
      apb_waiting <= 1'b0;
      apb_wait_count <= {TRN_SEQ_WAIT_W{1'b0}};
      apb_part_q <= 1'b0;
      apb_sts <= 1'b0;
    end else begin
      apb_ready <= 1'b0;
      apb_error <= 1'b0;
      apb_rdata <= {TRN_APB_DW{1'b0}};
      apb_write_ok <= 1'b0;
      if (launch) begin
        apb_addr   <= paddr[TRN_APB_AW-1:2];
        apb_part_q <= paddr[2];
        if (in_reg_space && reg_rd_hit) begin
          apb_ready <= 1'b1;
          apb_error <= pwrite && reg_rd_readonly;
          apb_write_ok <= pwrite && !reg_rd_readonly;
          apb_rdata <= pwrite ? {TRN_APB_DW{1'b0}} : reg_rd_data;
        end else if (win_start || sts_start) begin
          apb_waiting <= 1'b1;
          apb_sts <= sts_start;
          apb_wait_count <= {{(TRN_SEQ_WAIT_W - 1) {1'b0}}, 1'b1};
        end else if (in_sts_window && !pwrite) begin
          apb_ready <= 1'b1;
          apb_error <= 1'b1;
        end else if (in_pre_window && !pwrite) begin
          apb_ready <= 1'b1;
          apb_error <= !win_allowed || win_req;
        end else begin
          apb_ready <= 1'b1;
          apb_error <= 1'b1;
        end
      end else if (apb_waiting) begin
        apb_wait_count <= apb_wait_count + 1'b1;
        if (data_valid) begin
          apb_waiting <= 1'b0;
          apb_ready   <= 1'b1;
          apb_error   <= !apb_sts && pac_win_error;
          apb_rdata   <= apb_sts ? sts_value : pac_win_error ? {TRN_APB_DW{1'b0}} : win_value;
        end else if (apb_wait_count == TRN_SEQ_WAIT_LIMIT) begin
          apb_waiting <= 1'b0;
          apb_ready   <= 1'b1;
          apb_error   <= 1'b1;
        end
      end
    end
  end

  // Hold the accumulator request until its data comes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_req <= 1'b0;
      win_tap <= {TRN_POS_W{1'b0}};
    end else if (win_start) begin
      win_req <= 1'b1;
      win_tap <= launch_tap;
    end else if (pac_win_valid) begin
      win_req <= 1'b0;
    end
  end

  // Hold the sequence unit request until its data comes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_req <= 1'b0;
      sts_tap <= {TRN_STS_TAP_AW{1'b0}};
    end else if (sts_start) begin
      sts_req <= 1'b1;
      sts_tap <= paddr[TRN_STS_TAP_AW+2:3];
    end else if (sts_win_valid) begin
      sts_req <= 1'b0;
    end
  end

  // Pick and extend the tap part
  assign win_part = apb_part_q ? pac_win_data[TRN_CIR_DATA_W-1:TRN_CIR_W] :
      pac_win_data[TRN_CIR_W-1:0];
  assign win_value = {{TapPad{win_part[TRN_CIR_W-1]}}, win_part};
  assign sts_part = apb_part_q ? sts_win_data[TRN_STS_TAP_W-1:TRN_STS_ACC_W] :
      sts_win_data[TRN_STS_ACC_W-1:0];
  assign sts_value = {{StsPad{sts_part[TRN_STS_ACC_W-1]}}, sts_part};

  assign prdata = apb_rdata;
  assign pready = apb_ready;
  assign pslverr = apb_error;
  assign reg_wr_en = apb_ready && apb_write_ok && psel && penable && pwrite;
  assign reg_wr_addr = apb_addr;
  assign reg_wr_strb = pstrb;
  assign win_outstanding = win_req || sts_req;
  assign seq_win_req = win_req;
  assign seq_win_tap = win_tap;
  assign seq_sts_win_req = sts_req;
  assign seq_sts_win_tap = sts_tap;

endmodule

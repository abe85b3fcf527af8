// CIR read ports

module trn_pac_ports (
    clk,
    rst_n,
    read_set,
    bank_busy,
    bank_data,
    bank_single,
    bank_double,
    bank_valid,
    fpt_rd_req,
    fpt_rd_tap,
    pld_rd_req,
    pld_rd_tap,
    seq_win_req,
    seq_win_tap,
    port_rd,
    port_addr,
    pac_rd_valid,
    pac_rd_data,
    pac_rd_error,
    pac_pld_rd_valid,
    pac_win_valid,
    pac_win_data,
    pac_win_error,
    port_single
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire read_set;
  input wire [TRN_BANKS-1:0] bank_busy;
  input wire [TRN_CIR_DATA_W*TRN_BANKS-1:0] bank_data;
  input wire [TRN_BANKS-1:0] bank_single;
  input wire [TRN_BANKS-1:0] bank_double;
  input wire [TRN_BANKS-1:0] bank_valid;
  input wire fpt_rd_req;
  // The request tap is a multiple of 8, so its low bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TRN_POS_W-1:0] fpt_rd_tap;
  input wire pld_rd_req;
  input wire [TRN_POS_W-1:0] pld_rd_tap;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_win_req;
  input wire [TRN_POS_W-1:0] seq_win_tap;
  output reg [TRN_BANKS-1:0] port_rd;
  output reg [TRN_BANK_AW-1:0] port_addr;
  output wire pac_rd_valid;
  output wire [TRN_CIR_DATA_W*TRN_BANKS-1:0] pac_rd_data;
  output wire pac_rd_error;
  output wire pac_pld_rd_valid;
  output wire pac_win_valid;
  output wire [TRN_CIR_DATA_W-1:0] pac_win_data;
  output wire pac_win_error;
  output wire port_single;

  reg fpt_busy;
  reg pld_busy;
  reg win_busy;
  reg [TRN_PAC_RD_LAT-1:0] fpt_pipe;
  reg [TRN_PAC_RD_LAT-1:0] pld_pipe;
  reg [TRN_PAC_RD_LAT-1:0] win_pipe;
  reg [3*TRN_PAC_RD_LAT-1:0] win_bank_pipe;
  wire fpt_take;
  wire pld_take;
  wire win_take;
  wire [2:0] win_bank;
  wire [2:0] win_bank_out;

  // Take a first-path read when the pipeline leaves every bank free
  assign fpt_take = fpt_rd_req & ~fpt_busy & ~(|bank_busy);

  // Take a payload read under the same rule, after the first-path read
  assign pld_take = pld_rd_req & ~pld_busy & ~(|bank_busy) & ~fpt_take;

  // Take a window read when its bank is free
  assign win_bank = seq_win_tap[2:0];
  assign win_take = seq_win_req & ~win_busy & ~bank_busy[win_bank] & ~fpt_take & ~pld_take;

  // Drive the banks
  always @(*) begin
    port_rd   = {TRN_BANKS{1'b0}};
    port_addr = {read_set, seq_win_tap[TRN_POS_W-1:3]};
    if (fpt_take) begin
      port_rd   = {TRN_BANKS{1'b1}};
      port_addr = {read_set, fpt_rd_tap[TRN_POS_W-1:3]};
    end else if (pld_take) begin
      port_rd   = {TRN_BANKS{1'b1}};
      port_addr = {read_set, pld_rd_tap[TRN_POS_W-1:3]};
    end else if (win_take) begin
      port_rd[win_bank] = 1'b1;
    end
  end

  // Track the outstanding requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpt_busy <= 1'b0;
      pld_busy <= 1'b0;
      win_busy <= 1'b0;
      fpt_pipe <= {TRN_PAC_RD_LAT{1'b0}};
      pld_pipe <= {TRN_PAC_RD_LAT{1'b0}};
      win_pipe <= {TRN_PAC_RD_LAT{1'b0}};
      win_bank_pipe <= {(3 * TRN_PAC_RD_LAT) {1'b0}};
    end else begin
      fpt_pipe <= {fpt_pipe[TRN_PAC_RD_LAT-2:0], fpt_take};
      pld_pipe <= {pld_pipe[TRN_PAC_RD_LAT-2:0], pld_take};
      win_pipe <= {win_pipe[TRN_PAC_RD_LAT-2:0], win_take};
      win_bank_pipe <= {win_bank_pipe[3*TRN_PAC_RD_LAT-4:0], win_bank};
      if (fpt_take) begin
        fpt_busy <= 1'b1;
      end else if (pac_rd_valid) begin
        fpt_busy <= 1'b0;
      end
      if (pld_take) begin
        pld_busy <= 1'b1;
      end else if (pac_pld_rd_valid) begin
        pld_busy <= 1'b0;
      end
      if (win_take) begin
        win_busy <= 1'b1;
      end else if (pac_win_valid) begin
        win_busy <= 1'b0;
      end
    end
  end

  // Return the decoded words
  assign win_bank_out = win_bank_pipe[3*TRN_PAC_RD_LAT-1-:3];
  assign pac_rd_valid = fpt_pipe[TRN_PAC_RD_LAT-1];
  assign pac_pld_rd_valid = pld_pipe[TRN_PAC_RD_LAT-1];
  assign pac_rd_data = bank_data;
  assign pac_rd_error = pac_rd_valid & (|(bank_double & bank_valid));
  assign pac_win_valid = win_pipe[TRN_PAC_RD_LAT-1];
  assign pac_win_data = bank_data[TRN_CIR_DATA_W*win_bank_out+:TRN_CIR_DATA_W];
  assign pac_win_error = pac_win_valid & bank_valid[win_bank_out] & bank_double[win_bank_out];
  assign port_single = ((pac_rd_valid | pac_pld_rd_valid) & (|bank_single)) |
      (pac_win_valid & bank_single[win_bank_out]);

endmodule

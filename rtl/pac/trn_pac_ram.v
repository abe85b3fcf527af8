// CIR RAM bank array

module trn_pac_ram (
    clk,
    rst_n,
    lane_rd,
    lane_rd_bank,
    lane_rd_addr,
    lane_wr,
    lane_wr_bank,
    lane_wr_addr,
    lane_wr_data,
    port_rd,
    port_addr,
    bank_busy,
    bank_data,
    bank_single,
    bank_double,
    bank_valid
);

  `include "trn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRN_LANES-1:0] lane_rd;
  input wire [3*TRN_LANES-1:0] lane_rd_bank;
  input wire [TRN_BANK_AW*TRN_LANES-1:0] lane_rd_addr;
  input wire [TRN_LANES-1:0] lane_wr;
  input wire [3*TRN_LANES-1:0] lane_wr_bank;
  input wire [TRN_BANK_AW*TRN_LANES-1:0] lane_wr_addr;
  input wire [TRN_RAM_W*TRN_LANES-1:0] lane_wr_data;
  input wire [TRN_BANKS-1:0] port_rd;
  input wire [TRN_BANK_AW-1:0] port_addr;
  output wire [TRN_BANKS-1:0] bank_busy;
  output wire [TRN_CIR_DATA_W*TRN_BANKS-1:0] bank_data;
  output wire [TRN_BANKS-1:0] bank_single;
  output wire [TRN_BANKS-1:0] bank_double;
  output wire [TRN_BANKS-1:0] bank_valid;

  genvar bank;
  generate
    for (bank = 0; bank < TRN_BANKS; bank = bank + 1) begin : g_bank
      reg ram_ce;
      reg ram_we;
      reg [TRN_BANK_AW-1:0] ram_addr;
      reg [TRN_RAM_W-1:0] ram_wdata;
      reg lane_busy;
      wire [TRN_RAM_W-1:0] ram_rdata;
      reg rd_s3;
      reg rd_s4;
      reg [TRN_RAM_W-1:0] word_s4;
      integer lane;
      integer lane_flag;

      // Flag a pipeline access to this bank
      always @(*) begin
        lane_busy = 1'b0;
        for (lane_flag = 0; lane_flag < TRN_LANES; lane_flag = lane_flag + 1) begin
          if ((lane_rd[lane_flag] && (lane_rd_bank[3*lane_flag+:3] == bank)) ||
              (lane_wr[lane_flag] && (lane_wr_bank[3*lane_flag+:3] == bank))) begin
            lane_busy = 1'b1;
          end
        end
      end

      // Select the one source of this bank
      always @(*) begin
        ram_ce = port_rd[bank] & ~lane_busy;
        ram_we = 1'b0;
        ram_addr = port_addr;
        ram_wdata = {TRN_RAM_W{1'b0}};
        for (lane = 0; lane < TRN_LANES; lane = lane + 1) begin
          if (lane_rd[lane] && (lane_rd_bank[3*lane+:3] == bank)) begin
            ram_ce   = 1'b1;
            ram_addr = lane_rd_addr[TRN_BANK_AW*lane+:TRN_BANK_AW];
          end
          if (lane_wr[lane] && (lane_wr_bank[3*lane+:3] == bank)) begin
            ram_ce = 1'b1;
            ram_we = 1'b1;
            ram_addr = lane_wr_addr[TRN_BANK_AW*lane+:TRN_BANK_AW];
            ram_wdata = lane_wr_data[TRN_RAM_W*lane+:TRN_RAM_W];
          end
        end
      end

      assign bank_busy[bank] = lane_busy;

      trn_ram_sp256x64 u_bank (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      // Track reads through the macro
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_s3 <= 1'b0;
          rd_s4 <= 1'b0;
        end else begin
          rd_s3 <= ram_ce & ~ram_we;
          rd_s4 <= rd_s3;
        end
      end

      // Register the macro output
      always @(posedge clk) begin
        if (rd_s3) begin
          word_s4 <= ram_rdata;
        end
      end

      trn_secded_dec u_dec (
          .clk         (clk),
          .rst_n       (rst_n),
          .code_valid  (rd_s4),
          .code        (word_s4),
          .data_valid  (bank_valid[bank]),
          .data        (bank_data[TRN_CIR_DATA_W*bank+:TRN_CIR_DATA_W]),
          .single_error(bank_single[bank]),
          .double_error(bank_double[bank])
      );
    end
  endgenerate

endmodule

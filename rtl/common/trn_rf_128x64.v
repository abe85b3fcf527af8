// Two-port 128 x 64 register file

module trn_rf_128x64 (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  `include "trn_common.vh"

  input wire clk;
  input wire we;
  input wire [TRN_RF_AW-1:0] waddr;
  input wire [TRN_MEM_W-1:0] wdata;
  input wire re;
  input wire [TRN_RF_AW-1:0] raddr;
  output wire [TRN_MEM_W-1:0] rdata;

`ifdef TRN_ASAP7
  fakeregfile_128x64 macro (
      .wclk     (clk),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ({TRN_MEM_W{1'b1}}),
      .rclk     (clk),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata)
  );
`else
  reg [TRN_MEM_W-1:0] memory[0:TRN_RF_DEPTH-1];
  reg [TRN_MEM_W-1:0] read_data;

  // Write the addressed word
  always @(posedge clk) begin
    if (we) begin
      memory[waddr] <= wdata;
    end
  end

`ifdef SYNTHESIS
  // Read the addressed word
  always @(posedge clk) begin
    if (re) begin
      read_data <= memory[raddr];
    end
  end
`else
  localparam integer MODEL_DEPTH = TRN_RF_DEPTH;
  localparam integer MODEL_AW = TRN_RF_AW;

  `include "trn_mem_model.vh"

  // Read, with random data without a read or on a same-address write
  always @(posedge clk) begin
    if (re && !(we && (waddr == raddr))) begin
      read_data <= memory[raddr];
    end else begin
      read_data <= noise_state;
    end
    noise_state <= noise_step(noise_state);
  end
`endif

  assign rdata = read_data;
`endif

endmodule

// Single-port 256 x 64 RAM

module trn_ram_sp256x64 (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  `include "trn_common.vh"

  input wire clk;
  input wire ce;
  input wire we;
  input wire [TRN_RAM_AW-1:0] addr;
  input wire [TRN_MEM_W-1:0] wdata;
  output wire [TRN_MEM_W-1:0] rdata;

`ifdef TRN_ASAP7
  fakeram_256x64 macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );
`else
  reg [TRN_MEM_W-1:0] memory[0:TRN_RAM_DEPTH-1];
  reg [TRN_MEM_W-1:0] read_data;

  // Write the addressed word
  always @(posedge clk) begin
    if (ce && we) begin
      memory[addr] <= wdata;
    end
  end

`ifdef SYNTHESIS
  // Read the addressed word
  always @(posedge clk) begin
    if (ce && !we) begin
      read_data <= memory[addr];
    end
  end
`else
  localparam integer MODEL_DEPTH = TRN_RAM_DEPTH;
  localparam integer MODEL_AW = TRN_RAM_AW;

  `include "trn_mem_model.vh"

  // Read, with random data in every cycle without a read
  always @(posedge clk) begin
    if (ce && !we) begin
      read_data <= memory[addr];
    end else begin
      read_data <= noise_state;
    end
    noise_state <= noise_step(noise_state);
  end
`endif

  assign rdata = read_data;
`endif

endmodule

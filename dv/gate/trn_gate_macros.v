// ASAP7 RAM macro models for gate-level runs

// Read data is unknown after a cycle without a read, so that a netlist that
// relies on the macro holding its output shows X.
module fakeram_256x64 (
    clk,
    rd_out,
    we_in,
    ce_in,
    addr_in,
    wd_in
);

  input wire clk;
  output reg [63:0] rd_out;
  input wire we_in;
  input wire ce_in;
  input wire [7:0] addr_in;
  input wire [63:0] wd_in;

  reg [63:0] memory[0:255];

  // Write or read the addressed word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? memory[addr_in] : 64'bx;
  end

endmodule

// A read of the word written in the same cycle returns X.
module fakeregfile_128x64 (
    rclk,
    wclk,
    rdata_out,
    wen_in,
    ren_in,
    raddr_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire wclk;
  output reg [63:0] rdata_out;
  input wire wen_in;
  input wire ren_in;
  input wire [6:0] raddr_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] memory[0:127];

  // Write the unmasked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the addressed word
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 64'bx;
    end
  end

endmodule

// Free-data RAM wrapper for proofs

module trn_ram_sp256x64 (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [7:0] addr,
    input logic [63:0] wdata,
    output logic [63:0] rdata
);

  // Return any word, so that a proof holds for every RAM content and every error
  (* anyseq *) logic [63:0] free_data;
  assign rdata = free_data;

endmodule

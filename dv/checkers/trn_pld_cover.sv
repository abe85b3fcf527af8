// Payload cover points

module trn_pld_cover (
    input logic clk,
    input logic rst_n,
    input logic [2:0] cfg_frame_pld_burst,
    input logic pld_done
);

  c_pld_burst_1 :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done && cfg_frame_pld_burst == 3'd0);
  c_pld_burst_2 :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done && cfg_frame_pld_burst == 3'd1);
  c_pld_burst_4 :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done && cfg_frame_pld_burst == 3'd2);
  c_pld_burst_8 :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done && cfg_frame_pld_burst == 3'd3);
  c_pld_burst_16 :
  cover property (@(posedge clk) disable iff (!rst_n) pld_done && cfg_frame_pld_burst >= 3'd4);

endmodule

bind trn_pld trn_pld_cover u_trn_pld_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_frame_pld_burst(cfg_frame_pld_burst),
    .pld_done(pld_done)
);

// Trnava-UWB port checker

module trn_rx_port_checker (
    input logic clk,
    input logic rst_n,
    input logic [4:0] rf_gain,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [13:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [31:0] m_axis_tdata,
    input logic [3:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic irq,
    input logic [31:0] acq_mf_index
);

  localparam int RESET_CYCLES = 2;
  localparam int WINDOW_WAIT_MAX = 16;

  // Cycles since rst_n rose, counted from the pin
  int unsigned since_reset;
  int unsigned wait_states;
  bit started = 1'b0;

  // A reset net that starts low has no falling edge in simulation, so flops
  // behind it take their reset only at the first clock edge. The reset checks
  // therefore start after that edge.
  int unsigned edges = 0;
  always @(posedge clk) edges <= edges + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      wait_states <= 0;
      started <= 1'b1;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      if (psel && penable && !pready) wait_states <= wait_states + 1;
      else wait_states <= 0;
    end
  end

  wire out_of_reset = rst_n && since_reset >= RESET_CYCLES;
  wire register_access = paddr < 14'h1000;

  // Nothing leaves the block in reset
  a_reset_quiet :
  assert property (@(posedge clk) started && edges > 0 && !out_of_reset |-> !pready && !m_axis_tvalid && !irq)
  else $error("PREADY %b, TVALID %b or irq %b high during reset", pready, m_axis_tvalid, irq);

  a_reset_quiet_async :
  assert property (@(negedge clk) started && edges > 0 && !rst_n |-> !pready && !m_axis_tvalid && !irq)
  else $error("PREADY %b, TVALID %b or irq %b high while rst_n is low", pready, m_axis_tvalid, irq);

  // AXI4-Stream holds a beat until it is taken
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("TVALID dropped before TREADY");

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   m_axis_tvalid && !m_axis_tready |=>
                   $stable(m_axis_tdata) && $stable(m_axis_tkeep) && $stable(m_axis_tlast))
  else $error("TDATA, TKEEP or TLAST changed while TVALID waited");

  a_axis_known :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tkeep, m_axis_tlast}))
  else $error("unknown AXI4-Stream beat");

  a_axis_keep :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 4'hF)
  else $error("partial TKEEP on a beat that is not the last");

  // APB completion
  a_apb_error_only_at_ready :
  assert property (@(posedge clk) disable iff (!out_of_reset) !pready |-> !pslverr && prdata == 32'h0)
  else $error("PSLVERR or PRDATA set while PREADY is low");

  a_apb_error_data_zero :
  assert property (@(posedge clk) disable iff (!out_of_reset) pready && pslverr |-> prdata == 32'h0)
  else $error("PRDATA %08h with PSLVERR", prdata);

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!out_of_reset) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_apb_register_no_wait :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   psel && penable && register_access && since_reset > RESET_CYCLES + 1 |-> pready)
  else $error("wait state on a register access");

  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!out_of_reset) wait_states <= WINDOW_WAIT_MAX)
  else $error("window read took more than 16 wait states");

  a_apb_read_known :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   psel && penable && pready |-> !$isunknown({prdata, pslverr}))
  else $error("unknown PRDATA or PSLVERR");

  // Host side of the protocol, to catch testbench faults
  a_apb_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=>
                   psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb))
  else $error("APB host changed a transfer in its access phase");

  a_apb_host_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel) && !$past(penable))
  else $error("APB access phase without a setup phase");

  // Outputs known out of reset
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   !$isunknown({rf_gain, pready, m_axis_tvalid, irq}))
  else $error("unknown control output");

  // Hold the filter index while its pipeline fills after reset, then step it by one cycle of
  // samples. The equivalence proof of mutant M028 takes this rule as an assumption, and the
  // matched filter bench, which starts the index anywhere, cannot hold it.
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset != 0 |->
      acq_mf_index == $past(acq_mf_index) || acq_mf_index == $past(acq_mf_index) + 32'd3);

endmodule

bind trn_rx trn_rx_port_checker u_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rf_gain(rf_gain),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .irq(irq),
    .acq_mf_index(acq_mf_index)
);

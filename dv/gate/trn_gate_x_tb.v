// Gate-level reset test from X

`timescale 1ns / 1ps

module trn_gate_x_tb;

  localparam integer RESET_CYCLES = 16;
  localparam integer RUN_CYCLES = 200;
  localparam integer CHECK_FROM = 4;

  reg clk;
  reg rst_n;
  reg [17:0] adc_i;
  reg [17:0] adc_q;
  reg [39:0] tb_time;
  reg tb_sync;
  reg psel;
  reg penable;
  reg pwrite;
  reg [13:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  reg m_axis_tready;
  wire [4:0] rf_gain;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire [3:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire irq;

  integer cycle;
  integer unknown;
  integer first_unknown;
  reg [8*16-1:0] first_name;
  reg [31:0] id_word;

  trn_rx u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_i(adc_i),
      .adc_q(adc_q),
      .rf_gain(rf_gain),
      .tb_time(tb_time),
      .tb_sync(tb_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  // Clock at 332.8 MHz
  initial begin
    clk = 1'b0;
    forever #1.5024 clk = !clk;
  end

  // Note the first unknown control output of each cycle
  task check_outputs;
    input [8*16-1:0] name;
    input known;
    begin
      if (!known) begin
        unknown = unknown + 1;
        if (first_unknown < 0) begin
          first_unknown = cycle;
          first_name = name;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    tb_time <= tb_time + 40'd192;
    if (cycle >= CHECK_FROM) begin
      check_outputs("pready", ^pready !== 1'bx);
      check_outputs("pslverr", ^pslverr !== 1'bx);
      check_outputs("m_axis_tvalid", ^m_axis_tvalid !== 1'bx);
      check_outputs("m_axis_tlast", ^m_axis_tlast !== 1'bx);
      check_outputs("irq", ^irq !== 1'bx);
      check_outputs("rf_gain", ^rf_gain !== 1'bx);
    end
    cycle <= cycle + 1;
  end

  // Read one register over APB
  task apb_read;
    input [13:0] address;
    output [31:0] data;
    integer wait_cycles;
    begin
      @(negedge clk);
      psel = 1'b1;
      paddr = address;
      @(negedge clk);
      penable = 1'b1;
      wait_cycles = 0;
      @(posedge clk);
      while (pready !== 1'b1 && wait_cycles < 32) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      data = prdata;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  initial begin
    cycle = 0;
    unknown = 0;
    first_unknown = -1;
    first_name = "";
    rst_n = 1'b0;
    adc_i = 18'd0;
    adc_q = 18'd0;
    tb_time = 40'd0;
    tb_sync = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 14'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    m_axis_tready = 1'b1;

    // Hold reset, then release it between edges
    $display("gate: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate: reset released at cycle %0d", cycle);

    // Run idle, then read the ID register
    repeat (RUN_CYCLES) @(posedge clk);
    apb_read(14'h000, id_word);
    $display("gate: ID register %h", id_word);
    repeat (8) @(posedge clk);

    if (^id_word === 1'bx) begin
      $display("gate: ID register read returned unknown bits");
      unknown = unknown + 1;
    end
    if (unknown != 0) begin
      $display("gate: %0d unknown control outputs, first %0s in cycle %0d", unknown, first_name,
               first_unknown);
      $display("gate: x_reset FAIL");
    end else begin
      $display("gate: every control output known from cycle %0d to %0d", CHECK_FROM, cycle);
      $display("gate: x_reset PASS");
    end
    $finish;
  end

endmodule

// CIR read port formal wrapper

module trn_pac_ports_formal (
    input logic clk,
    input logic rst_n,
    input logic read_set,
    input logic [7:0] bank_busy,
    input logic [447:0] bank_data,
    input logic [7:0] bank_single,
    input logic [7:0] bank_double,
    input logic [7:0] bank_valid,
    input logic fpt_rd_req,
    input logic [9:0] fpt_rd_tap,
    input logic pld_rd_req,
    input logic [9:0] pld_rd_tap,
    input logic seq_win_req,
    input logic [9:0] seq_win_tap
);

  `include "trn_defs.vh"
  `include "trn_pac_defs.vh"

  localparam int Latency = TRN_PAC_RD_LAT;
  localparam int FreeWithin = 4;
  localparam int WindowLatency = 6;

  logic [TRN_BANKS-1:0] port_rd;
  logic [TRN_BANK_AW-1:0] port_addr;
  logic pac_rd_valid;
  logic [TRN_CIR_DATA_W*TRN_BANKS-1:0] pac_rd_data;
  logic pac_rd_error;
  logic pac_pld_rd_valid;
  logic pac_win_valid;
  logic [TRN_CIR_DATA_W-1:0] pac_win_data;
  logic pac_win_error;
  logic port_single;

  trn_pac_ports u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .read_set(read_set),
      .bank_busy(bank_busy),
      .bank_data(bank_data),
      .bank_single(bank_single),
      .bank_double(bank_double),
      .bank_valid(bank_valid),
      .fpt_rd_req(fpt_rd_req),
      .fpt_rd_tap(fpt_rd_tap),
      .pld_rd_req(pld_rd_req),
      .pld_rd_tap(pld_rd_tap),
      .seq_win_req(seq_win_req),
      .seq_win_tap(seq_win_tap),
      .port_rd(port_rd),
      .port_addr(port_addr),
      .pac_rd_valid(pac_rd_valid),
      .pac_rd_data(pac_rd_data),
      .pac_rd_error(pac_rd_error),
      .pac_pld_rd_valid(pac_pld_rd_valid),
      .pac_win_valid(pac_win_valid),
      .pac_win_data(pac_win_data),
      .pac_win_error(pac_win_error),
      .port_single(port_single)
  );

  // Start in reset
  logic init_cycle = 1'b1;
  always_ff @(posedge clk) init_cycle <= 1'b0;
  always_comb if (init_cycle) assume (!rst_n);

  // Hold each request and its tap until its valid pulse, as the requesters do
  logic fpt_req_q;
  logic pld_req_q;
  logic win_req_q;
  logic [9:0] fpt_tap_q;
  logic [9:0] pld_tap_q;
  logic [9:0] win_tap_q;
  logic fpt_valid_q;
  logic pld_valid_q;
  logic win_valid_q;

  always_ff @(posedge clk) begin
    fpt_req_q   <= fpt_rd_req && rst_n;
    pld_req_q   <= pld_rd_req && rst_n;
    win_req_q   <= seq_win_req && rst_n;
    fpt_tap_q   <= fpt_rd_tap;
    pld_tap_q   <= pld_rd_tap;
    win_tap_q   <= seq_win_tap;
    fpt_valid_q <= pac_rd_valid;
    pld_valid_q <= pac_pld_rd_valid;
    win_valid_q <= pac_win_valid;
  end

  always_comb begin
    if (rst_n && !init_cycle) begin
      if (fpt_req_q && !fpt_valid_q) assume (fpt_rd_req && fpt_rd_tap == fpt_tap_q);
      if (pld_req_q && !pld_valid_q) assume (pld_rd_req && pld_rd_tap == pld_tap_q);
      if (win_req_q && !win_valid_q) assume (seq_win_req && seq_win_tap == win_tap_q);
    end
  end

  // The pipeline leaves every bank free at least once in any four cycles
  int unsigned busy_run[TRN_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < TRN_BANKS; bank++) busy_run[bank] <= 0;
    end else begin
      for (int bank = 0; bank < TRN_BANKS; bank++) begin
        busy_run[bank] <= bank_busy[bank] ? busy_run[bank] + 1 : 0;
      end
    end
  end

  logic [TRN_BANKS-1:0] busy_long;

  always_comb begin
    for (int bank = 0; bank < TRN_BANKS; bank++) begin
      busy_long[bank] = bank_busy[bank] && busy_run[bank] >= FreeWithin - 1;
    end
  end

  always_comb assume (busy_long == '0);

  // Follow each port from its take
  logic fpt_take;
  logic pld_take;
  logic win_take;
  logic [Latency-1:0] fpt_age;
  logic [Latency-1:0] pld_age;
  logic [Latency-1:0] win_age;
  logic [2:0] win_bank_age[Latency];
  int unsigned win_wait;
  logic win_clean;
  logic clean_now;

  assign fpt_take  = u_ports.fpt_take;
  assign pld_take  = u_ports.pld_take;
  assign win_take  = u_ports.win_take;
  assign clean_now = win_clean && !fpt_rd_req && !pld_rd_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpt_age   <= '0;
      pld_age   <= '0;
      win_age   <= '0;
      win_wait  <= 0;
      win_clean <= 1'b1;
      for (int stage = 0; stage < Latency; stage++) win_bank_age[stage] <= '0;
    end else begin
      fpt_age <= {fpt_age[Latency-2:0], fpt_take};
      pld_age <= {pld_age[Latency-2:0], pld_take};
      win_age <= {win_age[Latency-2:0], win_take};
      win_bank_age[0] <= seq_win_tap[2:0];
      for (int stage = 1; stage < Latency; stage++) win_bank_age[stage] <= win_bank_age[stage-1];
      win_wait  <= (seq_win_req && !pac_win_valid) ? win_wait + 1 : 0;
      win_clean <= (!seq_win_req || pac_win_valid) ? 1'b1 : clean_now;
    end
  end

  // Readers never meet on a bank, and each read returns in its own cycle
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_one_reader :
      assert ((({fpt_take, pld_take, win_take} & ({fpt_take, pld_take, win_take} - 1'b1)) == '0));
      a_banks_free : assert ((port_rd & bank_busy) == '0);
      a_all_banks : assert (!(fpt_take || pld_take) || (port_rd == '1 && bank_busy == '0));
      a_win_bank : assert (!win_take || port_rd == (8'd1 << seq_win_tap[2:0]));
      a_port_set : assert (port_addr[TRN_BANK_AW-1] == read_set);
      a_fpt_addr : assert (!fpt_take || port_addr[6:0] == fpt_rd_tap[9:3]);
      a_pld_addr : assert (!pld_take || port_addr[6:0] == pld_rd_tap[9:3]);
      a_win_addr : assert (!win_take || port_addr[6:0] == seq_win_tap[9:3]);
      a_fpt_valid : assert (pac_rd_valid == fpt_age[Latency-1]);
      a_pld_valid : assert (pac_pld_rd_valid == pld_age[Latency-1]);
      a_win_valid : assert (pac_win_valid == win_age[Latency-1]);
      a_win_data :
      assert (!pac_win_valid ||
          pac_win_data == bank_data[TRN_CIR_DATA_W*win_bank_age[Latency-1]+:TRN_CIR_DATA_W]);
      a_one_valid :
      assert ((({pac_rd_valid, pac_pld_rd_valid, pac_win_valid} & ({pac_rd_valid, pac_pld_rd_valid, pac_win_valid} - 1'b1)) == '0));
      a_win_latency : assert (!(seq_win_req && win_clean) || win_wait <= WindowLatency);
    end
  end

  // Hold the port registers in step with the takes, so that induction closes
  always_comb begin
    if (rst_n && !init_cycle) begin
      a_held_fpt : assert (u_ports.fpt_pipe == fpt_age && u_ports.fpt_busy == (|fpt_age));
      a_held_pld : assert (u_ports.pld_pipe == pld_age && u_ports.pld_busy == (|pld_age));
      a_held_win : assert (u_ports.win_pipe == win_age && u_ports.win_busy == (|win_age));
      a_held_win_bank :
      assert (u_ports.win_bank_pipe == {win_bank_age[2], win_bank_age[1], win_bank_age[0]});
      a_held_fpt_once :
      assert (((fpt_age & (fpt_age - 1'b1)) == '0) && ((pld_age & (pld_age - 1'b1)) == '0) && ((win_age & (win_age - 1'b1)) == '0));
      a_held_win_req : assert (!(|win_age) || seq_win_req);
      a_held_win_wait :
      assert (!(seq_win_req && win_clean && !(|win_age)) || busy_run[seq_win_tap[2:0]] >= win_wait);
      a_held_win_taken_1 : assert (!(win_age[0] && win_clean) || (win_wait >= 1 && win_wait <= 4));
      a_held_win_taken_2 : assert (!(win_age[1] && win_clean) || (win_wait >= 2 && win_wait <= 5));
      a_held_win_taken_3 : assert (!(win_age[2] && win_clean) || (win_wait >= 3 && win_wait <= 6));
    end
  end

  // Reach a window read that waits for its bank and reads beside a first-path read
  always_comb begin
    if (rst_n && !init_cycle) begin
      c_win_late : cover (pac_win_valid && win_wait == WindowLatency);
      c_fpt_then_win : cover (pac_win_valid && fpt_valid_q);
      c_pld : cover (pac_pld_rd_valid);
    end
  end

endmodule

// =============================================================================
// tb_gate_toe_small.sv : Small-build netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_toe_small;

  localparam int ResetCycles = 8;
  localparam int RunCycles   = 1000;

  localparam logic [63:0] XgmiiIdleData = 64'h0707_0707_0707_0707;
  localparam logic [7:0]  XgmiiIdleCtrl = 8'hff;

  logic clk;
  logic rst_n;
  logic checking;
  int   errors;
  int   cycle;

  // ---- Netlist ----------------------------------------------------------------
  // The link idles, no order or host traffic arrives, and the host accepts
  // every response and every received frame
  gy_toe dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_rx_data (XgmiiIdleData),
      .xgmii_rx_ctrl (XgmiiIdleCtrl),
      .time_in       ('0),
      .ord_arm_valid (1'b0),
      .ord_arm       ('0),
      .ord_late_valid(1'b0),
      .ord_late      ('0),
      .ord_go_valid  (1'b0),
      .ord_go        ('0),
      .host_rx_tready(1'b1),
      .host_tx_tvalid(1'b0),
      .host_tx_tdata ('0),
      .host_tx_tkeep ('0),
      .host_tx_tlast (1'b0),
      .host_tx_tuser ('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awaddr ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_bready (1'b1),
      .s_axil_arvalid(1'b0),
      .s_axil_araddr ('0),
      .s_axil_rready (1'b1)
  );

  // ---- Checks -----------------------------------------------------------------
  task automatic known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      $display("FAIL: %s is %b at cycle %0d", name, value, cycle);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      known("xgmii_tx_ctrl", 64'(dut.xgmii_tx_ctrl));
      known("dec_tvalid", 64'(dut.dec_tvalid));
      known("dec_tlast", 64'(dut.dec_tlast));
      known("ord_arm_ready", 64'(dut.ord_arm_ready));
      known("ord_refuse_valid", 64'(dut.ord_refuse_valid));
      known("ord_start_valid", 64'(dut.ord_start_valid));
      known("ord_status_valid", 64'(dut.ord_status_valid));
      known("ord_evt_valid", 64'(dut.ord_evt_valid));
      known("host_rx_tvalid", 64'(dut.host_rx_tvalid));
      known("host_tx_tready", 64'(dut.host_tx_tready));
      known("s_axil_awready", 64'(dut.s_axil_awready));
      known("s_axil_wready", 64'(dut.s_axil_wready));
      known("s_axil_bvalid", 64'(dut.s_axil_bvalid));
      known("s_axil_arready", 64'(dut.s_axil_arready));
      known("s_axil_rvalid", 64'(dut.s_axil_rvalid));
      known("irq", 64'(dut.irq));
    end
  end

  // ---- Stimulus ---------------------------------------------------------------
  // The clock and every flop start unknown. Reset is asserted after the first
  // edge, so the netlist is seen to leave X on its reset alone.
  initial begin
    errors   = 0;
    cycle    = 0;
    checking = 1'b0;
    clk      = 1'bx;
    rst_n    = 1'bx;
    #640 clk = 1'b0;
    forever #1280 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((cycle % 100) == 0) begin
      $display("cycle %0d", cycle);
    end
  end

  initial begin
    #2000 rst_n = 1'b0;
    @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(posedge clk);
    #100 rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("PASS: tb_gate_toe_small, controls known from reset for %0d cycles",
               ResetCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_toe_small, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

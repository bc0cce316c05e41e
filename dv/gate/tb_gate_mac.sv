// =============================================================================
// tb_gate_mac.sv : gy_mac netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_mac;

  localparam int ResetCycles = 8;
  localparam int ReadyCycles = 32;
  localparam int RunCycles   = 400;
  localparam logic [7:0] XgmiiIdle = 8'h07;

  logic clk;
  logic rst_n;
  logic top_ready;
  logic checking;
  int   errors;

  // ---- Netlist ----------------------------------------------------------------
  // Every input idles, and the receive lanes carry idle characters
  gy_mac dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .top_ready       (top_ready),
      .xgmii_rx_data   ({8{XgmiiIdle}}),
      .xgmii_rx_ctrl   (8'hFF),
      .txspec_mac_start(1'b0),
      .txspec_mac_beat ('0)
  );

  // Struct ports are flat in the netlist, and valid is the top bit of each
  logic rx_beat_valid;
  logic rx_end_valid;

  assign rx_beat_valid = dut.mac_rxparse_beat[$left(dut.mac_rxparse_beat)];
  assign rx_end_valid  = dut.mac_rxparse_end[$left(dut.mac_rxparse_end)];

  // ---- Checks -----------------------------------------------------------------
  task automatic known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      $display("FAIL: %s is %b at %0t", name, value, $time);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      known("xgmii_tx_ctrl", 64'(dut.xgmii_tx_ctrl));
      known("mac_rxparse_beat.valid", 64'(rx_beat_valid));
      known("mac_rxparse_end.valid", 64'(rx_end_valid));
      known("mac_time_rx_start", 64'(dut.mac_time_rx_start));
      known("mac_time_tx_start", 64'(dut.mac_time_tx_start));
      known("mac_txspec_ready", 64'(dut.mac_txspec_ready));
      known("mac_csr_rx_good", 64'(dut.mac_csr_rx_good));
      known("mac_csr_rx_drop_valid", 64'(dut.mac_csr_rx_drop_valid));
      known("mac_csr_tx_frame", 64'(dut.mac_csr_tx_frame));
      known("mac_csr_tx_killed", 64'(dut.mac_csr_tx_killed));
    end
  end

  // ---- Stimulus ---------------------------------------------------------------
  // The clock and every flop start unknown. Reset is asserted after the first
  // edge, so the netlist is seen to leave X on its reset alone.
  initial begin
    errors    = 0;
    checking  = 1'b0;
    clk       = 1'bx;
    rst_n     = 1'bx;
    top_ready = 1'b0;
    #640 clk = 1'b0;
    forever #1280 clk = ~clk;
  end

  initial begin
    #2000 rst_n = 1'b0;
    @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(posedge clk);
    #100 rst_n = 1'b1;
    repeat (ReadyCycles) @(posedge clk);
    #100 top_ready = 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("PASS: tb_gate_mac, controls known from reset for %0d cycles",
               ResetCycles + ReadyCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_mac, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_gate_csr.sv : gy_csr netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_csr;

  localparam int ResetCycles = 8;
  localparam int ReadyCycles = 32;
  localparam int RunCycles   = 400;

  logic clk;
  logic rst_n;
  logic top_ready;
  logic checking;
  int   errors;

  // ---- Netlist ----------------------------------------------------------------
  // Every input idles, and the host accepts every response
  gy_csr dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (top_ready),
      .s_axil_awvalid           (1'b0),
      .s_axil_awaddr            ('0),
      .s_axil_wvalid            (1'b0),
      .s_axil_wdata             ('0),
      .s_axil_wstrb             ('0),
      .s_axil_bready            (1'b1),
      .s_axil_arvalid           (1'b0),
      .s_axil_araddr            ('0),
      .s_axil_rready            (1'b1),
      .session_csr_cfg_done     (1'b0),
      .session_csr_event_valid  (1'b0),
      .session_csr_event_session('0),
      .session_hot              ('0),
      .session_csr_wait         ('0),
      .mac_csr_rx_good          ('0),
      .mac_csr_rx_drop_valid    ('0),
      .mac_csr_rx_drop          ('0),
      .mac_csr_tx_frame         ('0),
      .mac_csr_tx_killed        ('0),
      .rxparse_verdict          ('0),
      .tcprx_csr_cnt            ('0),
      .txspec_commit            ('0),
      .mac_rxparse_beat         ('0),
      .time_frame_rx_ts         ('0),
      .host_rx_tready           (1'b1),
      .host_tx_tvalid           (1'b0),
      .host_tx_tdata            ('0),
      .host_tx_tkeep            ('0),
      .host_tx_tlast            (1'b0),
      .host_tx_tuser            ('0),
      .txsched_csr_host_grant   ('0),
      .txspec_csr_host_pop      ('0)
  );

  // ---- Checks -----------------------------------------------------------------
  task automatic known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      $display("FAIL: %s is %b at %0t", name, value, $time);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      known("s_axil_awready", 64'(dut.s_axil_awready));
      known("s_axil_wready", 64'(dut.s_axil_wready));
      known("s_axil_bvalid", 64'(dut.s_axil_bvalid));
      known("s_axil_arready", 64'(dut.s_axil_arready));
      known("s_axil_rvalid", 64'(dut.s_axil_rvalid));
      known("irq", 64'(dut.irq));
      known("host_rx_tvalid", 64'(dut.host_rx_tvalid));
      known("host_tx_tready", 64'(dut.host_tx_tready));
      known("csr_txsched_host_req", 64'(dut.csr_txsched_host_req));
      known("csr_init_done", 64'(dut.csr_init_done));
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
      $display("PASS: tb_gate_csr, controls known from reset for %0d cycles",
               ResetCycles + ReadyCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_csr, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

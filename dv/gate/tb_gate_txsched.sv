// =============================================================================
// tb_gate_txsched.sv : gy_txsched netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_txsched;

  localparam int ResetCycles = 8;
  localparam int ReadyCycles = 32;
  localparam int RunCycles   = 400;

  logic clk;
  logic rst_n;
  logic top_ready;
  logic checking;
  int   errors;

  // ---- Netlist ----------------------------------------------------------------
  // Every input idles, and no session asks to send
  gy_txsched dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (top_ready),
      .ord_arm_valid            (1'b0),
      .ord_arm                  ('0),
      .ord_late_valid           (1'b0),
      .ord_late                 ('0),
      .ord_go_valid             (1'b0),
      .ord_go                   ('0),
      .session_hot              ('0),
      .session_txsched_req_valid('0),
      .session_txsched_req_kind ('0),
      .tcprx_txsched_ack_req    ('0),
      .rtx_txsched_stage        ('0),
      .csr_txsched_host_req     ('0),
      .txspec_txsched_ready     ('1),
      .ordtab_txsched_arm_rsp   ('0),
      .txspec_commit            ('0),
      .mac_time_tx_start        ('0),
      .mac_time_tx_lane4        ('0),
      .time_txsched_tx_ts       ('0),
      .time_cycle               ('0),
      .csr_session_cfg          ('0),
      .csr_tpl_wr               ('0),
      .csr_mtpl_wr              ('0)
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
      known("ord_arm_ready", 64'(dut.ord_arm_ready));
      known("ord_refuse_valid", 64'(dut.ord_refuse_valid));
      known("ord_start_valid", 64'(dut.ord_start_valid));
      known("ord_status_valid", 64'(dut.ord_status_valid));
      known("txsched_rtx_grant", 64'(dut.txsched_rtx_grant));
      known("txsched_rtx_discard", 64'(dut.txsched_rtx_discard));
      known("txsched_csr_host_grant", 64'(dut.txsched_csr_host_grant));
      known("txsched_txspec_late_valid", 64'(dut.txsched_txspec_late_valid));
      known("txsched_txspec_go_valid", 64'(dut.txsched_txspec_go_valid));
      known("txsched_ordtab_arm_take", 64'(dut.txsched_ordtab_arm_take));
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
      $display("PASS: tb_gate_txsched, controls known from reset for %0d cycles",
               ResetCycles + ReadyCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_txsched, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

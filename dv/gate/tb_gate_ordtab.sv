// =============================================================================
// tb_gate_ordtab.sv : gy_ordtab netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_ordtab;

  localparam int ResetCycles = 8;
  localparam int ReadyCycles = 32;
  localparam int RunCycles   = 400;

  logic clk;
  logic rst_n;
  logic checking;
  int   errors;

  // ---- Netlist ----------------------------------------------------------------
  // Every input idles
  gy_ordtab dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ord_arm_valid          (1'b0),
      .ord_arm_ready          (1'b0),
      .ord_arm                ('0),
      .txsched_ordtab_arm_req ('0),
      .txsched_ordtab_arm_take(1'b0),
      .txspec_commit          ('0),
      .frame_ordtab_rec_valid ('0),
      .frame_ordtab_rec       ('0),
      .session_ordtab_sweep   ('0)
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
      known("ord_evt_valid", 64'(dut.ord_evt_valid));
      known("ordtab_frame_rec_ready", 64'(dut.ordtab_frame_rec_ready));
      known("ordtab_session_sweep_done_valid", 64'(dut.ordtab_session_sweep_done_valid));
      known("ordtab_init_done", 64'(dut.ordtab_init_done));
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
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("PASS: tb_gate_ordtab, controls known from reset for %0d cycles",
               ResetCycles + ReadyCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_ordtab, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

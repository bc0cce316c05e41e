// =============================================================================
// tb_gate_frame.sv : gy_frame netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_frame;

  localparam int ResetCycles = 8;
  localparam int ReadyCycles = 32;
  localparam int RunCycles   = 400;

  logic clk;
  logic rst_n;
  logic checking;
  int   errors;

  // ---- Netlist ----------------------------------------------------------------
  // Every input idles, and both record consumers are ready
  gy_frame dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcprx_frame_beat         ('0),
      .rxparse_verdict          ('0),
      .tcprx_frame_clear_valid  (1'b0),
      .tcprx_frame_clear_session('0),
      .time_frame_rx_ts         ('0),
      .session_frame_rec_ready  (1'b1),
      .ordtab_frame_rec_ready   (1'b1)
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
      known("dec_tvalid", 64'(dut.dec_tvalid));
      known("dec_tlast", 64'(dut.dec_tlast));
      known("frame_session_rec_valid", 64'(dut.frame_session_rec_valid));
      known("frame_ordtab_rec_valid", 64'(dut.frame_ordtab_rec_valid));
      known("frame_init_done", 64'(dut.frame_init_done));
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
      $display("PASS: tb_gate_frame, controls known from reset for %0d cycles",
               ResetCycles + ReadyCycles + RunCycles);
    end else begin
      $display("FAIL: tb_gate_frame, %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

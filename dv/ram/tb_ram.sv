// =============================================================================
// tb_ram.sv : testbench top for the RAM wrappers, FIFO and reset sync
// =============================================================================

module tb_ram;

  localparam int MaxCycles = 200000;

  logic  clk;
  string test_name;
  int    cycles;

  // ---- Test selection ----------------------------------------------------------
  typedef enum int {
    Ram1pFlop,
    Ram1pMacro,
    Ram1r1wFlop,
    Ram1r1wMacro,
    FifoPlainFlop,
    FifoPlainRam,
    FifoCommitFlop,
    FifoCommitRam,
    RstSync,
    TestCount
  } test_e;

  localparam string TestNames[TestCount] = '{
      "ram_1p_flop",
      "ram_1p_macro",
      "ram_1r1w_flop",
      "ram_1r1w_macro",
      "fifo_plain_flop",
      "fifo_plain_ram",
      "fifo_commit_flop",
      "fifo_commit_ram",
      "rst_sync"
  };

  logic [TestCount-1:0] start;
  logic [TestCount-1:0] done;
  int                   errors[TestCount];

  // ---- Units under test --------------------------------------------------------
  // 24 x 100 fits in flops, and 72 x 600 tiles 3 x 3 fakeram7_256x32 with padding
  tb_ram_1p_check #(
      .WIDTH(24),
      .DEPTH(100)
  ) u_ram_1p_flop (
      .clk   (clk),
      .start (start[Ram1pFlop]),
      .done  (done[Ram1pFlop]),
      .errors(errors[Ram1pFlop])
  );

  tb_ram_1p_check #(
      .WIDTH(72),
      .DEPTH(600)
  ) u_ram_1p_macro (
      .clk   (clk),
      .start (start[Ram1pMacro]),
      .done  (done[Ram1pMacro]),
      .errors(errors[Ram1pMacro])
  );

  // 40 x 64 fits in flops, and 100 x 200 tiles 2 x 2 fakeregfile_128x64
  tb_ram_1r1w_check #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_ram_1r1w_flop (
      .clk   (clk),
      .start (start[Ram1r1wFlop]),
      .done  (done[Ram1r1wFlop]),
      .errors(errors[Ram1r1wFlop])
  );

  tb_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(200)
  ) u_ram_1r1w_macro (
      .clk   (clk),
      .start (start[Ram1r1wMacro]),
      .done  (done[Ram1r1wMacro]),
      .errors(errors[Ram1r1wMacro])
  );

  // Flop FIFOs up to 4,096 bits, RAM FIFOs above
  tb_fifo_check #(
      .WIDTH (16),
      .DEPTH (8),
      .COMMIT(1'b0)
  ) u_fifo_plain_flop (
      .clk   (clk),
      .start (start[FifoPlainFlop]),
      .done  (done[FifoPlainFlop]),
      .errors(errors[FifoPlainFlop])
  );

  tb_fifo_check #(
      .WIDTH (72),
      .DEPTH (64),
      .COMMIT(1'b0)
  ) u_fifo_plain_ram (
      .clk   (clk),
      .start (start[FifoPlainRam]),
      .done  (done[FifoPlainRam]),
      .errors(errors[FifoPlainRam])
  );

  tb_fifo_check #(
      .WIDTH (20),
      .DEPTH (16),
      .COMMIT(1'b1)
  ) u_fifo_commit_flop (
      .clk   (clk),
      .start (start[FifoCommitFlop]),
      .done  (done[FifoCommitFlop]),
      .errors(errors[FifoCommitFlop])
  );

  tb_fifo_check #(
      .WIDTH (64),
      .DEPTH (128),
      .COMMIT(1'b1)
  ) u_fifo_commit_ram (
      .clk   (clk),
      .start (start[FifoCommitRam]),
      .done  (done[FifoCommitRam]),
      .errors(errors[FifoCommitRam])
  );

  tb_rst_sync_check u_rst_sync (
      .clk   (clk),
      .start (start[RstSync]),
      .done  (done[RstSync]),
      .errors(errors[RstSync])
  );

  // ---- Clock and watchdog ------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MaxCycles) begin
      $display("FAIL: %s: watchdog expired after %0d cycles", test_name, cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---- Run ---------------------------------------------------------------------
  initial begin
    int selected;

    cycles   = 0;
    start    = '0;
    selected = -1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    for (int i = 0; i < TestCount; i++) begin
      if (TestNames[i] == test_name) begin
        selected = i;
      end
    end
    if (selected < 0) begin
      $display("FAIL: unknown test '%s'", test_name);
      $fatal(1, "unknown test");
    end

    repeat (4) @(posedge clk);
    start[selected] = 1'b1;
    wait (done[selected]);
    repeat (4) @(posedge clk);

    if (errors[selected] != 0) begin
      $display("FAIL: %s: %0d errors", test_name, errors[selected]);
      $fatal(1, "test failed");
    end
    $display("PASS: %s", test_name);
    $finish;
  end

endmodule

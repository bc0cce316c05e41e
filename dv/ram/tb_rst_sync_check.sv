// =============================================================================
// tb_rst_sync_check.sv : directed check of gy_rst_sync
// =============================================================================

module tb_rst_sync_check (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  logic rst_n;
  logic rst_sync_n;

  gy_rst_sync u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  task automatic fail(input string what);
    errors++;
    $display("FAIL: rst_sync at %0t: %s", $time, what);
  endtask

  // Assert away from any edge, release at a random point of the cycle
  task automatic pulse(input int low_cycles);
    int rising_edges;

    @(posedge clk);
    #($urandom_range(4, 1));
    rst_n = 1'b0;
    #0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      fail("output not asserted at once");
    end
    repeat (low_cycles) @(posedge clk);
    #($urandom_range(4, 1));
    rst_n = 1'b1;

    // Released on the second rising edge after rst_n
    rising_edges = 0;
    while (rst_sync_n !== 1'b1 && rising_edges < 5) begin
      @(posedge clk);
      rising_edges++;
      #1;
      if (rising_edges < 2 && rst_sync_n !== 1'b0) begin
        fail($sformatf("released after %0d edges", rising_edges));
      end
    end
    if (rising_edges != 2) begin
      fail($sformatf("released after %0d edges, expected 2", rising_edges));
    end
  endtask

  initial begin
    rst_n  = 1'b1;
    done   = 1'b0;
    errors = 0;

    wait (start);
    for (int i = 0; i < 20; i++) begin
      pulse($urandom_range(3, 1));
      repeat ($urandom_range(3)) @(posedge clk);
    end
    done = 1'b1;
  end

endmodule

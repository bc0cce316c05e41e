// =============================================================================
// tb_ram_1p_check.sv : random check of one gy_ram_1p against a model
// =============================================================================

module tb_ram_1p_check #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int OPS   = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 en;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  gy_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // ---- Reference model -------------------------------------------------------
  logic [WIDTH-1:0] model         [DEPTH];
  bit               known         [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;
  int               reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) begin
      word[i] = 1'($urandom);
    end
    return word;
  endfunction

  // ---- Stimulus and check ----------------------------------------------------
  initial begin
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    done          = 1'b0;
    errors        = 0;
    expect_valid  = 1'b0;
    reads_checked = 0;
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = 1'b0;
    end

    wait (start);

    // The first DEPTH operations write every word once, with a read behind
    // every write, then the operations are random.
    for (int op = 0; op < OPS + 2 * DEPTH; op++) begin
      @(negedge clk);

      if (expect_valid) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          $display("FAIL: ram_1p %0dx%0d read %h, expected %h at operation %0d", DEPTH, WIDTH,
                   rdata, expected, op);
        end
      end

      if (op < 2 * DEPTH) begin
        en   = 1'b1;
        we   = (op % 2) == 0;
        addr = AddrWidth'(op / 2);
      end else begin
        en   = $urandom_range(99) < 70;
        we   = $urandom_range(1) == 1;
        addr = AddrWidth'($urandom_range(DEPTH - 1));
      end
      wdata = random_word();

      if (en && we) begin
        model[addr]  = wdata;
        known[addr]  = 1'b1;
        expect_valid = 1'b0;
      end else if (en) begin
        expected     = model[addr];
        expect_valid = known[addr];
      end
    end

    @(negedge clk);
    en = 1'b0;
    if (reads_checked < OPS / 4) begin
      errors++;
      $display("FAIL: ram_1p %0dx%0d checked only %0d reads", DEPTH, WIDTH, reads_checked);
    end
    done = 1'b1;
  end

endmodule

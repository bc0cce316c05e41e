// =============================================================================
// tb_ram_1r1w_check.sv : random check of one gy_ram_1r1w against a model
// =============================================================================

module tb_ram_1r1w_check #(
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
  localparam bit Macro = (longint'(WIDTH) * longint'(DEPTH)) > gy_pkg::GY_RAM_FLOP_BITS;

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    WIDTH-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    WIDTH-1:0] wdata;

  gy_ram_1r1w #(
      .WIDTH          (WIDTH),
      .DEPTH          (DEPTH),
      .ALLOW_COLLISION(1'b1)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // ---- Reference model -------------------------------------------------------
  logic [WIDTH-1:0] model              [DEPTH];
  bit               known              [DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] written;
  bit               expect_valid;
  int               reads_checked;
  int               collisions_checked;
  bit               collision;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) begin
      word[i] = 1'($urandom);
    end
    return word;
  endfunction

  // ---- Stimulus and check ----------------------------------------------------
  initial begin
    re                 = 1'b0;
    we                 = 1'b0;
    raddr              = '0;
    waddr              = '0;
    wdata              = '0;
    done               = 1'b0;
    errors             = 0;
    expect_valid       = 1'b0;
    reads_checked      = 0;
    collisions_checked = 0;
    collision          = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = 1'b0;
    end

    wait (start);

    // Every word is written once, reading the word written in the cycle
    // before, then the operations are random with forced collisions.
    for (int op = 0; op < OPS + DEPTH; op++) begin
      @(negedge clk);

      // Flops return the old word on a collision and macros an unknown word
      if (expect_valid) begin
        reads_checked++;
        if (collision && Macro) begin
          if ((rdata === expected) || (rdata === written)) begin
            errors++;
            $display("FAIL: ram_1r1w %0dx%0d read %h on a collision at operation %0d", DEPTH,
                     WIDTH, rdata, op);
          end
        end else if (rdata !== expected) begin
          errors++;
          $display("FAIL: ram_1r1w %0dx%0d read %h, expected %h at operation %0d%s", DEPTH, WIDTH,
                   rdata, expected, op, collision ? " (collision)" : "");
        end
      end

      if (op < DEPTH) begin
        we    = 1'b1;
        waddr = AddrWidth'(op);
        re    = op > 0;
        raddr = AddrWidth'(op - 1);
      end else begin
        we    = $urandom_range(99) < 60;
        waddr = AddrWidth'($urandom_range(DEPTH - 1));
        re    = $urandom_range(99) < 60;
        raddr = ($urandom_range(99) < 25) ? waddr : AddrWidth'($urandom_range(DEPTH - 1));
      end
      wdata = random_word();

      if (re) begin
        expected     = model[raddr];
        expect_valid = known[raddr];
        collision    = we && (raddr == waddr);
        written      = wdata;
        if (collision && expect_valid) begin
          collisions_checked++;
        end
      end
      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    if (reads_checked < OPS / 4 || collisions_checked < OPS / 50) begin
      errors++;
      $display("FAIL: ram_1r1w %0dx%0d checked only %0d reads and %0d collisions", DEPTH, WIDTH,
               reads_checked, collisions_checked);
    end
    done = 1'b1;
  end

endmodule

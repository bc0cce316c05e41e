// =============================================================================
// gy_ram_1r1w_chk.sv : bound assertions for gy_ram_1r1w
// =============================================================================

module gy_ram_1r1w_chk #(
    parameter  int DEPTH           = 64,
    parameter  bit ALLOW_COLLISION = 1'b0,
    localparam int ADDR_WIDTH      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr
);

  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));

  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));

  // A read of the word being written returns an undefined word from a macro.
  // Only an instance that declares it, and discards or forwards the word, may
  // do so.
  if (!ALLOW_COLLISION) begin : g_no_collision
    a_collision :
    assert property (@(posedge clk) !(re && we && (raddr == waddr)));
  end

endmodule

`ifndef SYNTHESIS
bind gy_ram_1r1w gy_ram_1r1w_chk #(
    .DEPTH          (DEPTH),
    .ALLOW_COLLISION(ALLOW_COLLISION)
) u_gy_ram_1r1w_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);
`endif

// =============================================================================
// gy_ram_1p_chk.sv : bound assertions for gy_ram_1p
// =============================================================================

module gy_ram_1p_chk #(
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic [ADDR_WIDTH-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH));

endmodule

`ifndef SYNTHESIS
bind gy_ram_1p gy_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_gy_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
`endif

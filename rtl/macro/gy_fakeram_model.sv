// =============================================================================
// gy_fakeram_model.sv : behavioural model of an ASAP7 single-port fakeram
// =============================================================================

module gy_fakeram_model #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 256,
    parameter int ADDR_WIDTH = 8
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  // The contents start random or X, and the output is X after a write because
  // the library gives no write-through behaviour. The output holds while the
  // macro is deselected.
  logic [WIDTH-1:0] mem_q[DEPTH];

  // ---- Write -----------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // ---- Read ------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : mem_q[addr_in];
    end
  end

endmodule

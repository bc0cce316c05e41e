// =============================================================================
// gy_fakeregfile_model.sv : behavioural model of an ASAP7 1R1W fakeregfile
// =============================================================================

module gy_fakeregfile_model #(
    parameter int WIDTH      = 64,
    parameter int DEPTH      = 64,
    parameter int ADDR_WIDTH = 6
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  // The library does not state the mask polarity or the result of a read and
  // a write to one word on the same edge. The model takes a set mask bit as
  // write-enable and returns the old word, with both clocks tied together.
  logic [WIDTH-1:0] mem_q[DEPTH];

  // ---- Write -----------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // ---- Read ------------------------------------------------------------------
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule

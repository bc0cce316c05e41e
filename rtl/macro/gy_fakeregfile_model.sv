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
  // write-enable, with both clocks tied together, and returns an unknown value
  // in the written bits of such a read. Verilator has no X, so there the bits
  // are random, which no user can mistake for either word.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic             collide;

  assign collide = ren_in && wen_in && (raddr_in == waddr_in);

  // ---- Write -----------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // ---- Read ------------------------------------------------------------------
  localparam int RandomWords = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] unknown_word();
    logic [RandomWords*32-1:0] word;
`ifdef VERILATOR
    for (int i = 0; i < RandomWords; i++) begin
      word[32*i+:32] = $urandom;
    end
`else
    word = 'x;
`endif
    return word[WIDTH-1:0];
  endfunction

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= collide ? (mem_q[raddr_in] & ~wmask_in) | (unknown_word() & wmask_in)
                           : mem_q[raddr_in];
    end
  end

endmodule

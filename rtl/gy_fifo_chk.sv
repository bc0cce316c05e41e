// =============================================================================
// gy_fifo_chk.sv : bound assertions for gy_fifo
// =============================================================================

module gy_fifo_chk
  import gy_pkg::*;
#(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 16,
    parameter  bit COMMIT    = 1'b0,
    localparam int PTR_WIDTH = $clog2(DEPTH) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push,
    input logic                 full,
    input logic                 pop,
    input logic [    WIDTH-1:0] pop_data,
    input logic                 empty,
    input logic [PTR_WIDTH-1:0] count,
    input logic [PTR_WIDTH-1:0] committed_count,
    input logic                 mark,
    input logic                 rollback,
    input logic                 commit,
    input logic [PTR_WIDTH-1:0] wr_ptr_q,
    input logic [PTR_WIDTH-1:0] commit_ptr,
    input logic [PTR_WIDTH-1:0] mark_ptr,
    input logic [PTR_WIDTH-1:0] pop_ptr_q
);

  localparam logic [PTR_WIDTH-1:0] Depth = PTR_WIDTH'(DEPTH);
  localparam bit UseRam = (longint'(WIDTH) * longint'(DEPTH) > GY_RAM_FLOP_BITS);

  // ---- Handshake -------------------------------------------------------------
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // The head holds until it is popped
  logic             head_held_q;
  logic [WIDTH-1:0] head_data_q;

  always_ff @(posedge clk) begin
    head_held_q <= !empty && !pop;
    head_data_q <= pop_data;
  end

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_held_q |-> (!empty && (pop_data == head_data_q)));

  // ---- Commit controls -------------------------------------------------------
  if (COMMIT) begin : g_commit
    logic [PTR_WIDTH-1:0] mark_target_q;

    always_ff @(posedge clk) begin
      mark_target_q <= (mark && rollback) ? mark_ptr : wr_ptr_q;
    end

    a_mark_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
      (mark || commit) |=> (mark_ptr == mark_target_q));
  end else begin : g_plain
    a_plain_no_commit :
    assert property (@(posedge clk) disable iff (!rst_n) !(mark || rollback || commit));
  end

  a_rollback_not_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(rollback && commit));

  // The mark must lie between the committed and the write pointer, so that a
  // rollback removes only uncommitted records and never passes the reader.
  a_rollback_above_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rollback |-> ((mark_ptr - commit_ptr) <= (wr_ptr_q - commit_ptr)));

  a_rollback_above_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    rollback |-> ((mark_ptr - pop_ptr_q) <= (wr_ptr_q - pop_ptr_q)));

  // ---- Counts ----------------------------------------------------------------
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == (wr_ptr_q - pop_ptr_q)) && (count <= Depth));

  a_committed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (committed_count == (commit_ptr - pop_ptr_q)) && (committed_count <= count));

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == Depth));

  a_empty_when_none :
  assert property (@(posedge clk) disable iff (!rst_n) (committed_count == '0) |-> empty);

  // A RAM-based FIFO shows a committed word at most two cycles late.
  if (UseRam) begin : g_ram
    logic       stalled;
    logic [1:0] stalled_cycles_q;

    assign stalled = empty && (committed_count != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_cycles_q <= '0;
      end else if (!stalled) begin
        stalled_cycles_q <= '0;
      end else if (stalled_cycles_q != 2'd3) begin
        stalled_cycles_q <= stalled_cycles_q + 1'b1;
      end
    end

    a_fetch_latency :
    assert property (@(posedge clk) disable iff (!rst_n) stalled_cycles_q <= 2'd2);
  end else begin : g_flop
    a_empty :
    assert property (@(posedge clk) disable iff (!rst_n) empty == (committed_count == '0));
  end

endmodule

`ifndef SYNTHESIS
bind gy_fifo gy_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .COMMIT(COMMIT)
) u_gy_fifo_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push           (push),
    .full           (full),
    .pop            (pop),
    .pop_data       (pop_data),
    .empty          (empty),
    .count          (count),
    .committed_count(committed_count),
    .mark           (mark),
    .rollback       (rollback),
    .commit         (commit),
    .wr_ptr_q       (wr_ptr_q),
    .commit_ptr     (commit_ptr),
    .mark_ptr       (mark_ptr),
    .pop_ptr_q      (pop_ptr_q)
);
`endif

// =============================================================================
// gy_fifo.sv : synchronous FIFO with optional commit and rollback
// =============================================================================

module gy_fifo
  import gy_pkg::*;
#(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 16,
    parameter  bit COMMIT    = 1'b0,
    localparam int PTR_WIDTH = $clog2(DEPTH) + 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  logic [    WIDTH-1:0] push_data,
    output logic                 full,
    input  logic                 pop,
    output logic [    WIDTH-1:0] pop_data,
    output logic                 empty,
    output logic [PTR_WIDTH-1:0] count,
    output logic [PTR_WIDTH-1:0] committed_count,
    input  logic                 mark,
    input  logic                 rollback,
    input  logic                 commit
);

  // Mark, rollback and commit act before a push in the same cycle, so that
  // push belongs to the next frame. A plain FIFO commits every push at once.
  // Rollback and commit must not meet in one cycle.

  localparam int IndexWidth = PTR_WIDTH - 1;
  localparam bit UseRam = (longint'(WIDTH) * longint'(DEPTH) > GY_RAM_FLOP_BITS);

  // ---- Parameter checks ------------------------------------------------------
  if (WIDTH < 1 || DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_size
    $fatal(1, "gy_fifo: DEPTH %0d must be a power of two of at least 2", DEPTH);
  end

  // ---- Pointers --------------------------------------------------------------
  logic [PTR_WIDTH-1:0] wr_ptr_q;
  logic [PTR_WIDTH-1:0] wr_base;
  logic [PTR_WIDTH-1:0] commit_ptr;
  logic [PTR_WIDTH-1:0] mark_ptr;
  logic [PTR_WIDTH-1:0] pop_ptr_q;
  logic                 restore;

  assign restore = COMMIT && rollback;
  assign wr_base = restore ? mark_ptr : wr_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push || restore) begin
      wr_ptr_q <= wr_base + PTR_WIDTH'(push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ptr_q <= '0;
    end else if (pop) begin
      pop_ptr_q <= pop_ptr_q + 1'b1;
    end
  end

  if (COMMIT) begin : g_commit
    logic [PTR_WIDTH-1:0] commit_ptr_q;
    logic [PTR_WIDTH-1:0] mark_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_ptr_q <= '0;
      end else if (commit) begin
        commit_ptr_q <= wr_ptr_q;
      end
    end

    // A commit also moves the mark, so that a rollback with no mark since the
    // last commit removes only the records pushed after that commit.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_ptr_q <= '0;
      end else if (mark || commit) begin
        mark_ptr_q <= mark ? wr_base : wr_ptr_q;
      end
    end

    assign commit_ptr = commit_ptr_q;
    assign mark_ptr   = mark_ptr_q;
  end else begin : g_plain
    assign commit_ptr = wr_ptr_q;
    assign mark_ptr   = wr_ptr_q;
  end

  // ---- Status ----------------------------------------------------------------
  assign count           = wr_ptr_q - pop_ptr_q;
  assign committed_count = commit_ptr - pop_ptr_q;
  assign full            = (count == PTR_WIDTH'(DEPTH));

  // ---- Storage ---------------------------------------------------------------
  if (!UseRam) begin : g_flop
    // Flop array
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[wr_base[IndexWidth-1:0]] <= push_data;
      end
    end

    assign pop_data = mem_q[pop_ptr_q[IndexWidth-1:0]];
    assign empty    = (committed_count == '0);
  end else begin : g_ram
    // Committed words are fetched into a two-word output buffer so that the
    // head is visible without the RAM read latency, and a fetched word that
    // meets an empty buffer is presented straight from the RAM read data.
    // Empty therefore follows committed_count by up to two cycles.
    logic [PTR_WIDTH-1:0] fetch_ptr_q;
    logic                 fetch;
    logic                 fetch_q;
    logic [          1:0] held_q;
    logic [          1:0] held_next;
    logic                 head_q;
    logic                 store;
    logic                 store_slot;
    logic [    WIDTH-1:0] ram_rdata;
    logic [    WIDTH-1:0] held_data_q [2];

    // Fetch when the buffer can take the word one cycle later
    assign held_next = held_q + {1'b0, fetch_q} - {1'b0, pop};
    assign fetch     = (fetch_ptr_q != commit_ptr) && (held_next <= 2'd1);

    gy_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .re   (fetch),
        .raddr(fetch_ptr_q[IndexWidth-1:0]),
        .rdata(ram_rdata),
        .we   (push),
        .waddr(wr_base[IndexWidth-1:0]),
        .wdata(push_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_ptr_q <= '0;
      end else if (fetch) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_q <= 1'b0;
      end else begin
        fetch_q <= fetch;
      end
    end

    // Output buffer
    assign store      = fetch_q && !(pop && (held_q == 2'd0));
    assign store_slot = head_q ^ held_q[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else if (fetch_q || pop) begin
        held_q <= held_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= 1'b0;
      end else if (pop && (held_q != 2'd0)) begin
        head_q <= !head_q;
      end
    end

    always_ff @(posedge clk) begin
      if (store) begin
        held_data_q[store_slot] <= ram_rdata;
      end
    end

    assign pop_data = (held_q != 2'd0) ? held_data_q[head_q] : ram_rdata;
    assign empty    = (held_q == 2'd0) && !fetch_q;
  end

endmodule

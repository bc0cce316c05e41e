// =============================================================================
// gy_tcprx_ooo_tags.sv : Store block tags, lookups and free search
// =============================================================================

module gy_tcprx_ooo_tags
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter  int unsigned PORTS  = GY_MAX_PORTS,
    parameter  int unsigned BLOCKS = 64,
    localparam int unsigned BlockW = $clog2(BLOCKS)
) (
    input logic clk,
    input logic rst_n,

    // store words of the write queues
    input  logic         [PORTS-1:0]             word_valid,
    input  gy_ooo_word_t [PORTS-1:0]             word,
    input  logic         [PORTS-1:0]             alloc_ok,
    input  logic         [PORTS-1:0]             alloc_new,
    input  logic         [PORTS-1:0][BlockW-1:0] alloc_block,
    output logic         [PORTS-1:0]             word_hit,
    output logic         [PORTS-1:0][BlockW-1:0] word_block,
    output logic         [ BlockW:0]             free_low,
    output logic         [ BlockW:0]             free_high,

    // pending marks end at the merge of the port
    input logic [PORTS-1:0] pend_clear,

    // drain lookups
    input  gy_sess_t    [PORTS-1:0]             look_session,
    input  gy_ooo_win_t [PORTS-1:0]             look_win,
    output logic        [PORTS-1:0]             look_hit,
    output logic        [PORTS-1:0][BlockW-1:0] look_block,

    // tag of a read-modify-write
    input  gy_sess_t                 rmw_session,
    input  gy_ooo_win_t              rmw_win,
    input  logic        [BlockW-1:0] rmw_block,
    output logic                     rmw_tag_ok,

    input  logic        [BLOCKS-1:0] release_now,
    output logic        [BLOCKS-1:0] tag_valid,
    output gy_sess_t    [BLOCKS-1:0] tag_session,
    output gy_ooo_win_t [BLOCKS-1:0] tag_win,
    output logic        [BLOCKS-1:0] tag_pend
);

  localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned WpbW = $clog2(GY_OOO_WPB);

  // A valid block holds window tag_win of session tag_session. A pending block
  // was written by a frame of port pend_port whose merge has not happened,
  // so it is never freed before that merge.

  logic        [BLOCKS-1:0]            tag_valid_q;
  gy_sess_t    [BLOCKS-1:0]            tag_session_q;
  gy_ooo_win_t [BLOCKS-1:0]            tag_win_q;
  logic        [BLOCKS-1:0]            pend_q;
  logic        [BLOCKS-1:0][PortW-1:0] pend_port_q;

  // At most one valid block holds a window, which the bound checker
  // asserts, so the match vector is encoded by OR without a priority chain
  function automatic logic [BlockW:0] lookup(
      input gy_sess_t session, input gy_ooo_win_t win, input logic [BLOCKS-1:0] valid,
      input gy_sess_t [BLOCKS-1:0] tsess, input gy_ooo_win_t [BLOCKS-1:0] twin);
    logic [BLOCKS-1:0] match;
    logic [BlockW-1:0] block;
    block = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      match[b] = valid[b] && (tsess[b] == session) && (twin[b] == win);
      block    = block | (BlockW'(b) & {BlockW{match[b]}});
    end
    return {match != '0, block};
  endfunction

  // ============================================================================
  // Lookups
  // ============================================================================

  always_comb begin
    logic [BlockW:0] hit;
    for (int p = 0; p < PORTS; p++) begin
      hit = lookup(word[p].session, word[p].wnum[GY_OOO_WNUM_W-1:WpbW], tag_valid_q, tag_session_q,
                   tag_win_q);
      word_hit[p] = hit[BlockW];
      word_block[p] = hit[BlockW-1:0];
      hit = lookup(look_session[p], look_win[p], tag_valid_q, tag_session_q, tag_win_q);
      look_hit[p] = hit[BlockW];
      look_block[p] = hit[BlockW-1:0];
    end
  end

  // Port 0 takes the lowest free block and port 1 the highest, so both can
  // take one in a cycle unless a single block is free.
  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (!tag_valid_q[b]) begin
        free_low = {1'b1, BlockW'(b)};
      end
    end
    for (int b = 0; b < BLOCKS; b++) begin
      if (!tag_valid_q[b]) begin
        free_high = {1'b1, BlockW'(b)};
      end
    end
  end

  // A block freed since the word was queued has lost its tag, and the write
  // is dropped
  assign rmw_tag_ok = tag_valid_q[rmw_block] && (tag_session_q[rmw_block] == rmw_session)
                   && (tag_win_q[rmw_block] == rmw_win);

  // ============================================================================
  // Tag registers
  // ============================================================================
  // A word that finds a block marks it pending for its port, which also keeps
  // it from a release in the same cycle.

  for (genvar b = 0; b < BLOCKS; b++) begin : g_tag
    logic                    take;
    logic                    touch;
    logic        [PortW-1:0] port;
    logic                    clear;

    always_comb begin
      take    = 1'b0;
      touch   = 1'b0;
      port    = '0;
      clear   = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (word_valid[p] && alloc_ok[p] && (alloc_block[p] == BlockW'(b))) begin
          touch   = 1'b1;
          take    = alloc_new[p];
          port    = PortW'(p);
        end
        if (pend_clear[p] && (pend_port_q[b] == PortW'(p))) begin
          clear = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_valid_q[b] <= 1'b0;
        pend_q[b]      <= 1'b0;
        pend_port_q[b] <= '0;
      end else begin
        if (take) begin
          tag_valid_q[b] <= 1'b1;
        end else if (release_now[b] && !touch) begin
          tag_valid_q[b] <= 1'b0;
        end
        if (touch) begin
          pend_q[b]      <= 1'b1;
          pend_port_q[b] <= port;
        end else if (clear) begin
          pend_q[b] <= 1'b0;
        end
      end
    end

    // The tag of a block that is not valid is never read, so a free block
    // loads the word of the port whose pick it is in every cycle, and only
    // the valid bit waits for the lookup and the allocation. This keeps the
    // lookup off the enable of the tag fields. A single free block is the
    // pick of both ports and goes to port 0 when port 0 allocates.
    logic load_port1;

    if (PORTS > 1) begin : g_two
      logic pick_low;
      logic pick_high;
      assign pick_low   = free_low[BlockW] && (free_low[BlockW-1:0] == BlockW'(b));
      assign pick_high  = free_high[BlockW] && (free_high[BlockW-1:0] == BlockW'(b));
      assign load_port1 = pick_high && !(pick_low && word_valid[0] && !word_hit[0]);
    end else begin : g_one
      assign load_port1 = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!tag_valid_q[b]) begin
        tag_session_q[b] <= load_port1 ? word[PORTS-1].session : word[0].session;
        tag_win_q[b]     <= load_port1 ? word[PORTS-1].wnum[GY_OOO_WNUM_W-1:WpbW]
                                       : word[0].wnum[GY_OOO_WNUM_W-1:WpbW];
      end
    end
  end

  assign tag_valid   = tag_valid_q;
  assign tag_session = tag_session_q;
  assign tag_win     = tag_win_q;
  assign tag_pend    = pend_q;

endmodule

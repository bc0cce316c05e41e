// =============================================================================
// gy_tcprx_ooo.sv : Shared out-of-order store, held runs and drains
// =============================================================================

module gy_tcprx_ooo
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS     = GY_MAX_PORTS,
    parameter int unsigned SESSIONS  = GY_MAX_SESSIONS,
    parameter int unsigned OOO_BYTES = GY_LARGE_OOO_BYTES
) (
    input logic clk,
    input logic rst_n,

    // acceptance lanes
    input  gy_ooo_beat_t [PORTS-1:0]                  ooo_beat,
    input  gy_ooo_seg_t  [PORTS-1:0]                  ooo_seg,
    input  logic         [PORTS-1:0]                  lane_free,
    input  gy_trx_evt_t  [PORTS-1:0]                  lane_evt,
    input  logic         [PORTS-1:0]                  lane_quiet,
    input  logic         [PORTS-1:0]                  lane_hdr_pulse,
    input  logic         [PORTS-1:0][GY_ROOM_APP_W:0] lane_room_app,
    input  logic         [PORTS-1:0][            4:0] lane_room_ses,
    output gy_acc_beat_t [PORTS-1:0]                  drain_beat,
    output logic         [PORTS-1:0]                  drain_open,
    output gy_sess_t     [PORTS-1:0]                  drain_session,

    // receive state
    input  gy_seq_t      [SESSIONS-1:0] rcv_nxt,
    input  logic                        reset_valid,
    input  gy_sess_t                    reset_session,
    output gy_ooo_runs_t [SESSIONS-1:0] ooo_runs,
    output logic         [SESSIONS-1:0] drain_busy,
    output gy_ooo_end_t  [   PORTS-1:0] ooo_end,
    output gy_cnt_evt_t  [   PORTS-1:0] ooo_cnt
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned Blocks = OOO_BYTES / GY_OOO_BLOCK_BYTES;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned Words = Blocks * GY_OOO_WPB;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned WpbW = $clog2(GY_OOO_WPB);
  localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1;

  // ============================================================================
  // Block tags
  // ============================================================================

  logic         [Blocks-1:0]             tag_valid_q;
  gy_sess_t     [Blocks-1:0]             tag_session_q;
  gy_ooo_win_t  [Blocks-1:0]             tag_win_q;
  logic         [Blocks-1:0]             pend_q;
  logic         [Blocks-1:0]             release_now;

  logic         [ PORTS-1:0]             word_hit;
  logic         [ PORTS-1:0][BlockW-1:0] word_block;
  logic         [  BlockW:0]             free_low;
  logic         [  BlockW:0]             free_high;
  logic         [ PORTS-1:0]             pend_clear;
  gy_sess_t     [ PORTS-1:0]             look_session;
  gy_ooo_win_t  [ PORTS-1:0]             look_win;
  logic         [ PORTS-1:0]             look_hit;
  logic         [ PORTS-1:0][BlockW-1:0] look_block;
  logic                                  rmw_tag_ok;

  // ============================================================================
  // Write path and allocation
  // ============================================================================

  logic         [ PORTS-1:0]             word_valid;
  gy_ooo_word_t [ PORTS-1:0]             word;
  logic         [ PORTS-1:0]             alloc_ok;
  logic         [ PORTS-1:0][BlockW-1:0] alloc_block;
  logic         [ PORTS-1:0]             alloc_new;
  logic         [ PORTS-1:0]             alloc_fail;
  logic         [ PORTS-1:0]             rmw_req;
  gy_ooo_word_t [ PORTS-1:0]             rmw_word;
  logic         [ PORTS-1:0][BlockW-1:0] rmw_block;
  logic         [ PORTS-1:0]             rmw_grant;
  logic         [ PORTS-1:0]             wr_busy;
  logic         [ PORTS-1:0]             wr_overflow;

  for (genvar p = 0; p < PORTS; p++) begin : g_wr
    gy_tcprx_ooo_wr #(
        .BLOCKS(Blocks)
    ) u_wr (
        .clk        (clk),
        .rst_n      (rst_n),
        .ooo_beat   (ooo_beat[p]),
        .word_valid (word_valid[p]),
        .word       (word[p]),
        .alloc_ok   (alloc_ok[p]),
        .alloc_block(alloc_block[p]),
        .alloc_fail (alloc_fail[p]),
        .rmw_req    (rmw_req[p]),
        .rmw_word   (rmw_word[p]),
        .rmw_block  (rmw_block[p]),
        .rmw_grant  (rmw_grant[p]),
        .busy       (wr_busy[p]),
        .overflow   (wr_overflow[p])
    );
  end

  // A word takes the block of its window, or else a free one. Port 0 takes
  // the lowest free block and port 1 the highest.
  always_comb begin
    logic [BlockW:0] pick;
    for (int p = 0; p < PORTS; p++) begin
      pick           = (p == 0) ? free_low : free_high;
      alloc_new[p]   = word_valid[p] && !word_hit[p];
      alloc_block[p] = word_hit[p] ? word_block[p] : pick[BlockW-1:0];
      alloc_ok[p]    = word_hit[p] || pick[BlockW];
      if (p == 1 && alloc_new[0] && alloc_new[p] && (free_low == free_high)) begin
        alloc_ok[p] = 1'b0;
      end
    end
  end

  // ============================================================================
  // Store RAM and read-modify-write
  // ============================================================================
  // Drains read first, port 0 before port 1. A write queue reads only in a
  // cycle no drain uses, and never in two cycles running, so its write lands
  // before its next read of the same word.

  logic                                       ram_re;
  logic         [       AddrW-1:0]            ram_raddr;
  logic         [GY_OOO_LANES-1:0][      7:0] ram_rdata;
  logic         [GY_OOO_LANES-1:0][      7:0] ram_rdata_raw;
  logic         [GY_OOO_LANES-1:0][      7:0] fwd_data_q;
  logic                                       fwd_valid_q;
  logic                                       ram_we;
  logic         [       AddrW-1:0]            ram_waddr;
  logic         [GY_OOO_LANES-1:0][      7:0] ram_wdata;

  logic         [       PORTS-1:0]            rd_req;
  logic         [       PORTS-1:0][AddrW-1:0] rd_addr;
  logic         [       PORTS-1:0]            rd_grant;

  logic                                       rmw_valid_q;
  logic         [       PortW-1:0]            rmw_port_q;
  gy_ooo_word_t                               rmw_word_q;
  logic         [      BlockW-1:0]            rmw_block_q;
  logic         [       PORTS-1:0]            rmw_last_q;

  always_comb begin
    rd_grant  = '0;
    rmw_grant = '0;
    ram_re    = 1'b0;
    ram_raddr = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (rd_req[p]) begin
        rd_grant  = '0;
        rd_grant[p] = 1'b1;
        ram_re    = 1'b1;
        ram_raddr = rd_addr[p];
      end
    end
    if (!ram_re) begin
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (rmw_req[p] && !rmw_last_q[p]) begin
          rmw_grant    = '0;
          rmw_grant[p] = 1'b1;
          ram_re       = 1'b1;
          ram_raddr    = AddrW'({rmw_block[p], rmw_word[p].wnum[WpbW-1:0]});
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_q <= 1'b0;
      rmw_port_q  <= '0;
      rmw_last_q  <= '0;
    end else begin
      rmw_valid_q <= (rmw_grant != '0);
      rmw_last_q  <= rmw_grant;
      for (int p = 0; p < PORTS; p++) begin
        if (rmw_grant[p]) begin
          rmw_port_q <= PortW'(p);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rmw_grant[p]) begin
        rmw_word_q  <= rmw_word[p];
        rmw_block_q <= rmw_block[p];
      end
    end
  end

  assign ram_we    = rmw_valid_q && rmw_tag_ok;
  assign ram_waddr = AddrW'({rmw_block_q, rmw_word_q.wnum[WpbW-1:0]});

  always_comb begin
    for (int l = 0; l < GY_OOO_LANES; l++) begin
      ram_wdata[l] = rmw_word_q.mask[l] ? rmw_word_q.data[l] : ram_rdata[l];
    end
  end

  // A drain can read the word that a stored frame of its own session is
  // writing, so the written word is forwarded to the read in that cycle.
  gy_ram_1r1w #(
      .WIDTH          (GY_OOO_LANES * 8),
      .DEPTH          (Words),
      .ALLOW_COLLISION(1'b1)
  ) u_store_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata_raw),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= ram_re && ram_we && (ram_raddr == ram_waddr);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_re && ram_we && (ram_raddr == ram_waddr)) begin
      fwd_data_q <= ram_wdata;
    end
  end

  assign ram_rdata = fwd_valid_q ? fwd_data_q : ram_rdata_raw;

  gy_tcprx_ooo_tags #(
      .PORTS (PORTS),
      .BLOCKS(Blocks)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (word_valid),
      .word        (word),
      .alloc_ok    (alloc_ok),
      .alloc_new   (alloc_new),
      .alloc_block (alloc_block),
      .word_hit    (word_hit),
      .word_block  (word_block),
      .free_low    (free_low),
      .free_high   (free_high),
      .pend_clear  (pend_clear),
      .look_session(look_session),
      .look_win    (look_win),
      .look_hit    (look_hit),
      .look_block  (look_block),
      .rmw_session (rmw_word_q.session),
      .rmw_win     (rmw_word_q.wnum[GY_OOO_WNUM_W-1:WpbW]),
      .rmw_block   (rmw_block_q),
      .rmw_tag_ok  (rmw_tag_ok),
      .release_now (release_now),
      .tag_valid   (tag_valid_q),
      .tag_session (tag_session_q),
      .tag_win     (tag_win_q),
      .tag_pend    (pend_q)
  );

  // ============================================================================
  // Held runs
  // ============================================================================

  gy_ooo_runs_t [SESSIONS-1:0]            runs_q;
  logic         [SESSIONS-1:0][PortW-1:0] sess_port_q;
  logic         [SESSIONS-1:0]            ready_q;
  logic         [SESSIONS-1:0]            run_written;

  logic         [   PORTS-1:0]            merge_we;
  gy_sess_t     [   PORTS-1:0]            merge_session;
  gy_ooo_runs_t [   PORTS-1:0]            merge_runs;
  logic         [   PORTS-1:0]            merge_done;
  logic         [   PORTS-1:0]            end_drop;
  logic         [   PORTS-1:0]            check_valid;
  gy_sess_t     [   PORTS-1:0]            check_session;
  logic         [   PORTS-1:0]            check_ready;
  logic         [   PORTS-1:0]            end_check_valid;
  gy_sess_t     [   PORTS-1:0]            end_check_session;
  logic         [   PORTS-1:0]            end_check_ready;
  gy_sess_t     [   PORTS-1:0]            rd_session;
  gy_ooo_runs_t [   PORTS-1:0]            rd_runs;
  gy_seq_t      [   PORTS-1:0]            rd_rcv_nxt;
  logic         [   SessW-1:0]            rel_session;
  gy_ooo_runs_t                           rel_runs;

  gy_ooo_end_t  [   PORTS-1:0]            drain_end;
  logic         [   PORTS-1:0]            drain_end_next;

  // A merge is followed by a check of its session in the next cycle
  logic         [   PORTS-1:0]            recheck_q;
  gy_sess_t     [   PORTS-1:0]            recheck_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recheck_q         <= '0;
      recheck_session_q <= '0;
    end else begin
      recheck_q <= merge_we;
      for (int p = 0; p < PORTS; p++) begin
        if (merge_we[p]) begin
          recheck_session_q[p] <= merge_session[p];
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_merge
    gy_tcprx_ooo_merge u_merge (
        .clk              (clk),
        .rst_n            (rst_n),
        .ooo_seg          (ooo_seg[p]),
        .adv_valid        (lane_evt[p].valid && lane_evt[p].advance),
        .adv_session      (lane_evt[p].session),
        .alloc_fail       (alloc_fail[p]),
        .reset_valid      (reset_valid),
        .reset_session    (reset_session),
        .recheck_valid    (recheck_q[p]),
        .recheck_session  (recheck_session_q[p]),
        .end_next         (drain_end_next[p]),
        .drain_end        (drain_end[p]),
        .rd_session       (rd_session[p]),
        .rd_runs          (rd_runs[p]),
        .rd_rcv_nxt       (rd_rcv_nxt[p]),
        .merge_we         (merge_we[p]),
        .merge_session    (merge_session[p]),
        .merge_runs       (merge_runs[p]),
        .merge_done       (merge_done[p]),
        .end_drop         (end_drop[p]),
        .check_valid      (check_valid[p]),
        .check_session    (check_session[p]),
        .check_ready      (check_ready[p]),
        .end_check_valid  (end_check_valid[p]),
        .end_check_session(end_check_session[p]),
        .end_check_ready  (end_check_ready[p]),
        .ooo_cnt          (ooo_cnt[p])
    );
  end

  assign pend_clear = merge_done;

  gy_tcprx_ooo_runs #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_runs (
      .clk              (clk),
      .rst_n            (rst_n),
      .merge_we         (merge_we),
      .merge_session    (merge_session),
      .merge_runs       (merge_runs),
      .drain_end        (drain_end),
      .end_next         (drain_end_next),
      .end_drop         (end_drop),
      .reset_valid      (reset_valid),
      .reset_session    (reset_session),
      .check_valid      (check_valid),
      .check_session    (check_session),
      .check_ready      (check_ready),
      .end_check_valid  (end_check_valid),
      .end_check_session(end_check_session),
      .end_check_ready  (end_check_ready),
      .rcv_nxt          (rcv_nxt),
      .rd_session       (rd_session),
      .rd_runs          (rd_runs),
      .rd_rcv_nxt       (rd_rcv_nxt),
      .rel_session      (rel_session),
      .rel_runs         (rel_runs),
      .runs             (runs_q),
      .ready            (ready_q),
      .port             (sess_port_q),
      .written          (run_written)
  );

  assign ooo_runs = runs_q;

  gy_tcprx_ooo_release #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .BLOCKS  (Blocks)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_done   (merge_done),
      .merge_session(merge_session),
      .drain_end    (drain_end),
      .reset_valid  (reset_valid),
      .reset_session(reset_session),
      .run_written  (run_written),
      .rel_session  (rel_session),
      .rel_runs     (rel_runs),
      .tag_valid    (tag_valid_q),
      .tag_session  (tag_session_q),
      .tag_win      (tag_win_q),
      .tag_pend     (pend_q),
      .release_now  (release_now)
  );

  // ============================================================================
  // Drains
  // ============================================================================

  logic     [PORTS-1:0]               busy_valid;
  gy_sess_t [PORTS-1:0]               busy_session;
  logic     [PORTS-1:0]               drain_fault;
  logic     [PORTS-1:0][SESSIONS-1:0] port_ready;
  logic     [PORTS-1:0][SESSIONS-1:0] drain_pick;
  gy_sess_t [PORTS-1:0]               last_q;

  // ---- Drain order -------------------------------------------------------------
  // Ready sessions of a port are served in rotation, from the session after
  // the one whose run ended last on the port. The drain engine is given the
  // chosen session alone.

  for (genvar p = 0; p < PORTS; p++) begin : g_order
    logic [SESSIONS-1:0] after;
    logic [SESSIONS-1:0] pool;

    always_comb begin
      for (int s = 0; s < SESSIONS; s++) begin
        port_ready[p][s] = ready_q[s] && (sess_port_q[s] == PortW'(p));
        after[s]         = port_ready[p][s] && (GY_SESS_W'(s) > last_q[p]);
      end
      pool          = (after != '0) ? after : port_ready[p];
      drain_pick[p] = pool & ~(pool - SESSIONS'(1));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_q[p] <= GY_SESS_W'(SESSIONS - 1);
      end else if (drain_end[p].valid) begin
        last_q[p] <= drain_end[p].session;
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_drain
    gy_tcprx_ooo_drain #(
        .SESSIONS(SESSIONS),
        .BLOCKS  (Blocks)
    ) u_drain (
        .clk           (clk),
        .rst_n         (rst_n),
        .ready         (drain_pick[p]),
        .runs          (runs_q),
        .rcv_nxt       (rcv_nxt),
        .free          (lane_free[p]),
        .quiet         (lane_quiet[p]),
        .hdr_pulse     (lane_hdr_pulse[p]),
        .room_app      (lane_room_app[p]),
        .room_ses      (lane_room_ses[p]),
        .wr_busy       (wr_busy[p] || (rmw_valid_q && (rmw_port_q == PortW'(p)))),
        .merge_done    (merge_done[p]),
        .reset_valid   (reset_valid),
        .reset_session (reset_session),
        .look_session  (look_session[p]),
        .look_win      (look_win[p]),
        .look_hit      (look_hit[p]),
        .look_block    (look_block[p]),
        .rd_req        (rd_req[p]),
        .rd_addr       (rd_addr[p]),
        .rd_grant      (rd_grant[p]),
        .rd_data       (ram_rdata),
        .drain_beat    (drain_beat[p]),
        .seg_open      (drain_open[p]),
        .seg_session   (drain_session[p]),
        .busy_valid    (busy_valid[p]),
        .busy_session  (busy_session[p]),
        .drain_end     (drain_end[p]),
        .drain_end_next(drain_end_next[p]),
        .fault         (drain_fault[p])
    );
  end

  always_comb begin
    drain_busy = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (busy_valid[p]) begin
        drain_busy[SessW'(busy_session[p])] = 1'b1;
      end
    end
  end

  assign ooo_end = drain_end;

  // Write-queue overflow and drain faults are asserted by the bound checker
  logic unused_fault;
  assign unused_fault = ^{wr_overflow, drain_fault};

  // Only the advance of RCV.NXT is taken from the lane events
  logic unused_evt;
  assign unused_evt = ^lane_evt;

endmodule

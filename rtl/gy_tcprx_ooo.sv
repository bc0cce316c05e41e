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
    input  gy_ooo_beat_t [PORTS-1:0] ooo_beat,
    input  gy_ooo_seg_t  [PORTS-1:0] ooo_seg,
    input  logic         [PORTS-1:0] lane_free,
    input  logic         [PORTS-1:0] lane_quiet,
    input  logic         [PORTS-1:0] lane_hdr_pulse,
    input  logic         [PORTS-1:0][GY_ROOM_APP_W:0] lane_room_app,
    input  logic         [PORTS-1:0][4:0] lane_room_ses,
    output gy_acc_beat_t [PORTS-1:0] drain_beat,
    output logic         [PORTS-1:0] drain_open,
    output gy_sess_t     [PORTS-1:0] drain_session,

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
  localparam int unsigned Runs = GY_OOO_RUNS;
  localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1;

  // ============================================================================
  // Block tags
  // ============================================================================
  // A valid block holds window tag_win of session tag_session. A pending block
  // was written by a frame of port pend_port whose merge has not happened,
  // so it is never freed before that merge.

  logic        [Blocks-1:0]            tag_valid_q;
  gy_sess_t    [Blocks-1:0]            tag_session_q;
  gy_ooo_win_t [Blocks-1:0]            tag_win_q;
  logic        [Blocks-1:0]            pend_q;
  logic        [Blocks-1:0][PortW-1:0] pend_port_q;

  function automatic logic [BlockW:0] lookup(input gy_sess_t session, input gy_ooo_win_t win,
                                             input logic [Blocks-1:0] valid,
                                             input gy_sess_t [Blocks-1:0] tsess,
                                             input gy_ooo_win_t [Blocks-1:0] twin);
    logic [BlockW:0] hit;
    hit = '0;
    for (int b = Blocks - 1; b >= 0; b--) begin
      if (valid[b] && (tsess[b] == session) && (twin[b] == win)) begin
        hit = {1'b1, BlockW'(b)};
      end
    end
    return hit;
  endfunction

  // ============================================================================
  // Write path and allocation
  // ============================================================================

  logic         [PORTS-1:0]             word_valid;
  gy_ooo_word_t [PORTS-1:0]             word;
  logic         [PORTS-1:0]             alloc_ok;
  logic         [PORTS-1:0][BlockW-1:0] alloc_block;
  logic         [PORTS-1:0]             alloc_new;
  logic         [PORTS-1:0]             alloc_fail;
  logic         [PORTS-1:0]             rmw_req;
  gy_ooo_word_t [PORTS-1:0]             rmw_word;
  logic         [PORTS-1:0][BlockW-1:0] rmw_block;
  logic         [PORTS-1:0]             rmw_grant;
  logic         [PORTS-1:0]             wr_busy;
  logic         [PORTS-1:0]             wr_overflow;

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

  // Port 0 takes the lowest free block and port 1 the highest, so both can
  // take one in a cycle unless a single block is free.
  logic [BlockW:0] free_low;
  logic [BlockW:0] free_high;

  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int b = Blocks - 1; b >= 0; b--) begin
      if (!tag_valid_q[b]) begin
        free_low = {1'b1, BlockW'(b)};
      end
    end
    for (int b = 0; b < Blocks; b++) begin
      if (!tag_valid_q[b]) begin
        free_high = {1'b1, BlockW'(b)};
      end
    end
  end

  always_comb begin
    logic [BlockW:0] hit;
    logic [BlockW:0] pick;
    for (int p = 0; p < PORTS; p++) begin
      hit            = lookup(word[p].session, word[p].wnum[GY_OOO_WNUM_W-1:WpbW], tag_valid_q,
                              tag_session_q, tag_win_q);
      pick           = (p == 0) ? free_low : free_high;
      alloc_new[p]   = word_valid[p] && !hit[BlockW];
      alloc_block[p] = hit[BlockW] ? hit[BlockW-1:0] : pick[BlockW-1:0];
      alloc_ok[p]    = hit[BlockW] || pick[BlockW];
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

  logic                                  ram_re;
  logic         [   AddrW-1:0]           ram_raddr;
  logic         [GY_OOO_LANES-1:0][7:0]  ram_rdata;
  logic                                  ram_we;
  logic         [   AddrW-1:0]           ram_waddr;
  logic         [GY_OOO_LANES-1:0][7:0]  ram_wdata;

  logic         [PORTS-1:0]              rd_req;
  logic         [PORTS-1:0][AddrW-1:0]   rd_addr;
  logic         [PORTS-1:0]              rd_grant;

  logic                                  rmw_valid_q;
  logic         [PortW-1:0]              rmw_port_q;
  gy_ooo_word_t                          rmw_word_q;
  logic         [BlockW-1:0]             rmw_block_q;
  logic         [PORTS-1:0]              rmw_last_q;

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

  // A block freed since the word was queued has lost its tag, and the write
  // is dropped
  logic rmw_tag_ok;

  assign rmw_tag_ok = tag_valid_q[rmw_block_q] && (tag_session_q[rmw_block_q] == rmw_word_q.session)
                   && (tag_win_q[rmw_block_q] == rmw_word_q.wnum[GY_OOO_WNUM_W-1:WpbW]);
  assign ram_we     = rmw_valid_q && rmw_tag_ok;
  assign ram_waddr  = AddrW'({rmw_block_q, rmw_word_q.wnum[WpbW-1:0]});

  always_comb begin
    for (int l = 0; l < GY_OOO_LANES; l++) begin
      ram_wdata[l] = rmw_word_q.mask[l] ? rmw_word_q.data[l] : ram_rdata[l];
    end
  end

  gy_ram_1r1w #(
      .WIDTH(GY_OOO_LANES * 8),
      .DEPTH(Words)
  ) u_store_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // ============================================================================
  // Held runs
  // ============================================================================

  gy_ooo_runs_t [SESSIONS-1:0]            runs_q;
  logic         [SESSIONS-1:0][PortW-1:0] sess_port_q;
  logic         [SESSIONS-1:0]            ready_q;

  // drain end runs, registered a cycle early
  gy_ooo_runs_t [   PORTS-1:0]            end_runs_q;

  // ---- Merge pipeline per port -------------------------------------------------
  // S1 takes distances from RCV.NXT, S2 compares them, S3 builds the new runs.
  // All compares are on 32-bit signed distances from RCV.NXT.

  logic     [PORTS-1:0] pend_clear;
  logic     [PORTS-1:0] free_ask;
  gy_sess_t [PORTS-1:0] free_ask_session;
  logic     [PORTS-1:0] merge_we;
  gy_sess_t [PORTS-1:0] merge_session;
  gy_ooo_runs_t [PORTS-1:0] merge_runs;

  gy_ooo_end_t [PORTS-1:0] drain_end;
  logic        [PORTS-1:0] drain_end_next;

  for (genvar p = 0; p < PORTS; p++) begin : g_merge
    typedef struct packed {
      gy_sess_t     session;
      logic         good;
      gy_seq_t      seq;
      gy_seq_t      fin;
    } s0_t;

    typedef struct packed {
      gy_sess_t                   session;
      logic                       good;
      gy_seq_t                    from;
      gy_seq_t                    fin;
      gy_seq_t                    na;
      gy_seq_t                    nb;
      gy_ooo_runs_t               runs;
      logic [Runs-1:0][GY_SEQ_W-1:0] os;
      logic [Runs-1:0][GY_SEQ_W-1:0] oe;
    } s1_t;

    typedef struct packed {
      gy_sess_t        session;
      logic            good;
      gy_seq_t         from;
      gy_seq_t         fin;
      gy_ooo_runs_t    runs;
      logic            empty;
      logic [Runs-1:0] touch;
      logic [Runs-1:0] held_in;
      logic [Runs-1:0] below;
      logic [Runs-1:0] lo_run;
      logic [Runs-1:0] hi_run;
    } s2_t;

    s0_t  s0_q;
    s1_t  s1_q;
    s2_t  s2_q;
    logic s0_valid_q;
    logic s1_valid_q;
    logic s2_valid_q;
    logic cancel1;
    logic cancel2;
    logic cancel3;

    assign cancel1 = reset_valid && (reset_session == s0_q.session);
    assign cancel2 = reset_valid && (reset_session == s1_q.session);
    assign cancel3 = reset_valid && (reset_session == s2_q.session);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s0_valid_q <= 1'b0;
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
      end else begin
        s0_valid_q <= ooo_seg[p].valid;
        s1_valid_q <= s0_valid_q;
        s2_valid_q <= s1_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      gy_seq_t r;
      gy_seq_t na;
      if (ooo_seg[p].valid) begin
        s0_q.session <= ooo_seg[p].session;
        s0_q.good    <= ooo_seg[p].good
                        && !(reset_valid && (reset_session == ooo_seg[p].session));
        s0_q.seq     <= ooo_seg[p].seq;
        s0_q.fin     <= ooo_seg[p].fin;
      end

      r  = rcv_nxt[SessW'(s0_q.session)];
      na = s0_q.seq - r;
      s1_q.session <= s0_q.session;
      s1_q.good    <= s0_q.good && !cancel1;
      s1_q.from    <= na[GY_SEQ_W-1] ? r : s0_q.seq;
      s1_q.fin     <= s0_q.fin;
      s1_q.na      <= na[GY_SEQ_W-1] ? '0 : na;
      s1_q.nb      <= s0_q.fin - r;
      s1_q.runs    <= runs_q[SessW'(s0_q.session)];
      for (int i = 0; i < Runs; i++) begin
        s1_q.os[i] <= runs_q[SessW'(s0_q.session)][i].seq - r;
        s1_q.oe[i] <= runs_q[SessW'(s0_q.session)][i].fin - r;
      end

      s2_q.session <= s1_q.session;
      s2_q.good    <= s1_q.good && !cancel2;
      s2_q.from    <= s1_q.from;
      s2_q.fin     <= s1_q.fin;
      s2_q.runs    <= s1_q.runs;
      s2_q.empty   <= ($signed(s1_q.nb) <= $signed(s1_q.na));
      for (int i = 0; i < Runs; i++) begin
        logic v;
        v = s1_q.runs[i].valid;
        s2_q.touch[i]  <= v && ($signed(s1_q.os[i]) <= $signed(s1_q.nb))
                          && ($signed(s1_q.na) <= $signed(s1_q.oe[i]));
        s2_q.held_in[i] <= v && ($signed(s1_q.os[i]) <= $signed(s1_q.na))
                          && ($signed(s1_q.nb) <= $signed(s1_q.oe[i]));
        s2_q.below[i]  <= v && ($signed(s1_q.oe[i]) < $signed(s1_q.na));
        s2_q.lo_run[i] <= $signed(s1_q.os[i]) < $signed(s1_q.na);
        s2_q.hi_run[i] <= $signed(s1_q.oe[i]) > $signed(s1_q.nb);
      end
    end

    // ---- S3 ----------------------------------------------------------------

    logic [2:0]      n_valid;
    logic [2:0]      n_touch;
    logic [2:0]      n_below;
    logic [1:0]      first_touch;
    logic [1:0]      last_touch;
    logic            dup;
    logic            over;
    logic            stored;
    gy_ooo_run_t     merged;
    gy_ooo_runs_t    next_runs;
    logic            good3;

    always_comb begin
      n_valid     = '0;
      n_touch     = '0;
      n_below     = '0;
      first_touch = '0;
      last_touch  = '0;
      for (int i = Runs - 1; i >= 0; i--) begin
        if (s2_q.touch[i]) first_touch = 2'(i);
      end
      for (int i = 0; i < Runs; i++) begin
        n_valid = n_valid + 3'(s2_q.runs[i].valid);
        n_touch = n_touch + 3'(s2_q.touch[i]);
        n_below = n_below + 3'(s2_q.below[i]);
        if (s2_q.touch[i]) last_touch = 2'(i);
      end

      merged.valid = 1'b1;
      merged.seq   = ((n_touch != '0) && s2_q.lo_run[first_touch]) ? s2_q.runs[first_touch].seq
                                                                    : s2_q.from;
      merged.fin   = ((n_touch != '0) && s2_q.hi_run[last_touch]) ? s2_q.runs[last_touch].fin
                                                                   : s2_q.fin;

      for (int k = 0; k < Runs; k++) begin
        logic [3:0] idx;
        idx = 4'(k) - 4'd1 + 4'(n_touch);
        if (3'(k) < n_below) begin
          next_runs[k] = s2_q.runs[k];
        end else if (3'(k) == n_below) begin
          next_runs[k] = merged;
        end else if (idx < 4'(Runs)) begin
          next_runs[k] = s2_q.runs[idx[1:0]];
        end else begin
          next_runs[k] = '0;
        end
      end

      dup    = s2_q.empty || (s2_q.held_in != '0);
      over   = (4'(n_valid) + 4'd1 - 4'(n_touch)) > 4'(Runs);
      good3  = s2_valid_q && s2_q.good && !cancel3;
      stored = good3 && !alloc_fail[p] && !dup && !over;
    end

    assign merge_we[p]         = stored;
    assign merge_session[p]    = s2_q.session;
    assign merge_runs[p]       = next_runs;
    assign pend_clear[p]       = s2_valid_q;
    assign free_ask[p]         = s2_valid_q;
    assign free_ask_session[p] = s2_q.session;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ooo_cnt[p] <= '0;
      end else begin
        ooo_cnt[p].valid   <= good3 && !stored;
        ooo_cnt[p].session <= s2_q.session;
        ooo_cnt[p].counter <= GY_CNT_DROP;
      end
    end

    // ---- Run writes of the port ---------------------------------------------
    // A drain end moves the first run up to the new RCV.NXT or removes it. Its
    // session and RCV.NXT are set one cycle before it is valid, so the new runs
    // are registered in that cycle and the write starts from a flop. No merge
    // of the session can fall in that cycle, and the checker asserts it.

    gy_ooo_runs_t end_runs;

    always_comb begin
      gy_ooo_runs_t cur;
      gy_seq_t      left;
      cur      = runs_q[SessW'(drain_end[p].session)];
      left     = cur[0].fin - drain_end[p].rcv_nxt;
      end_runs = cur;
      if (left[GY_SEQ_W-1] || (left == '0)) begin
        for (int k = 0; k < Runs - 1; k++) begin
          end_runs[k] = cur[k+1];
        end
        end_runs[Runs-1] = '0;
      end else begin
        end_runs[0].seq = drain_end[p].rcv_nxt;
      end
    end

    always_ff @(posedge clk) begin
      if (drain_end_next[p]) begin
        end_runs_q[p] <= end_runs;
      end
    end
  end

  // ---- Run registers -----------------------------------------------------------
  // Sessions of different ports never share a write. A session reset wins.
  // A merge and a drain end of one port each have their own write, so both
  // land when they meet in one cycle on different sessions. On one session
  // the merge would win, and the checker asserts that this never happens.

  logic [SESSIONS-1:0] run_written;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_runs
    logic                   hit;
    logic                   set_port;
    logic       [PortW-1:0] port;
    gy_ooo_runs_t           data;
    logic                   reset_hit;

    assign reset_hit = reset_valid && (reset_session == GY_SESS_W'(s));

    always_comb begin
      hit      = 1'b0;
      set_port = 1'b0;
      port     = '0;
      data     = runs_q[s];
      for (int p = 0; p < PORTS; p++) begin
        if (drain_end[p].valid && (drain_end[p].session == GY_SESS_W'(s))) begin
          hit  = 1'b1;
          data = end_runs_q[p];
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (merge_we[p] && (merge_session[p] == GY_SESS_W'(s))) begin
          hit      = 1'b1;
          set_port = 1'b1;
          port     = PortW'(p);
          data     = merge_runs[p];
        end
      end
    end

    assign run_written[s] = hit || reset_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        runs_q[s] <= '0;
      end else if (reset_hit) begin
        runs_q[s] <= '0;
      end else if (hit) begin
        runs_q[s] <= data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sess_port_q[s] <= '0;
      end else if (set_port) begin
        sess_port_q[s] <= port;
      end
    end

    // The first run starts at or below RCV.NXT
    gy_seq_t ahead;
    assign ahead = runs_q[s][0].seq - rcv_nxt[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[s] <= 1'b0;
      end else begin
        ready_q[s] <= runs_q[s][0].valid && (ahead[GY_SEQ_W-1] || (ahead == '0)) && !run_written[s];
      end
    end
  end

  assign ooo_runs = runs_q;

  // ============================================================================
  // Drains
  // ============================================================================

  logic     [PORTS-1:0]             busy_valid;
  gy_sess_t [PORTS-1:0]             busy_session;
  gy_sess_t [PORTS-1:0]             look_session;
  gy_ooo_win_t [PORTS-1:0]          look_win;
  logic     [PORTS-1:0]             look_hit;
  logic     [PORTS-1:0][BlockW-1:0] look_block;
  logic     [PORTS-1:0]             drain_fault;

  for (genvar p = 0; p < PORTS; p++) begin : g_drain
    logic [SESSIONS-1:0] port_ready;
    logic [  BlockW:0]   hit;

    always_comb begin
      for (int s = 0; s < SESSIONS; s++) begin
        port_ready[s] = ready_q[s] && (sess_port_q[s] == PortW'(p));
      end
    end

    assign hit           = lookup(look_session[p], look_win[p], tag_valid_q, tag_session_q,
                                  tag_win_q);
    assign look_hit[p]   = hit[BlockW];
    assign look_block[p] = hit[BlockW-1:0];

    gy_tcprx_ooo_drain #(
        .SESSIONS(SESSIONS),
        .BLOCKS  (Blocks)
    ) u_drain (
        .clk          (clk),
        .rst_n        (rst_n),
        .ready        (port_ready),
        .runs         (runs_q),
        .rcv_nxt      (rcv_nxt),
        .free         (lane_free[p]),
        .quiet        (lane_quiet[p]),
        .hdr_pulse    (lane_hdr_pulse[p]),
        .room_app     (lane_room_app[p]),
        .room_ses     (lane_room_ses[p]),
        .wr_busy      (wr_busy[p] || (rmw_valid_q && (rmw_port_q == PortW'(p)))),
        .reset_valid  (reset_valid),
        .reset_session(reset_session),
        .look_session (look_session[p]),
        .look_win     (look_win[p]),
        .look_hit     (look_hit[p]),
        .look_block   (look_block[p]),
        .rd_req       (rd_req[p]),
        .rd_addr      (rd_addr[p]),
        .rd_grant     (rd_grant[p]),
        .rd_data      (ram_rdata),
        .drain_beat   (drain_beat[p]),
        .seg_open     (drain_open[p]),
        .seg_session  (drain_session[p]),
        .busy_valid   (busy_valid[p]),
        .busy_session (busy_session[p]),
        .drain_end    (drain_end[p]),
        .drain_end_next(drain_end_next[p]),
        .fault        (drain_fault[p])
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

  // ============================================================================
  // Block release
  // ============================================================================
  // Sessions whose runs or pending blocks changed ask for a release. One
  // session per cycle is checked: F1 takes its run windows, F2 their spans,
  // F3 frees every block of the session that is neither pending nor inside a
  // run. A check whose runs were rewritten during F1 or F2 is dropped, and
  // the writer has asked again.

  logic [SESSIONS-1:0] free_req_q;
  logic [   SessW-1:0] f_pick;
  logic                f_any;

  always_comb begin
    f_any  = 1'b0;
    f_pick = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (free_req_q[s]) begin
        f_any  = 1'b1;
        f_pick = SessW'(s);
      end
    end
  end

  logic [SESSIONS-1:0] free_ask_now;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      free_ask_now[s] = reset_valid && (reset_session == GY_SESS_W'(s));
      for (int p = 0; p < PORTS; p++) begin
        free_ask_now[s] = free_ask_now[s]
                       || (free_ask[p] && (free_ask_session[p] == GY_SESS_W'(s)))
                       || (drain_end[p].valid && (drain_end[p].session == GY_SESS_W'(s)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_req_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (free_ask_now[s]) begin
          free_req_q[s] <= 1'b1;
        end else if (f_any && (f_pick == SessW'(s))) begin
          free_req_q[s] <= 1'b0;
        end
      end
    end
  end

  logic                                f1_valid_q;
  logic        [SessW-1:0]             f1_session_q;
  logic        [Runs-1:0]              f1_run_q;
  gy_ooo_win_t [Runs-1:0]              f1_first_q;
  gy_ooo_win_t [Runs-1:0]              f1_last_q;
  logic                                f2_valid_q;
  logic        [SessW-1:0]             f2_session_q;
  logic        [Runs-1:0]              f2_run_q;
  gy_ooo_win_t [Runs-1:0]              f2_first_q;
  gy_ooo_win_t [Runs-1:0]              f2_span_q;
  logic                                f3_valid_q;
  logic        [SessW-1:0]             f3_session_q;
  logic        [Runs-1:0]              f3_run_q;
  gy_ooo_win_t [Runs-1:0]              f3_first_q;
  gy_ooo_win_t [Runs-1:0]              f3_span_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f_any && !run_written[f_pick];
      f2_valid_q <= f1_valid_q && !run_written[f1_session_q];
      f3_valid_q <= f2_valid_q && !run_written[f2_session_q];
    end
  end

  always_ff @(posedge clk) begin
    f1_session_q <= f_pick;
    for (int i = 0; i < Runs; i++) begin
      f1_run_q[i]   <= runs_q[f_pick][i].valid;
      f1_first_q[i] <= runs_q[f_pick][i].seq[GY_SEQ_W-1:GY_SEQ_W-GY_OOO_WIN_W];
      f1_last_q[i]  <= GY_OOO_WIN_W'((runs_q[f_pick][i].fin - GY_SEQ_W'(1)) >> 8);
    end
    f2_session_q <= f1_session_q;
    f2_run_q     <= f1_run_q;
    f2_first_q   <= f1_first_q;
    for (int i = 0; i < Runs; i++) begin
      f2_span_q[i] <= f1_last_q[i] - f1_first_q[i];
    end
    f3_session_q <= f2_session_q;
    f3_run_q     <= f2_run_q;
    f3_first_q   <= f2_first_q;
    f3_span_q    <= f2_span_q;
  end

  logic [Blocks-1:0] release_now;

  always_comb begin
    for (int b = 0; b < Blocks; b++) begin
      logic covered;
      covered = 1'b0;
      for (int i = 0; i < Runs; i++) begin
        covered = covered
               || (f3_run_q[i] && ((tag_win_q[b] - f3_first_q[i]) <= f3_span_q[i]));
      end
      release_now[b] = f3_valid_q && tag_valid_q[b] && !pend_q[b]
                    && (tag_session_q[b] == GY_SESS_W'(f3_session_q)) && !covered;
    end
  end

  // ---- Tag registers -------------------------------------------------------------
  // A word that finds a block marks it pending for its port, which also keeps
  // it from a release in the same cycle.

  for (genvar b = 0; b < Blocks; b++) begin : g_tag
    logic             take;
    logic             touch;
    logic [PortW-1:0] port;
    gy_sess_t         session;
    gy_ooo_win_t      win;
    logic             clear;

    always_comb begin
      take    = 1'b0;
      touch   = 1'b0;
      port    = '0;
      session = '0;
      win     = '0;
      clear   = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (word_valid[p] && alloc_ok[p] && (alloc_block[p] == BlockW'(b))) begin
          touch   = 1'b1;
          take    = alloc_new[p];
          port    = PortW'(p);
          session = word[p].session;
          win     = word[p].wnum[GY_OOO_WNUM_W-1:WpbW];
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

    always_ff @(posedge clk) begin
      if (take) begin
        tag_session_q[b] <= session;
        tag_win_q[b]     <= win;
      end
    end
  end

  // Write-queue overflow and drain faults are asserted by the bound checker
  logic unused_fault;
  assign unused_fault = ^{wr_overflow, drain_fault};

endmodule

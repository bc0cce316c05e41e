// =============================================================================
// gy_tcprx_ooo_chk.sv : Bound assertions for the out-of-order store
// =============================================================================

module gy_tcprx_ooo_chk
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS     = GY_MAX_PORTS,
    parameter int unsigned SESSIONS  = GY_MAX_SESSIONS,
    parameter int unsigned OOO_BYTES = GY_LARGE_OOO_BYTES,
    localparam int unsigned Blocks   = OOO_BYTES / GY_OOO_BLOCK_BYTES,
    localparam int unsigned BlockW   = $clog2(Blocks)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input gy_seq_t          [SESSIONS-1:0]        rcv_nxt,
    input gy_acc_beat_t     [   PORTS-1:0]        drain_beat,
    input gy_ooo_end_t      [   PORTS-1:0]        ooo_end,
    // internal
    input gy_ooo_runs_t     [SESSIONS-1:0]        runs_q,
    input logic             [SESSIONS-1:0]        run_written,
    input logic             [   PORTS-1:0]        drain_end_next,
    input logic             [  Blocks-1:0]        tag_valid_q,
    input gy_sess_t         [  Blocks-1:0]        tag_session_q,
    input gy_ooo_win_t      [  Blocks-1:0]        tag_win_q,
    input logic             [  Blocks-1:0]        release_now,
    input logic             [   PORTS-1:0]        word_valid,
    input logic             [   PORTS-1:0]        alloc_ok,
    input logic             [   PORTS-1:0]        alloc_new,
    input logic             [   PORTS-1:0][BlockW-1:0] alloc_block,
    input logic             [   PORTS-1:0]        wr_overflow,
    input logic             [   PORTS-1:0]        drain_fault,
    input logic             [   PORTS-1:0]        merge_we,
    input gy_sess_t         [   PORTS-1:0]        merge_session,
    input logic             [   PORTS-1:0]        rd_grant,
    input logic             [   PORTS-1:0]        rmw_grant,
    input logic             [SESSIONS-1:0]        ready_q,
    input logic             [   PORTS-1:0][SESSIONS-1:0] port_ready,
    input logic             [   PORTS-1:0][SESSIONS-1:0] drain_pick,
    input gy_sess_t         [   PORTS-1:0]        last_q
);

  localparam int unsigned Runs = GY_OOO_RUNS;
  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  logic unused_chk;
  assign unused_chk = ^{drain_beat, ooo_end, release_now, alloc_block};

  // ---- Blocks ----------------------------------------------------------------
  // Allocations and releases are counted against the valid tags, so no block
  // is lost or counted twice.

  int unsigned taken_q;
  int unsigned taken_now;

  always_comb begin
    taken_now = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (word_valid[p] && alloc_ok[p] && alloc_new[p]) taken_now++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 0;
    end else begin
      taken_q <= taken_q + taken_now;
    end
  end

  int unsigned valid_count;
  assign valid_count = $countones(tag_valid_q);

  logic [Blocks-1:0] fell_q;
  logic [Blocks-1:0] prev_q;
  int unsigned       fell_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q       <= '0;
      fell_total_q <= 0;
    end else begin
      prev_q       <= tag_valid_q;
      fell_total_q <= fell_total_q + $countones(prev_q & ~tag_valid_q);
    end
  end

  assign fell_q = prev_q & ~tag_valid_q;

  a_blocks_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_count == (taken_q - fell_total_q - $countones(fell_q)));

  // Two ports never take the same block
  if (PORTS > 1) begin : g_two
    a_take_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      (word_valid[0] && alloc_new[0] && alloc_ok[0] && word_valid[1] && alloc_new[1] && alloc_ok[1])
        |-> (alloc_block[0] != alloc_block[1]));
  end

  // No window has two blocks
  logic dup_tag;

  always_comb begin
    dup_tag = 1'b0;
    for (int a = 0; a < Blocks; a++) begin
      for (int b = a + 1; b < Blocks; b++) begin
        if (tag_valid_q[a] && tag_valid_q[b] && (tag_session_q[a] == tag_session_q[b])
            && (tag_win_q[a] == tag_win_q[b])) begin
          dup_tag = 1'b1;
        end
      end
    end
  end

  a_one_block_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_tag);

  // Every window holding a held byte has a valid block, so no block is both
  // free and held
  // The first and last window of every run have a valid block
  function automatic bit window_free(input gy_ooo_runs_t [SESSIONS-1:0] runs,
                                     input logic [Blocks-1:0] valid,
                                     input gy_sess_t [Blocks-1:0] tsess,
                                     input gy_ooo_win_t [Blocks-1:0] twin);
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < Runs; i++) begin
        if (runs[s][i].valid) begin
          gy_ooo_win_t first;
          gy_ooo_win_t last;
          bit          first_found;
          bit          last_found;
          first       = runs[s][i].seq[GY_SEQ_W-1:GY_SEQ_W-GY_OOO_WIN_W];
          last        = GY_OOO_WIN_W'((runs[s][i].fin - GY_SEQ_W'(1)) >> 8);
          first_found = 0;
          last_found  = 0;
          for (int b = 0; b < Blocks; b++) begin
            if (valid[b] && (tsess[b] == GY_SESS_W'(s))) begin
              if (twin[b] == first) first_found = 1;
              if (twin[b] == last) last_found = 1;
            end
          end
          if (!first_found || !last_found) return 1;
        end
      end
    end
    return 0;
  endfunction

  logic held_free;
  assign held_free = window_free(runs_q, tag_valid_q, tag_session_q, tag_win_q);

  a_held_has_block :
  assert property (@(posedge clk) disable iff (!rst_n) !held_free);

  // ---- Runs ------------------------------------------------------------------
  // Valid runs come first, are not empty, and are sorted and disjoint with a
  // gap between neighbours, all measured from RCV.NXT.

  function automatic bit runs_wrong(input gy_ooo_runs_t [SESSIONS-1:0] runs);
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < Runs; i++) begin
        gy_seq_t len;
        gy_seq_t gap;
        len = runs[s][i].fin - runs[s][i].seq;
        gap = (i > 0) ? runs[s][i].seq - runs[s][i-1].fin : '1;
        if (runs[s][i].valid && ((len == '0) || len[GY_SEQ_W-1])) return 1;
        if ((i > 0) && runs[s][i].valid && !runs[s][i-1].valid) return 1;
        if ((i > 0) && runs[s][i].valid && ((gap == '0) || gap[GY_SEQ_W-1])) return 1;
      end
    end
    return 0;
  endfunction

  logic runs_bad;
  assign runs_bad = runs_wrong(runs_q);

  a_runs_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) !runs_bad);

  logic unused_rcv;
  assign unused_rcv = ^rcv_nxt;

  // The runs of a drain end are taken one cycle early, so the session must
  // not be written in that cycle unless a reset cancels the end
  for (genvar p = 0; p < PORTS; p++) begin : g_end
    a_end_runs_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      (drain_end_next[p] && run_written[SessW'(ooo_end[p].session)]) |=> !ooo_end[p].valid);
  end

  // ---- Writes and drains -----------------------------------------------------

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_overflow == '0);

  a_drain_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) drain_fault == '0);

  // A merge and a drain end of one session never meet, because the end
  // would be lost under the merge
  function automatic bit merge_meets_end(input logic [PORTS-1:0] we,
                                         input gy_sess_t [PORTS-1:0] session,
                                         input gy_ooo_end_t [PORTS-1:0] ends);
    for (int p = 0; p < PORTS; p++) begin
      for (int q = 0; q < PORTS; q++) begin
        if (we[p] && ends[q].valid && (session[p] == ends[q].session)) return 1;
      end
    end
    return 0;
  endfunction

  logic merge_end_same;
  assign merge_end_same = merge_meets_end(merge_we, merge_session, ooo_end);

  a_merge_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_end_same);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones({rd_grant, rmw_grant}) <= 1);

  // ---- Drain readiness -------------------------------------------------------
  // The ready flags are kept by checks after each change of the runs or of
  // RCV.NXT. They must equal the compare of every first run with RCV.NXT one
  // cycle earlier, cleared in the cycle after a write of the runs.

  logic [SESSIONS-1:0] ready_want_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_want_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        gy_seq_t ahead;
        ahead = runs_q[s][0].seq - rcv_nxt[s];
        ready_want_q[s] <= runs_q[s][0].valid && (ahead[GY_SEQ_W-1] || (ahead == '0))
                        && !run_written[s];
      end
    end
  end

  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q == ready_want_q);

  // ---- Drain order -----------------------------------------------------------
  // The engine of a port is offered exactly one ready session of the port
  // whenever it has one, and no ready session lies between the session of
  // the last run end and the one offered.

  function automatic bit skipped(input logic [SESSIONS-1:0] ready, input logic [SESSIONS-1:0] pick,
                                 input gy_sess_t last);
    int unsigned chosen;
    chosen = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (pick[s]) chosen = s;
    end
    for (int k = 1; k < SESSIONS; k++) begin
      int unsigned s;
      s = (int'(last) + k) % SESSIONS;
      if (s == chosen) return 0;
      if (ready[s]) return 1;
    end
    return 0;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_order
    a_pick_one :
    assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(drain_pick[p]) && ((port_ready[p] != '0) == (drain_pick[p] != '0))
      && ((drain_pick[p] & ~port_ready[p]) == '0));

    a_pick_rotation :
    assert property (@(posedge clk) disable iff (!rst_n)
      (drain_pick[p] != '0) |-> !skipped(port_ready[p], drain_pick[p], last_q[p]));
  end

endmodule

`ifndef SYNTHESIS
bind gy_tcprx_ooo gy_tcprx_ooo_chk #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS),
    .OOO_BYTES(OOO_BYTES)
) u_ooo_chk (
    .*
);
`endif

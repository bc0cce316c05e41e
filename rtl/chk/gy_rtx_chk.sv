// =============================================================================
// gy_rtx_chk.sv : bound assertions for gy_rtx
// =============================================================================

module gy_rtx_chk
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS       = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS    = GY_LARGE_SESSIONS,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned SESS_IDX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH) + 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input gy_rtx_append_t [   PORTS-1:0]              txspec_rtx_append,
    input gy_tx_commit_t  [   PORTS-1:0]              txspec_commit,
    input gy_sess_hot_t   [SESSIONS-1:0]              session_hot,
    input gy_rtx_cmd_t                                session_rtx_cmd,
    input logic                                       rtx_session_cmd_ready,
    input gy_rtx_free_t                               session_rtx_free,
    input gy_rtx_stage_t  [   PORTS-1:0]              rtx_txsched_stage,
    input logic           [   PORTS-1:0]              txsched_rtx_grant,
    input logic           [   PORTS-1:0]              txsched_rtx_discard,
    input logic                                       rtx_init_done,
    input logic           [   PORTS-1:0][COUNT_W-1:0] merge_queue_count,
    input logic           [   PORTS-1:0][        1:0] merge_queue_push,
    input logic           [   PORTS-1:0]              stage_held,
    input logic           [   PORTS-1:0]              merge_arb_refill,
    input logic           [   PORTS-1:0]              arb_merge_grant,
    input logic           [SESSIONS-1:0]              tagged_q,
    input logic           [   PORTS-1:0][        4:0] txspec_rtx_rd_addr,
    input logic           [   PORTS-1:0][       63:0] rtx_txspec_rd_data
);

  // The concurrent forms run in simulation. Each property that the proof
  // takes is also written below as one clocked expression (f_ labels),
  // because the formal front end reads no implication or sequence.

  // ---- Start-up --------------------------------------------------------------
`ifndef FORMAL
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) rtx_init_done |=> rtx_init_done);

  // ---- Commands --------------------------------------------------------------
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (session_rtx_cmd.valid && !rtx_session_cmd_ready) |=>
      (session_rtx_cmd.valid && $stable(
      session_rtx_cmd
  )));

  a_cmd_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_rtx_cmd.valid |->
      ((session_rtx_cmd.stop - session_rtx_cmd.start) <= gy_seq_t'(GY_RING_LIMIT)));
`endif

  // ---- Ring shadow -----------------------------------------------------------
  // Simulation keeps the last appended byte of every ring offset with its
  // sequence number. The proof keeps one byte, of a session and sequence
  // number that the solver picks, so the same checks cover every byte.
`ifdef FORMAL
  localparam int unsigned ShadowEntries = 1;

  // Registers without reset that hold their value: the solver picks the
  // initial value and it stays constant.
  gy_sess_t watch_session;
  gy_seq_t  watch_seq;

  always_ff @(posedge clk) begin
    watch_session <= watch_session;
    watch_seq     <= watch_seq;
  end
`else
  localparam int unsigned ShadowEntries = SESSIONS * GY_RING_BYTES;
`endif

  localparam int unsigned RingOffW = $clog2(GY_RING_BYTES);
  localparam int unsigned ShadowW = (ShadowEntries > 1) ? $clog2(ShadowEntries) : 1;

  typedef struct packed {
    logic       valid;
    gy_seq_t    seq;
    logic [7:0] data;
  } shadow_t;

  // Each function uses only part of its arguments in one of the two forms
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic watched(input gy_sess_t session, input gy_seq_t seq);
`ifdef FORMAL
    return (session == watch_session) && (seq == watch_seq);
`else
    return 32'(session) < SESSIONS;
`endif
  endfunction

  function automatic logic [ShadowW-1:0] shadow_index(input gy_sess_t session, input gy_seq_t seq);
    if (ShadowEntries == 1) begin
      return '0;
    end else begin
      return ShadowW'({session[SESS_IDX_W-1:0], seq[RingOffW-1:0]});
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  shadow_t                     shadow_q [ShadowEntries];
  logic     [PORTS-1:0]        lane_append_valid;
  gy_sess_t [PORTS-1:0]        lane_append_session;
  gy_seq_t  [PORTS-1:0]        lane_append_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ShadowEntries; i++) begin
        shadow_q[i] <= '0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int l = 0; l < 8; l++) begin
          if (lane_append_valid[p] && (l < int'(txspec_rtx_append[p].bytes))
              && watched(lane_append_session[p], lane_append_start[p] + gy_seq_t'(l))) begin
            shadow_q[shadow_index(lane_append_session[p], lane_append_start[p] + gy_seq_t'(l))]
              <= '{valid: 1'b1,
                   seq: lane_append_start[p] + gy_seq_t'(l),
                   data: txspec_rtx_append[p].data[8*l+:8]};
          end
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_rtx_append_t beat;
    gy_seq_t        beat_start;
    gy_seq_t        beat_end;
    gy_seq_t        run_end_q;
    logic           in_append_q;
    gy_sess_t       run_session_q;
    gy_sess_t       beat_session;
    gy_sess_hot_t   beat_hot;
    gy_rtx_stage_t  stage;

    assign beat         = txspec_rtx_append[p];
    assign stage        = rtx_txsched_stage[p];
    assign beat_session = beat.first ? beat.session : run_session_q;
    assign beat_hot     = session_hot[beat_session[SESS_IDX_W-1:0]];
    assign beat_start   = beat.first ? beat.seq : run_end_q;
    assign beat_end     = beat_start + gy_seq_t'(beat.bytes);

    assign lane_append_valid[p]   = beat.valid;
    assign lane_append_session[p] = beat_session;
    assign lane_append_start[p]   = beat_start;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_append_q   <= 1'b0;
        run_end_q     <= '0;
        run_session_q <= '0;
      end else if (beat.valid) begin
        in_append_q   <= !beat.last;
        run_end_q     <= beat_end;
        run_session_q <= beat_session;
      end
    end

    // ---- Append beats --------------------------------------------------------
    f_append_bytes :
    assert property (@(posedge clk)
      !rst_n || !beat.valid || ((beat.bytes >= 4'd1) && (beat.bytes <= 4'd8)));

    f_append_full_beat :
    assert property (@(posedge clk)
      !rst_n || !beat.valid || beat.last || (beat.bytes == 4'd8));

    f_append_first :
    assert property (@(posedge clk) !rst_n || !beat.valid || (beat.first == !in_append_q));

    f_append_no_gap :
    assert property (@(posedge clk) !rst_n || !in_append_q || beat.valid);

    // Append bytes are never dropped: the write queue always has room
    f_no_lost_append :
    assert property (@(posedge clk)
      !rst_n || ((32'(merge_queue_count[p]) + 32'(merge_queue_push[p])) <= QUEUE_DEPTH));

    // The merged word is written in the cycle its ring word returns
    f_refill_granted :
    assert property (@(posedge clk) !rst_n || !merge_arb_refill[p] || arb_merge_grant[p]);

`ifndef FORMAL
    a_append_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat.valid |-> ((beat.bytes >= 4'd1) && (beat.bytes <= 4'd8)));

    a_append_full_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat.valid && !beat.last) |-> (beat.bytes == 4'd8));

    a_append_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat.valid |-> (beat.first == !in_append_q));

    a_append_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n) in_append_q |-> beat.valid);

    a_append_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat.valid && (PORTS > 1)) |-> (int'(beat_hot.port) == p));

    // The send limit keeps the appended end within GY_RING_LIMIT of SND.UNA
    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n) beat.valid |-> ($signed(
        beat_end - beat_hot.snd_una
    ) <= $signed(
        GY_RING_LIMIT
    )));

    a_no_lost_append :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(merge_queue_count[p]) + 32'(merge_queue_push[p])) <= QUEUE_DEPTH);

    a_refill_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_arb_refill[p] |-> arb_merge_grant[p]);

    // ---- Staging handshake ---------------------------------------------------
    a_stage_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (stage.valid && !txsched_rtx_grant[p] && !txsched_rtx_discard[p]) |=>
        (rtx_txsched_stage[p].valid && $stable(
        rtx_txsched_stage[p]
    )));

    a_grant_needs_stage :
    assert property (@(posedge clk) disable iff (!rst_n) txsched_rtx_grant[p] |-> stage.valid);

    a_discard_needs_stage :
    assert property (@(posedge clk) disable iff (!rst_n) txsched_rtx_discard[p] |-> stage.valid);

    a_grant_or_discard :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(txsched_rtx_grant[p] && txsched_rtx_discard[p]));
`endif

    // ---- Staged segment against its load ------------------------------------
    // The stage samples SND.UNA, SND.NXT, the send limit and the tag of its
    // session at load, after its last staged cycle or after its session
    // changed. While none of them has changed since, a newly staged segment
    // lies in [SND.UNA, min(SND.NXT, send limit)] and fits the tag. A tag
    // switched on later leaves a longer untagged segment staged until the
    // scheduler discards it.
    gy_sess_hot_t stage_hot;
    logic         stage_tag;
    gy_len_t      stage_max;
    gy_seq_t      stage_end;
    gy_sess_t     plan_session_q;
    gy_seq_t      plan_una_q;
    gy_seq_t      plan_nxt_q;
    gy_seq_t      plan_limit_q;
    logic         plan_tag_q;
    logic         plan_quiet_q;
    logic         stage_valid_q;
    logic         plan_same;
    logic         stage_fresh;
    logic         stage_in_plan;

    assign stage_hot = session_hot[stage.session[SESS_IDX_W-1:0]];
    assign stage_tag = tagged_q[stage.session[SESS_IDX_W-1:0]];
    assign stage_max = stage_tag ? gy_len_t'(GY_RTX_PAY_TAGGED) : gy_len_t'(GY_RTX_PAY_UNTAGGED);
    assign stage_end = stage.seq + gy_seq_t'(stage.len);
    assign plan_same = (stage.session == plan_session_q) && (stage_hot.snd_una == plan_una_q)
                    && (stage_hot.snd_nxt == plan_nxt_q) && (stage_hot.send_limit == plan_limit_q)
                    && (stage_tag == plan_tag_q);
    assign stage_fresh = stage.valid && !stage_valid_q && plan_quiet_q && plan_same;
    assign stage_in_plan = ($signed(stage.seq - stage_hot.snd_una) >= 0)
                        && ($signed(stage_hot.snd_nxt - stage_end) >= 0)
                        && ($signed(stage_hot.send_limit - stage_end) >= 0)
                        && (stage.len <= stage_max);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plan_session_q <= '0;
        plan_una_q     <= '0;
        plan_nxt_q     <= '0;
        plan_limit_q   <= '0;
        plan_tag_q     <= 1'b0;
        plan_quiet_q   <= 1'b0;
        stage_valid_q  <= 1'b0;
      end else begin
        plan_session_q <= stage.session;
        plan_una_q     <= stage_hot.snd_una;
        plan_nxt_q     <= stage_hot.snd_nxt;
        plan_limit_q   <= stage_hot.send_limit;
        plan_tag_q     <= stage_tag;
        plan_quiet_q   <= stage.valid || (stage.session != plan_session_q)
                        || (plan_quiet_q && plan_same);
        stage_valid_q  <= stage.valid;
      end
    end

    f_stage_len :
    assert property (@(posedge clk)
      !rst_n || !stage.valid
      || ((stage.len != '0) && (stage.len <= gy_len_t'(GY_RTX_PAY_UNTAGGED))));

    f_stage_in_plan :
    assert property (@(posedge clk) !rst_n || !stage_fresh || stage_in_plan);

`ifndef FORMAL
    a_stage_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage.valid |-> ((stage.len != '0) && (stage.len <= gy_len_t'(GY_RTX_PAY_UNTAGGED))));

    a_stage_in_plan :
    assert property (@(posedge clk) disable iff (!rst_n) stage_fresh |-> stage_in_plan);
`endif

    // ---- Committed frames owed to the ring -----------------------------------
    // Every committed new-data frame of the port queues its session, sequence
    // and length, and every append run must match the oldest entry. An
    // aborted frame queues nothing, so any byte of it that reached the store
    // fails here.
    localparam int unsigned OwedDepth = 8;

    typedef struct packed {
      gy_sess_t session;
      gy_seq_t  seq;
      gy_len_t  len;
    } owed_t;

    owed_t                                 owed_q       [OwedDepth];
    logic          [$clog2(OwedDepth)-1:0] owed_head_q;
    logic          [$clog2(OwedDepth)-1:0] owed_tail_q;
    logic          [  $clog2(OwedDepth):0] owed_count_q;
    logic          [                 11:0] run_bytes_q;
    logic                                  owed_push;
    logic                                  owed_pop;
    owed_t                                 owed_head;
    gy_tx_commit_t                         commit;

    assign commit = txspec_commit[p];
    assign owed_push = commit.valid && commit.commit && (commit.len != '0)
                    && ((commit.kind == GY_TXK_ORDER) || (commit.kind == GY_TXK_LOGIN)
                        || (commit.kind == GY_TXK_LOGOUT) || (commit.kind == GY_TXK_HEARTBEAT));
    assign owed_pop = beat.valid && beat.last;
    assign owed_head = owed_q[owed_head_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_head_q  <= '0;
        owed_tail_q  <= '0;
        owed_count_q <= '0;
        run_bytes_q  <= '0;
      end else begin
        if (owed_push) begin
          owed_q[owed_tail_q] <= '{session: commit.session, seq: commit.seq, len: commit.len};
          owed_tail_q         <= owed_tail_q + 1'b1;
        end
        if (owed_pop) begin
          owed_head_q <= owed_head_q + 1'b1;
        end
        owed_count_q <= owed_count_q + ($clog2(
            OwedDepth
        ) + 1)'(owed_push) - ($clog2(
            OwedDepth
        ) + 1)'(owed_pop);
        if (beat.valid) begin
          run_bytes_q <= beat.last ? '0 : ((beat.first ? 12'd0 : run_bytes_q) + 12'(beat.bytes));
        end
      end
    end

    // Appends only on go: every append run is the payload of the oldest
    // committed new-data frame, at its sequence number and with its length.
    f_owed_room :
    assert property (@(posedge clk) !rst_n || !owed_push || (32'(owed_count_q) < OwedDepth));

    f_append_committed :
    assert property (@(posedge clk)
      !rst_n || !(beat.valid && beat.first)
      || ((owed_count_q != '0) && (owed_head.session == beat.session)
          && (owed_head.seq == beat.seq)));

    f_append_length :
    assert property (@(posedge clk)
      !rst_n || !(beat.valid && beat.last)
      || ((owed_count_q != '0)
          && (((beat.first ? 12'd0 : run_bytes_q) + 12'(beat.bytes)) == 12'(owed_head.len))));

    f_rtx_commit_held :
    assert property (@(posedge clk)
      !rst_n || !(txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_RTX))
      || stage_held[p]);

    f_held_stage_low :
    assert property (@(posedge clk) !rst_n || !stage_held[p] || !stage.valid);

`ifndef FORMAL
    a_owed_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      owed_push |-> (32'(owed_count_q) < OwedDepth));

    a_append_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat.valid && beat.first) |-> ((owed_count_q != '0) && (owed_head.session == beat.session)
                                      && (owed_head.seq == beat.seq)));

    a_append_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat.valid && beat.last) |-> ((owed_count_q != '0) && (((beat.first ? 12'd0 : run_bytes_q)
                                     + 12'(beat.bytes)) == 12'(owed_head.len))));

    a_rtx_commit_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_RTX)) |-> stage_held[p]);

    a_held_stage_low :
    assert property (@(posedge clk) disable iff (!rst_n) stage_held[p] |-> !stage.valid);
`endif

    // ---- Ring contents read back ---------------------------------------------
    // While a granted segment is held, every byte that the assembler reads
    // at or above SND.UNA must be the byte last appended at its sequence
    // number. This covers the ring word of a sequence number, the wrap at
    // 4,096 bytes, the read-back merge of a partial word, the wait of the
    // sequencer for pending appends, and any write over a byte that no
    // cumulative ACK has freed.
    gy_sess_t            held_session_q;
    gy_seq_t             held_seq_q;
    gy_len_t             held_len_q;
    logic                read_check_q;
    gy_sess_t            read_session_q;
    gy_seq_t             read_seq_q;
    logic signed [12:0]  read_room_q;
    logic        [  7:0] read_ok;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_session_q <= '0;
        held_seq_q     <= '0;
        held_len_q     <= '0;
        read_check_q   <= 1'b0;
        read_session_q <= '0;
        read_seq_q     <= '0;
        read_room_q    <= '0;
      end else begin
        if (stage.valid && txsched_rtx_grant[p]) begin
          held_session_q <= stage.session;
          held_seq_q     <= stage.seq;
          held_len_q     <= stage.len;
        end
        read_check_q   <= stage_held[p];
        read_session_q <= held_session_q;
        read_seq_q     <= held_seq_q + gy_seq_t'({txspec_rtx_rd_addr[p], 3'b000});
        read_room_q    <= $signed({2'b00, held_len_q}) - $signed({5'b00000, txspec_rtx_rd_addr[p], 3'b000});
      end
    end

    always_comb begin
      for (int l = 0; l < 8; l++) begin
        gy_seq_t lane_seq;
        shadow_t entry;
        logic    live;

        lane_seq   = read_seq_q + gy_seq_t'(l);
        entry      = shadow_q[shadow_index(read_session_q, lane_seq)];
        live       = $signed(lane_seq - session_hot[read_session_q[SESS_IDX_W-1:0]].snd_una) >= 0;
        read_ok[l] = !(read_check_q && (read_room_q > 13'(l)) && live
                       && watched(read_session_q, lane_seq))
                   || (entry.valid && (entry.seq == lane_seq)
                       && (entry.data == rtx_txspec_rd_data[p][8*l+:8]));
      end
    end

    f_ring_read :
    assert property (@(posedge clk) !rst_n || (&read_ok));

    logic unused_port;
    assign unused_port = ^{beat.data, beat_hot, stage, commit, stage_hot};
  end : g_port

  logic unused_chk;
  assign unused_chk = ^{session_rtx_free, txspec_commit};

endmodule

`ifndef SYNTHESIS
bind gy_rtx gy_rtx_chk #(
    .PORTS      (PORTS),
    .SESSIONS   (SESSIONS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_rtx_chk (.*);
`endif

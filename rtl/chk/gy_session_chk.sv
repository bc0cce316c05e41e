// =============================================================================
// gy_session_chk.sv : bound assertions for gy_session
// =============================================================================

module gy_session_chk
  import gy_pkg::*;
  import gy_session_pkg::*;
#(
    parameter  int unsigned PORTS    = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS = GY_LARGE_SESSIONS,
    localparam int unsigned INDEX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input gy_sess_cfg_wr_t                                        csr_session_cfg,
    input gy_sess_cmd_t                                           csr_session_cmd,
    input logic                                                   session_csr_cfg_done,
    input logic                                                   session_csr_event_valid,
    input gy_sess_t                                               session_csr_event_session,
    input gy_sess_hot_t     [SESSIONS-1:0]                        session_hot,
    input logic                                                   in_pipe_valid,
    input gy_ss_ev_t                                              in_pipe_ev,
    input logic             [SESSIONS-1:0]                        session_csr_wait,
    input logic                                                   write_s7,
    input gy_ss_stage_t                                           pipe_s7,
    input gy_rx_seg_t       [   PORTS-1:0]                        tcprx_session_seg,
    input gy_frame_commit_t [   PORTS-1:0]                        frame_session_commit,
    input logic             [   PORTS-1:0]                        frame_session_rec_valid,
    input gy_vrec_t         [   PORTS-1:0]                        frame_session_rec,
    input logic             [   PORTS-1:0]                        session_frame_rec_ready,
    input gy_tx_commit_t    [   PORTS-1:0]                        txspec_commit,
    input logic             [SESSIONS-1:0]                        session_txsched_req_valid,
    input gy_txk_e          [SESSIONS-1:0]                        session_txsched_req_kind,
    input logic                                                   session_tcprx_reset_valid,
    input gy_sess_t                                               session_tcprx_reset_session,
    input gy_rtx_cmd_t                                            session_rtx_cmd,
    input logic                                                   rtx_session_cmd_ready,
    input gy_rtx_free_t                                           session_rtx_free,
    input gy_ot_sweep_t                                           session_ordtab_sweep,
    input logic                                                   ordtab_session_sweep_done_valid,
    input gy_sess_t                                               ordtab_session_sweep_done_session,
    input logic                                                   session_init_done,
    input logic             [   PORTS-1:0]                        seg_overflow,
    input logic             [   PORTS-1:0]                        txc_overflow,
    input logic             [   PORTS-1:0]                        frc_overflow,
    input logic             [   PORTS-1:0][GY_SS_SEG_COUNT_W-1:0] seg_count,
    input logic             [   PORTS-1:0][GY_SS_TXC_COUNT_W-1:0] txc_count,
    input logic             [   PORTS-1:0][GY_SS_FRC_COUNT_W-1:0] frc_count
);

  localparam gy_seq_t RingLimit = gy_seq_t'(GY_RING_LIMIT);

  function automatic logic in_range(input gy_sess_t session);
    return 32'(session) < SESSIONS;
  endfunction

  // ---- Start-up --------------------------------------------------------------
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) session_init_done |=> session_init_done);

  // ---- Inputs ----------------------------------------------------------------
  a_cmd_session :
  assert property (@(posedge clk) disable iff (!rst_n) csr_session_cmd.valid |-> in_range(
      csr_session_cmd.session
  ));

  a_cfg_session :
  assert property (@(posedge clk) disable iff (!rst_n) csr_session_cfg.valid |-> in_range(
      csr_session_cfg.session
  ));

  a_sweep_done_session :
  assert property (@(posedge clk) disable iff (!rst_n) ordtab_session_sweep_done_valid |-> in_range(
      ordtab_session_sweep_done_session
  ));

  // gy_csr holds the next commit off until the previous one is done
  logic cfg_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q <= 1'b0;
    end else if (csr_session_cfg.valid) begin
      cfg_pending_q <= 1'b1;
    end else if (session_csr_cfg_done) begin
      cfg_pending_q <= 1'b0;
    end
  end

  a_cfg_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) csr_session_cfg.valid |-> !cfg_pending_q);

  a_cfg_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) session_csr_cfg_done |-> cfg_pending_q);

  // Unit tests that drive one kind of event in consecutive cycles, above the
  // specified rate, pass +session_overdrive to turn the fill checks off. The
  // overflow checks stay on.
  bit fill_check;
  bit spacing_check;

  initial fill_check = !$test$plusargs("session_overdrive");

  // Unit tests that post events closer than the specified spacing, at a
  // rate the queues still take, pass +session_fast_events
  initial spacing_check = fill_check && !$test$plusargs("session_fast_events");

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_seg_session :
    assert property (@(posedge clk) disable iff (!rst_n) tcprx_session_seg[p].valid |-> in_range(
        tcprx_session_seg[p].session
    ));

    a_commit_session :
    assert property (@(posedge clk) disable iff (!rst_n) txspec_commit[p].valid |-> in_range(
        txspec_commit[p].session
    ));

    a_frame_session :
    assert property (@(posedge clk) disable iff (!rst_n) frame_session_commit[p].valid |-> in_range(
        frame_session_commit[p].session
    ));

    a_rec_session :
    assert property (@(posedge clk) disable iff (!rst_n) frame_session_rec_valid[p] |-> in_range(
        frame_session_rec[p].session
    ));

    // Every source is idle until the context is cleared
    a_quiet_in_init :
    assert property (@(posedge clk) disable iff (!rst_n)
      !session_init_done |-> !(tcprx_session_seg[p].valid || txspec_commit[p].valid
                              || frame_session_commit[p].valid || frame_session_rec_valid[p]));

    // The queue depths cover the worst-case rates
    a_seg_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !seg_overflow[p]);

    a_commit_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !txc_overflow[p]);

    a_frame_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !frc_overflow[p]);

    // Round robin serves a queue within 3 x PORTS cycles, sooner than the
    // next event of its kind. Only a drained run followed closely by a live
    // frame puts a second entry in the frame commit queue.
    a_seg_fill :
    assert property (@(posedge clk) disable iff (!rst_n || !fill_check)
      32'(seg_count[p]) <= GY_SS_QUEUE_FILL);

    a_commit_fill :
    assert property (@(posedge clk) disable iff (!rst_n || !fill_check)
      32'(txc_count[p]) <= GY_SS_QUEUE_FILL);

    a_frame_fill :
    assert property (@(posedge clk) disable iff (!rst_n || !fill_check)
      32'(frc_count[p]) <= GY_SS_FRC_FILL);

    // Event spacing of specification section 5.3: received segments 10
    // cycles apart, transmit commits 9 and no two short gaps in a row.
    // Delivered-segment commits come from two sources, drained and live,
    // each at most once in any 9 cycles, so a port posts at most two of
    // them in any 9 cycles.
    localparam int unsigned GapMax = 31;

    logic            txc_event;
    logic            frc_event;
    logic [     4:0] seg_gap_q;
    logic [     4:0] txc_gap_q;
    logic [     4:0] txc_prev_q;
    logic [     4:0] frc_gap_q;
    logic [     4:0] frc_prev_q;

    assign txc_event = txspec_commit[p].valid && txspec_commit[p].commit
                    && (gy_ss_is_request(txspec_commit[p].kind)
                        || (txspec_commit[p].kind == GY_TXK_ORDER)
                        || (txspec_commit[p].kind == GY_TXK_RTX));
    assign frc_event = frame_session_commit[p].valid
                    && ((frame_session_commit[p].seq_count != '0)
                        || frame_session_commit[p].activity || frame_session_commit[p].frame_err);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg_gap_q  <= 5'(GapMax);
        txc_gap_q  <= 5'(GapMax);
        txc_prev_q <= 5'(GapMax);
        frc_gap_q  <= 5'(GapMax);
        frc_prev_q <= 5'(GapMax);
      end else begin
        seg_gap_q <= tcprx_session_seg[p].valid ? 5'd1
                   : (seg_gap_q == 5'(GapMax)) ? seg_gap_q : seg_gap_q + 5'd1;
        txc_gap_q <= txc_event ? 5'd1
                   : (txc_gap_q == 5'(GapMax)) ? txc_gap_q : txc_gap_q + 5'd1;
        frc_gap_q <= frc_event ? 5'd1
                   : (frc_gap_q == 5'(GapMax)) ? frc_gap_q : frc_gap_q + 5'd1;
        if (txc_event) begin
          txc_prev_q <= txc_gap_q;
        end
        if (frc_event) begin
          frc_prev_q <= frc_gap_q;
        end
      end
    end

    a_seg_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !spacing_check)
      tcprx_session_seg[p].valid |-> (seg_gap_q >= 5'd10));

    a_commit_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !spacing_check)
      txc_event |-> ((txc_gap_q >= 5'd9) && (6'(txc_gap_q) + 6'(txc_prev_q) >= 6'd19)));

    a_frame_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !spacing_check)
      frc_event |-> (6'(frc_gap_q) + 6'(frc_prev_q) >= 6'd9));

    // A received segment's header is parsed no later than its terminate
    // cycle t and its event is posted in t + 4, so a transmit commit posted
    // before the header is at least 5 cycles older than the event. Such a
    // commit must be taken first, or its ACK would find SND.NXT short of it.
    // Each queue holds one entry at these rates, so the gaps since the last
    // posts give the ages of the waiting entries.
    logic seg_issue;

    assign seg_issue = in_pipe_valid && (in_pipe_ev.kind == GY_SS_EV_SEG)
                    && (32'(in_pipe_ev.seg.port) == p);

    a_commit_before_seg :
    assert property (@(posedge clk) disable iff (!rst_n || !spacing_check)
      (seg_issue && (txc_count[p] != '0)) |-> (6'(txc_gap_q) < 6'(seg_gap_q) + 6'd5));

    a_rec_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (frame_session_rec_valid[p] && !session_frame_rec_ready[p]) |=>
        (frame_session_rec_valid[p] && $stable(
        frame_session_rec[p]
    )));
  end : g_port

  // ---- Retransmit command ----------------------------------------------------
  a_rtx_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (session_rtx_cmd.valid && !rtx_session_cmd_ready) |=>
      (session_rtx_cmd.valid && $stable(
      session_rtx_cmd
  )));

  a_rtx_cmd_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_rtx_cmd.valid |->
      (((session_rtx_cmd.stop - session_rtx_cmd.start) != '0)
       && ((session_rtx_cmd.stop - session_rtx_cmd.start) <= RingLimit)));

  // ---- Pulses agree with the hot fields written in the same edge -------------
  a_free_una :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_rtx_free.valid |->
      (session_rtx_free.snd_una == session_hot[INDEX_W'(session_rtx_free.session)].snd_una));

  a_tcprx_reset_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_tcprx_reset_valid |->
      (session_hot[INDEX_W'(session_tcprx_reset_session)].tcp_state == GY_TCP_CLOSED));

  a_sweep_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_ordtab_sweep.valid |->
      ((session_hot[INDEX_W'(session_ordtab_sweep.session)].ven_state == GY_VEN_SWEEP)
       && (session_hot[INDEX_W'(session_ordtab_sweep.session)].out_vseq
           == session_ordtab_sweep.vseq)));

  a_event_session :
  assert property (@(posedge clk) disable iff (!rst_n) session_csr_event_valid |-> in_range(
      session_csr_event_session
  ));

  // ---- Reconnect wait in the context write ----------------------------------------
  // Only the reconnect fields of the cold group are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  gy_ss_cold_t cold_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cold_s7 = pipe_s7.ctl.cold;

  a_wait_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_s7 && cold_s7.rc_wait) |->
      (cold_s7.rc_armed && (cold_s7.rc_first_ms != '0) && (cold_s7.rc_wait_ms != '0)
       && !cold_s7.rc_lost && (pipe_s7.ctl.hot.tcp_state == GY_TCP_CLOSED)));

  a_lost_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_s7 && cold_s7.rc_lost) |-> (pipe_s7.ctl.hot.tcp_state != GY_TCP_CLOSED));

  // ---- Per-session invariants --------------------------------------------------
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    gy_sess_hot_t hot;
    gy_seq_t      flight;
    gy_seq_t      room;

    logic         unused_hot;

    assign hot    = session_hot[s];
    assign unused_hot = ^{hot.port, hot.out_vseq, hot.in_vseq};
    assign flight = hot.snd_nxt - hot.snd_una;
    assign room   = hot.send_limit - hot.snd_una;

    a_arm_ok:
    assert property (@(posedge clk) disable iff (!rst_n)
      hot.arm_ok |-> ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.ven_state == GY_VEN_LIVE)));

    a_closed_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (hot.tcp_state == GY_TCP_CLOSED) |->
        ((hot.ven_state == GY_VEN_IDLE) && (hot.snd_una == hot.snd_nxt)));

    a_state_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      (hot.tcp_state <= GY_TCP_LAST_ACK) && (hot.ven_state <= GY_VEN_LOGOUT_SENT));

    // One byte over the ring limit is the SYN or FIN
    a_una_below_nxt :
    assert property (@(posedge clk) disable iff (!rst_n) flight <= (RingLimit + 1'b1));

    a_limit_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) room <= RingLimit);

    // Both move forward only, except when an open loads the ISS
    gy_seq_t       nxt_q;
    gy_seq_t       una_q;
    gy_tcp_state_e state_q;
    logic          opened;

    always_ff @(posedge clk) begin
      nxt_q   <= hot.snd_nxt;
      una_q   <= hot.snd_una;
      state_q <= hot.tcp_state;
    end

    assign opened = (hot.tcp_state == GY_TCP_SYN_SENT) && (state_q == GY_TCP_CLOSED);

    a_nxt_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((hot.snd_nxt != nxt_q) && !opened) |-> ($signed(
        hot.snd_nxt - nxt_q
    ) > 0));

    a_una_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((hot.snd_una != una_q) && !opened) |-> ($signed(
        hot.snd_una - una_q
    ) > 0));

    a_req_rst_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_RST)) |->
        (hot.tcp_state == GY_TCP_CLOSED));

    a_req_syn_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_SYN)) |->
        (hot.tcp_state == GY_TCP_SYN_SENT));

    a_req_login_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_LOGIN)) |->
        ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.ven_state == GY_VEN_IDLE)));

    a_req_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      session_txsched_req_valid[s] |->
        !(session_txsched_req_kind[s] inside {GY_TXK_ORDER, GY_TXK_RTX, GY_TXK_ACK, GY_TXK_HOST}));

    // Offered requests can be sent with the hot fields beside them
    gy_seq_t offer_room;
    gy_seq_t offer_len;

    assign offer_room = hot.send_limit - hot.snd_nxt;
    assign offer_len  = (session_txsched_req_kind[s] == GY_TXK_LOGIN) ? GY_SEQ_W'(GY_VLEN_LOGIN)
                      : (session_txsched_req_kind[s] == GY_TXK_LOGOUT) ? GY_SEQ_W'(GY_VLEN_LOGOUT)
                      : GY_SEQ_W'(GY_VLEN_HEARTBEAT);

    a_req_new_data_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s]
       && (session_txsched_req_kind[s] inside {GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_HEARTBEAT})) |->
        (!offer_room[GY_SEQ_W-1] && (offer_room >= offer_len)));

    a_req_keepalive_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_KEEPALIVE)) |->
        ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.snd_una == hot.snd_nxt)));

    a_req_probe_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_ZWP)) |->
        (hot.send_limit == hot.snd_una));

    // Reconnect wait: entered only by a close, left by an open or a cancel,
    // and no SYN is requested while it runs
    logic wait_q;

    always_ff @(posedge clk) begin
      wait_q <= session_csr_wait[s];
    end

    a_wait_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      session_csr_wait[s] |-> (hot.tcp_state == GY_TCP_CLOSED));

    a_wait_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      (session_csr_wait[s] && !wait_q) |-> (state_q != GY_TCP_CLOSED));

    a_wait_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!session_csr_wait[s] && wait_q) |->
        ((hot.tcp_state == GY_TCP_CLOSED) || (hot.tcp_state == GY_TCP_SYN_SENT)));

    a_wait_no_syn :
    assert property (@(posedge clk) disable iff (!rst_n)
      session_csr_wait[s] |->
        !(session_txsched_req_valid[s] && (session_txsched_req_kind[s] == GY_TXK_SYN)));
  end : g_session

  logic unused_chk;
  assign unused_chk = ^{pipe_s7.session, pipe_s7.adj, pipe_s7.ev, pipe_s7.srtt8, pipe_s7.cong,
                        pipe_s7.rto, pipe_s7.dec, pipe_s7.calc, pipe_s7.ctl.hot.una,
                        pipe_s7.ctl.hot.nxt, pipe_s7.ctl.hot.port, pipe_s7.ctl.hot.ven_state,
                        pipe_s7.ctl.hot.out_vseq, pipe_s7.ctl.hot.in_vseq, pipe_s7.ctl.hot.req,
                        frame_session_commit, txspec_commit, csr_session_cmd.cmd, csr_session_cfg,
                        session_tcprx_reset_session, session_hot, in_pipe_ev};

endmodule

`ifndef SYNTHESIS
bind gy_session gy_session_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_session_chk (.*);
`endif

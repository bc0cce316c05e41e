// =============================================================================
// gy_tcprx.sv : TCP receive acceptance, RCV.NXT and ACK policy
// =============================================================================

module gy_tcprx
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS     = GY_MAX_PORTS,
    parameter int unsigned SESSIONS  = GY_MAX_SESSIONS,
    parameter int unsigned OOO_BYTES = GY_LARGE_OOO_BYTES
) (
    input logic clk,
    input logic rst_n,

    // ---- Receive path ----------------------------------------------------------
    input  gy_rxp_beat_t    [   PORTS-1:0] rxparse_tcprx_beat,
    input  gy_rx_hdr_t      [   PORTS-1:0] rxparse_tcprx_hdr,
    input  gy_rx_verdict_t  [   PORTS-1:0] rxparse_verdict,
    input  gy_sess_hot_t    [SESSIONS-1:0] session_hot,
    input  gy_sess_cfg_wr_t                csr_session_cfg,
    input  gy_room_t        [   PORTS-1:0] frame_tcprx_room,
    input  logic                           session_tcprx_reset_valid,
    input  gy_sess_t                       session_tcprx_reset_session,
    output gy_acc_beat_t    [   PORTS-1:0] tcprx_frame_beat,
    output logic                           tcprx_frame_clear_valid,
    output gy_sess_t                       tcprx_frame_clear_session,
    output gy_rx_seg_t      [   PORTS-1:0] tcprx_session_seg,

    // ---- Transmit side ---------------------------------------------------------
    input  gy_sess_t      [   PORTS-1:0] txspec_tcprx_rcv_session,
    output gy_rcv_rsp_t   [   PORTS-1:0] tcprx_txspec_rcv,
    output logic          [SESSIONS-1:0] tcprx_txsched_ack_req,
    input  gy_tx_commit_t [   PORTS-1:0] txspec_commit,

    // ---- Time, counters and start-up -------------------------------------------
    input  logic                    time_us_tick,
    output gy_cnt_evt_t [PORTS-1:0] tcprx_csr_cnt,
    output logic                    tcprx_init_done
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  // ---- Session state read by the lanes ---------------------------------------

  gy_seq_t       [SESSIONS-1:0] rcv_nxt_q;
  gy_tcp_state_e [SESSIONS-1:0] tcp_state;
  gy_seq_t       [SESSIONS-1:0] snd_una;
  gy_seq_t       [SESSIONS-1:0] snd_nxt;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      tcp_state[s] = session_hot[s].tcp_state;
      snd_una[s]   = session_hot[s].snd_una;
      snd_nxt[s]   = session_hot[s].snd_nxt;
    end
  end

  logic unused_hot;
  assign unused_hot = ^session_hot;

  // ---- Own commits ahead of session_hot --------------------------------------
  // session_hot shows a commit only once gy_session has taken its event. The
  // acknowledgment check reads each port's recent commits with the header's
  // session, so SND.NXT counts every frame committed before the header.

  logic     [PORTS-1:0] recent_lane_hit;
  gy_seq_t  [PORTS-1:0] recent_lane_snd_nxt;
  logic     [PORTS-1:0] recent_vseq_valid;
  gy_vseq_t [PORTS-1:0] recent_out_vseq;

  // The outbound venue sequence is not held
  logic unused_recent;
  assign unused_recent = ^{recent_vseq_valid, recent_out_vseq};

  for (genvar p = 0; p < PORTS; p++) begin : g_recent
    gy_txspec_recent #(
        .SESSIONS(SESSIONS),
        .VSEQ    (1'b0)
    ) u_recent (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .session_hot           (session_hot),
        .txspec_commit         (txspec_commit[p]),
        .read_recent_session   (rxparse_tcprx_hdr[p].session),
        .recent_read_hit       (recent_lane_hit[p]),
        .recent_read_snd_nxt   (recent_lane_snd_nxt[p]),
        .recent_read_vseq_valid(recent_vseq_valid[p]),
        .recent_read_out_vseq  (recent_out_vseq[p])
    );
  end

  // ---- Receive configuration -------------------------------------------------
  // MSS and receive window scale are taken from a configuration commit while
  // the session is CLOSED, as gy_txspec takes the SYN options from the header
  // template written with the same values. The scale applies once a SYN-ACK
  // has carried the window-scale option.

  logic        [SESSIONS-1:0][GY_WSCALE_W-1:0] cfg_scale_q;
  logic        [SESSIONS-1:0][           15:0] cfg_mss_q;
  gy_port_t    [SESSIONS-1:0]                  cfg_port_q;
  logic        [SESSIONS-1:0]                  scale_on_q;
  logic        [SESSIONS-1:0][GY_WSCALE_W-1:0] rcv_scale;

  gy_trx_evt_t [   PORTS-1:0]                  evt;

  // Configuration fields other than the MSS and the scale belong to gy_session
  logic                                        unused_cfg;
  assign unused_cfg = ^{csr_session_cfg.cfg.iss,
                        csr_session_cfg.cfg.hb_interval_ms,
                        csr_session_cfg.cfg.silence_ms, csr_session_cfg.cfg.throttle_n,
                        csr_session_cfg.cfg.throttle_w, csr_session_cfg.cfg.rto_min_ms,
                        csr_session_cfg.cfg.retry_limit};

  for (genvar s = 0; s < SESSIONS; s++) begin : g_cfg
    logic cfg_take;
    logic reset_hit;
    logic synack_hit;
    logic synack_on;

    assign cfg_take  = csr_session_cfg.valid && (csr_session_cfg.session == GY_SESS_W'(s))
                    && (tcp_state[s] == GY_TCP_CLOSED);
    assign reset_hit = session_tcprx_reset_valid && (session_tcprx_reset_session == GY_SESS_W'(s));

    always_comb begin
      synack_hit = 1'b0;
      synack_on  = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (evt[p].valid && evt[p].clear && (evt[p].session == GY_SESS_W'(s))) begin
          synack_hit = 1'b1;
          synack_on  = evt[p].wscale_on;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_scale_q[s] <= '0;
        cfg_mss_q[s]   <= 16'(GY_TRX_MSS_DEFAULT);
      end else if (cfg_take) begin
        cfg_scale_q[s] <= csr_session_cfg.cfg.rcv_wscale;
        cfg_mss_q[s]   <= csr_session_cfg.cfg.mss;
      end
    end

    // The small build has one port, whatever SHADOW_PORT holds
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_port_q[s] <= '0;
      end else if (cfg_take) begin
        cfg_port_q[s] <= (PORTS > 1) ? csr_session_cfg.cfg.port : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scale_on_q[s] <= 1'b0;
      end else if (reset_hit || synack_hit) begin
        scale_on_q[s] <= !reset_hit && synack_on;
      end
    end

    assign rcv_scale[s] = !scale_on_q[s] ? '0
                        : (cfg_scale_q[s] > GY_WSCALE_W'(GY_TRX_WSCALE_MAX))
                        ? GY_WSCALE_W'(GY_TRX_WSCALE_MAX) : cfg_scale_q[s];
  end

  // ---- Acceptance lanes ------------------------------------------------------

  logic     [   PORTS-1:0] seg_open;
  gy_sess_t [   PORTS-1:0] seg_session;
  logic     [SESSIONS-1:0] clear_wait;

  // Open segments are watched by the bound checker
  logic                    unused_seg;
  assign unused_seg = ^{seg_open, seg_session};

  gy_ooo_runs_t [SESSIONS-1:0]      ooo_runs;
  logic         [SESSIONS-1:0]      drain_busy;
  gy_ooo_end_t  [   PORTS-1:0]      ooo_end;
  gy_cnt_evt_t  [   PORTS-1:0]      ooo_cnt;
  gy_cnt_evt_t  [   PORTS-1:0]      lane_cnt;
  gy_acc_beat_t [   PORTS-1:0]      drain_beat;
  gy_ooo_beat_t [   PORTS-1:0]      ooo_beat;
  gy_ooo_seg_t  [   PORTS-1:0]      ooo_seg;
  logic         [   PORTS-1:0]      lane_free;
  logic         [   PORTS-1:0]      lane_quiet;
  logic         [   PORTS-1:0]      drain_open;
  gy_sess_t     [   PORTS-1:0]      drain_session;
  logic         [   PORTS-1:0]      lane_hdr_pulse;
  logic         [   PORTS-1:0][GY_ROOM_APP_W:0] lane_room_app;
  logic         [   PORTS-1:0][4:0] lane_room_ses;

  for (genvar p = 0; p < PORTS; p++) begin : g_lane
    gy_tcprx_lane #(
        .SESSIONS(SESSIONS),
        .PORT    (p)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .rxparse_tcprx_beat(rxparse_tcprx_beat[p]),
        .rxparse_tcprx_hdr (rxparse_tcprx_hdr[p]),
        .rxparse_verdict   (rxparse_verdict[p]),
        .rcv_nxt           (rcv_nxt_q),
        .tcp_state         (tcp_state),
        .snd_una           (snd_una),
        .snd_nxt           (snd_nxt),
        .recent_hit        (recent_lane_hit[p]),
        .recent_snd_nxt    (recent_lane_snd_nxt[p]),
        .rcv_scale         (rcv_scale),
        .rcv_mss           (cfg_mss_q),
        .session_port      (cfg_port_q),
        .clear_wait        (clear_wait),
        .reset_valid       (session_tcprx_reset_valid),
        .reset_session     (session_tcprx_reset_session),
        .frame_tcprx_room  (frame_tcprx_room[p]),
        .ooo_runs          (ooo_runs),
        .drain_busy        (drain_busy),
        .drain_beat        (drain_beat[p]),
        .drain_open        (drain_open[p]),
        .drain_session     (drain_session[p]),
        .ooo_beat          (ooo_beat[p]),
        .ooo_seg           (ooo_seg[p]),
        .hdr_pulse         (lane_hdr_pulse[p]),
        .free              (lane_free[p]),
        .quiet             (lane_quiet[p]),
        .room_app          (lane_room_app[p]),
        .room_ses          (lane_room_ses[p]),
        .tcprx_frame_beat  (tcprx_frame_beat[p]),
        .tcprx_session_seg (tcprx_session_seg[p]),
        .tcprx_csr_cnt     (lane_cnt[p]),
        .evt               (evt[p]),
        .seg_open          (seg_open[p]),
        .seg_session       (seg_session[p])
    );
  end

  // ---- Out-of-order store ------------------------------------------------------

  gy_tcprx_ooo #(
      .PORTS    (PORTS),
      .SESSIONS (SESSIONS),
      .OOO_BYTES(OOO_BYTES)
  ) u_ooo (
      .clk           (clk),
      .rst_n         (rst_n),
      .ooo_beat      (ooo_beat),
      .ooo_seg       (ooo_seg),
      .lane_free     (lane_free),
      .lane_evt      (evt),
      .lane_quiet    (lane_quiet),
      .lane_hdr_pulse(lane_hdr_pulse),
      .lane_room_app (lane_room_app),
      .lane_room_ses (lane_room_ses),
      .drain_beat    (drain_beat),
      .drain_open    (drain_open),
      .drain_session (drain_session),
      .rcv_nxt       (rcv_nxt_q),
      .reset_valid   (session_tcprx_reset_valid),
      .reset_session (session_tcprx_reset_session),
      .ooo_runs      (ooo_runs),
      .drain_busy    (drain_busy),
      .ooo_end       (ooo_end),
      .ooo_cnt       (ooo_cnt)
  );

  // A drop decided by the store comes three cycles after the lane's own
  // count of that frame, and the next frame of the port is counted later.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      tcprx_csr_cnt[p] = ooo_cnt[p].valid ? ooo_cnt[p] : lane_cnt[p];
    end
  end

  // ---- RCV.NXT ---------------------------------------------------------------
  // Each session receives on one port, so at most one lane commits it per
  // cycle, and a drain end never meets a live commit of its session. A
  // session reset in the same cycle wins.

  for (genvar s = 0; s < SESSIONS; s++) begin : g_rcv
    logic    load;
    gy_seq_t value;

    always_comb begin
      load  = 1'b0;
      value = rcv_nxt_q[s];
      for (int p = 0; p < PORTS; p++) begin
        if (evt[p].valid && evt[p].advance && (evt[p].session == GY_SESS_W'(s))) begin
          load  = 1'b1;
          value = evt[p].rcv_nxt;
        end
        if (ooo_end[p].valid && (ooo_end[p].session == GY_SESS_W'(s))) begin
          load  = 1'b1;
          value = ooo_end[p].rcv_nxt;
        end
      end
      if (session_tcprx_reset_valid && (session_tcprx_reset_session == GY_SESS_W'(s))) begin
        load  = 1'b1;
        value = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rcv_nxt_q[s] <= '0;
      end else if (load) begin
        rcv_nxt_q[s] <= value;
      end
    end
  end

  // ---- Receive state read port -----------------------------------------------
  // The window field is always the unscaled maximum. Held bytes lie inside
  // the window and take none of it, so the right edge moves with RCV.NXT
  // alone and never moves left within a connection.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcprx_txspec_rcv <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        tcprx_txspec_rcv[p].rcv_nxt <= rcv_nxt_q[SessW'(txspec_tcprx_rcv_session[p])];
        tcprx_txspec_rcv[p].window  <= GY_TRX_WINDOW;
      end
    end
  end

  // ---- Deframer clear --------------------------------------------------------
  // A session reset clears the session's deframer state in the next cycle,
  // which also kills a segment of that session still open in gy_frame. A
  // SYN-ACK in SYN-SENT clears it in a later cycle without a reset, and the
  // lanes refuse new data of the session until that clear has gone out.

  logic     [PORTS-1:0] clear_pend_q;
  gy_sess_t [PORTS-1:0] clear_session_q;
  logic     [PORTS-1:0] clear_grant;

  always_comb begin
    clear_grant = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (clear_pend_q[p] && (clear_grant == '0) && !session_tcprx_reset_valid) begin
        clear_grant[p] = 1'b1;
      end
    end
  end

  always_comb begin
    clear_wait = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (clear_pend_q[p]) begin
        clear_wait[SessW'(clear_session_q[p])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pend_q    <= '0;
      clear_session_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (evt[p].valid && evt[p].clear) begin
          clear_pend_q[p]    <= 1'b1;
          clear_session_q[p] <= evt[p].session;
        end else if (clear_grant[p]) begin
          clear_pend_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcprx_frame_clear_valid   <= 1'b0;
      tcprx_frame_clear_session <= '0;
    end else begin
      tcprx_frame_clear_valid <= session_tcprx_reset_valid || (clear_grant != '0);
      if (session_tcprx_reset_valid) begin
        tcprx_frame_clear_session <= session_tcprx_reset_session;
      end else begin
        for (int p = 0; p < PORTS; p++) begin
          if (clear_grant[p]) begin
            tcprx_frame_clear_session <= clear_session_q[p];
          end
        end
      end
    end
  end

  // ---- ACK policy ------------------------------------------------------------

  gy_tcprx_ack #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_ack (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt          (evt),
      .ooo_end      (ooo_end),
      .rcv_nxt      (rcv_nxt_q),
      .txspec_commit(txspec_commit),
      .reset_valid  (session_tcprx_reset_valid),
      .reset_session(session_tcprx_reset_session),
      .time_us_tick (time_us_tick),
      .ack_req      (tcprx_txsched_ack_req)
  );

  // ---- Start-up --------------------------------------------------------------
  // Receive state is held in reset flops, so no sweep is needed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcprx_init_done <= 1'b0;
    end else begin
      tcprx_init_done <= 1'b1;
    end
  end

endmodule

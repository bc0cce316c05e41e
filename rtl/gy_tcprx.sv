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
    input  gy_rxp_beat_t   [   PORTS-1:0] rxparse_tcprx_beat,
    input  gy_rx_hdr_t     [   PORTS-1:0] rxparse_tcprx_hdr,
    input  gy_rx_verdict_t [   PORTS-1:0] rxparse_verdict,
    input  gy_sess_hot_t   [SESSIONS-1:0] session_hot,
    input  logic                          session_tcprx_reset_valid,
    input  gy_sess_t                      session_tcprx_reset_session,
    output gy_acc_beat_t   [   PORTS-1:0] tcprx_frame_beat,
    output logic                          tcprx_frame_clear_valid,
    output gy_sess_t                      tcprx_frame_clear_session,
    output gy_rx_seg_t     [   PORTS-1:0] tcprx_session_seg,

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

  // The out-of-order store is not built yet. Segments it would take are
  // dropped and acknowledged by the lanes.
  localparam int unsigned OooBytes = OOO_BYTES;
  logic [31:0] unused_ooo;
  assign unused_ooo = OooBytes;

  // ---- Session state read by the lanes ---------------------------------------

  gy_seq_t       [SESSIONS-1:0] rcv_nxt_q;
  gy_tcp_state_e [SESSIONS-1:0] tcp_state;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      tcp_state[s] = session_hot[s].tcp_state;
    end
  end

  logic unused_hot;
  assign unused_hot = ^session_hot;

  // ---- Acceptance lanes ------------------------------------------------------

  gy_trx_evt_t [PORTS-1:0] evt;
  logic        [PORTS-1:0] seg_open;
  gy_sess_t    [PORTS-1:0] seg_session;

  // Open segments are watched by the bound checker
  logic                    unused_seg;
  assign unused_seg = ^{seg_open, seg_session};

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
        .reset_valid       (session_tcprx_reset_valid),
        .reset_session     (session_tcprx_reset_session),
        .tcprx_frame_beat  (tcprx_frame_beat[p]),
        .tcprx_session_seg (tcprx_session_seg[p]),
        .tcprx_csr_cnt     (tcprx_csr_cnt[p]),
        .evt               (evt[p]),
        .seg_open          (seg_open[p]),
        .seg_session       (seg_session[p])
    );
  end

  // ---- RCV.NXT ---------------------------------------------------------------
  // Each session receives on one port, so at most one lane commits it per
  // cycle. A session reset in the same cycle wins.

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
  // A SYN-ACK in SYN-SENT clears the session's deframer state in every port.
  // Clears of two ports in one cycle leave one cycle apart.

  logic     [PORTS-1:0] clear_pend_q;
  gy_sess_t [PORTS-1:0] clear_session_q;
  logic     [PORTS-1:0] clear_grant;

  always_comb begin
    clear_grant = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (clear_pend_q[p] && (clear_grant == '0)) begin
        clear_grant[p] = 1'b1;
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
      tcprx_frame_clear_valid <= (clear_grant != '0);
      for (int p = 0; p < PORTS; p++) begin
        if (clear_grant[p]) begin
          tcprx_frame_clear_session <= clear_session_q[p];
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

// =============================================================================
// gy_toe_cov.sv : cover points across units of gy_toe
// =============================================================================

module gy_toe_cov
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = 1,
    parameter int unsigned SESSIONS = 8,
    localparam int unsigned DelayW  = $clog2(GY_TRX_DELACK_EPOCHS + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input gy_rx_seg_t    [   PORTS-1:0]   tcprx_session_seg,
    input gy_tx_commit_t [   PORTS-1:0]   txspec_commit,
    input logic          [   PORTS-1:0]   txsched_txspec_go_valid,
    input gy_go_t        [   PORTS-1:0]   txsched_txspec_go,
    input logic          [SESSIONS-1:0]   ack_req,
    input logic          [SESSIONS-1:0][DelayW-1:0] ack_delay,
    input logic          [SESSIONS-1:0]   order_undecided,
    input logic                           rto_fire,
    input gy_sess_t                       rto_session
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  // ---- Peer window closing under an armed order ------------------------------

  logic [PORTS-1:0] window_closed_armed;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      window_closed_armed[p] = tcprx_session_seg[p].valid && tcprx_session_seg[p].ack
                             && (tcprx_session_seg[p].window == '0)
                             && order_undecided[SessW'(tcprx_session_seg[p].session)];
    end
  end

  c_window_closed_order_armed :
  cover property (@(posedge clk) disable iff (!rst_n) |window_closed_armed);

  // ---- RTO during a speculative send -----------------------------------------

  c_rto_order_undecided :
  cover property (@(posedge clk) disable iff (!rst_n)
    rto_fire && order_undecided[SessW'(rto_session)]);

  // ---- Send sequence wraparound ----------------------------------------------

  logic [PORTS-1:0] snd_wrap;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [GY_SEQ_W:0] seg_end;
      seg_end = {1'b0, txspec_commit[p].seq} + (GY_SEQ_W + 1)'(txspec_commit[p].len);
      snd_wrap[p] = txspec_commit[p].valid && txspec_commit[p].commit
                  && seg_end[GY_SEQ_W] && (seg_end[GY_SEQ_W-1:0] != '0);
    end
  end

  c_snd_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |snd_wrap);

  // ---- Abort in the last allowed cycle with an ACK queued --------------------
  // A go forwarded from the last allowed cycle reaches gy_txspec in its
  // decision cycle, and the outcome is broadcast one cycle later. The ACK is
  // queued when it is requested or its delayed-ACK timer runs.

  logic     [PORTS-1:0] abort_in_q;
  gy_sess_t [PORTS-1:0] abort_session_q;
  logic     [PORTS-1:0] abort_ack_q;
  logic     [PORTS-1:0] abort_last_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        abort_in_q[p] <= txsched_txspec_go_valid[p] && txsched_txspec_go[p].abort;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      abort_session_q[p] <= txsched_txspec_go[p].session;
      abort_ack_q[p]     <= ack_req[SessW'(txsched_txspec_go[p].session)]
                          || (ack_delay[SessW'(txsched_txspec_go[p].session)] != '0);
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      abort_last_ack[p] = abort_in_q[p] && abort_ack_q[p] && txspec_commit[p].valid
                        && (txspec_commit[p].kind == GY_TXK_ORDER) && !txspec_commit[p].commit
                        && (txspec_commit[p].status == GY_OSTAT_ABORT_STRATEGY)
                        && (txspec_commit[p].session == abort_session_q[p]);
    end
  end

  c_abort_last_cycle_ack_queued :
  cover property (@(posedge clk) disable iff (!rst_n) |abort_last_ack);

endmodule

// The RTO expiry is taken where gy_session_ctl decides it, the undecided
// orders from the arm checks of gy_txsched and the delayed ACKs from gy_tcprx.
bind gy_toe gy_toe_cov #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_toe_cov (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .tcprx_session_seg      (tcprx_session_seg),
    .txspec_commit          (txspec_commit),
    .txsched_txspec_go_valid(txsched_txspec_go_valid),
    .txsched_txspec_go      (txsched_txspec_go),
    .ack_req                (tcprx_txsched_ack_req),
    .ack_delay              (u_tcprx.u_ack.delay_q),
    .order_undecided        (u_txsched.u_arm.undecided_q),
    .rto_fire               ((u_session.pipe_s2.ev.kind == gy_session_pkg::GY_SS_EV_TMR)
                             && u_session.dec_s2.cc_loss),
    .rto_session            (u_session.pipe_s2.ev.session)
);

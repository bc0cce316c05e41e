// =============================================================================
// gy_txspec_chk.sv : Bound assertions for gy_txspec
// =============================================================================

module gy_txspec_chk
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_LARGE_SESSIONS
) (
    input logic                          clk,
    input logic                          rst_n,
    input gy_tx_grant_t                  txsched_txspec_grant,
    input logic                          txspec_txsched_ready,
    input logic                          txsched_txspec_late_valid,
    input gy_late_t                      txsched_txspec_late,
    input logic                          txsched_txspec_go_valid,
    input gy_go_t                        txsched_txspec_go,
    input gy_sess_hot_t   [SESSIONS-1:0] session_hot,
    input logic                          session_txspec_close_valid,
    input gy_sess_t                      session_txspec_close_session,
    input gy_sess_t                      txspec_tcprx_rcv_session,
    input gy_rcv_rsp_t                   tcprx_txspec_rcv,
    input gy_rtx_stage_t                 rtx_txsched_stage,
    input logic           [         4:0] txspec_rtx_rd_addr,
    input logic           [        63:0] rtx_txspec_rd_data,
    input gy_tx_beat_t                   csr_txspec_host_beat,
    input logic                          txspec_csr_host_pop,
    input gy_tpl_wr_t                    csr_tpl_wr,
    input gy_mtpl_wr_t                   csr_mtpl_wr,
    input logic                          txspec_mac_start,
    input gy_tx_beat_t                   txspec_mac_beat,
    input logic                          mac_txspec_ready,
    input logic                          mac_txspec_lane4,
    input gy_ts_t                        time_txsched_tx_ts,
    input gy_tx_commit_t                 txspec_commit,
    input gy_rtx_append_t                txspec_rtx_append,
    // internal
    input logic                          asm_app_push
);

  logic unused_chk;
  assign unused_chk = ^{txsched_txspec_late_valid, txsched_txspec_late, txsched_txspec_go_valid,
                        txsched_txspec_go, session_hot, txspec_tcprx_rcv_session,
                        tcprx_txspec_rcv, txspec_rtx_rd_addr, rtx_txspec_rd_data, csr_tpl_wr,
                        csr_mtpl_wr, mac_txspec_lane4, time_txsched_tx_ts,
                        txspec_rtx_append.session, txspec_rtx_append.seq,
                        txspec_rtx_append.data, txspec_commit.port, txspec_commit.seq,
                        txspec_commit.syn, txspec_commit.fin, txspec_commit.ack_num,
                        txspec_commit.vseq, txspec_commit.clid, txspec_commit.ts,
                        csr_txspec_host_beat, txsched_txspec_grant, rtx_txsched_stage,
                        txspec_mac_beat.data, txspec_commit.session};

  // ---- Frame tracking ---------------------------------------------------------------
  // A frame is open from its grant to its commit, and its beats run from the
  // cycle after the grant to its eof beat.

  logic     open_q;
  logic     beats_q;
  gy_txk_e  kind_q;
  gy_sess_t session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      beats_q   <= 1'b0;
      kind_q    <= GY_TXK_ACK;
      session_q <= '0;
    end else begin
      if (txsched_txspec_grant.valid) begin
        open_q    <= 1'b1;
        kind_q    <= txsched_txspec_grant.kind;
        session_q <= txsched_txspec_grant.session;
      end else if (txspec_commit.valid) begin
        open_q <= 1'b0;
      end
      if (txspec_mac_start) begin
        beats_q <= 1'b1;
      end else if (txspec_mac_beat.valid && txspec_mac_beat.eof) begin
        beats_q <= 1'b0;
      end
    end
  end

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    txsched_txspec_grant.valid |-> (txspec_txsched_ready && mac_txspec_ready && !open_q
                                    && !beats_q));

  a_start_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_mac_start == txsched_txspec_grant.valid);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) txspec_commit.valid |-> open_q);

  a_commit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_commit.valid |-> (txspec_commit.kind == kind_q));

  // ---- Close of the frame's session -------------------------------------------------------
  // A close from the grant to the commit step drops every frame of the
  // session but an order, a host frame or its RST. The commit step of such a
  // frame is the cycle before its commit broadcast.

  logic closed_q;
  logic close_grant;
  logic close_open;
  logic drop_kind;

  assign close_grant = session_txspec_close_valid && txsched_txspec_grant.valid
                    && (txsched_txspec_grant.session == session_txspec_close_session);
  assign close_open  = session_txspec_close_valid && open_q && !txspec_commit.valid
                    && (session_q == session_txspec_close_session);
  assign drop_kind = (kind_q != GY_TXK_ORDER) && (kind_q != GY_TXK_HOST) && (kind_q != GY_TXK_RST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (txsched_txspec_grant.valid) begin
      closed_q <= close_grant;
    end else if (close_open) begin
      closed_q <= 1'b1;
    end
  end

  a_close_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_commit.valid && drop_kind) |-> (txspec_commit.commit == !closed_q));

  a_abort_only_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_commit.valid && !txspec_commit.commit) |-> ((txspec_commit.kind == GY_TXK_ORDER)
                                                        || (closed_q && drop_kind)));

  a_status_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_commit.valid |-> (txspec_commit.commit == (txspec_commit.status == GY_OSTAT_SENT)));

  a_sequenced_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_commit.valid |-> (txspec_commit.sequenced == (txspec_commit.kind == GY_TXK_ORDER)));

  // ---- Beats ------------------------------------------------------------------------------

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_mac_start |=> (txspec_mac_beat.valid && txspec_mac_beat.sof));

  a_sof_only_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_mac_beat.sof |-> (txspec_mac_beat.valid && $past(
      txspec_mac_start
  )));

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_mac_beat.valid && !txspec_mac_beat.eof) |=> txspec_mac_beat.valid);

  a_beats_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) txspec_mac_beat.valid |-> beats_q);

  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_mac_beat.valid |-> ((txspec_mac_beat.bytes != 4'd0) && (txspec_mac_beat.bytes <= 4'd8)
                               && (txspec_mac_beat.eof || (txspec_mac_beat.bytes == 4'd8))));

  a_kill_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_mac_beat.kill && open_q && (kind_q != GY_TXK_HOST)) |-> ((kind_q == GY_TXK_ORDER)
                                                                     || ((closed_q || close_open)
                                                                         && drop_kind)));

  a_host_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_csr_host_pop |-> (csr_txspec_host_beat.valid
                             && ((txsched_txspec_grant.valid
                                  && (txsched_txspec_grant.kind == GY_TXK_HOST))
                                 || (open_q && (kind_q == GY_TXK_HOST)))));

  // ---- Appends ----------------------------------------------------------------------------
  // Words owed to the retransmit store grow with every committed new-data
  // frame and shrink with every append beat, so an aborted frame never
  // appends and no committed word is lost.

  logic [7:0] owed_q;
  logic [7:0] owed_add;

  assign owed_add = (txspec_commit.valid && txspec_commit.commit && gy_txk_new_data(
      txspec_commit.kind
  )) ? 8'((12'(txspec_commit.len) + 12'd7) >> 3) : 8'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + owed_add - {7'd0, txspec_rtx_append.valid};
    end
  end

  a_append_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_rtx_append.valid |-> (owed_q != 8'd0));

  a_append_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_rtx_append.valid |-> ((txspec_rtx_append.bytes != 4'd0)
                                 && (txspec_rtx_append.bytes <= 4'd8)
                                 && (txspec_rtx_append.last
                                     || (txspec_rtx_append.bytes == 4'd8))));

  a_append_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_rtx_append.valid && !txspec_rtx_append.last) |=> (txspec_rtx_append.valid
                                                              && !txspec_rtx_append.first));

  a_append_starts :
  assert property (@(posedge clk) disable iff (!rst_n) (txspec_rtx_append.valid && !$past(
      txspec_rtx_append.valid && !txspec_rtx_append.last
  )) |-> txspec_rtx_append.first);

  a_push_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) asm_app_push |-> open_q);

  // ---- Send window of new data ----------------------------------------------------------
  // A committed segment carrying new data lies in [SND.UNA, send limit], and
  // the send limit is SND.UNA + min(cwnd, SND.WND, 4064). A session message
  // is held to the state of the cycle before its grant, an order to that of
  // the cycle before its decision, two cycles before its commit broadcast.

  localparam int unsigned IdxW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  gy_sess_hot_t [SESSIONS-1:0] hot_prev_q;
  gy_sess_hot_t [SESSIONS-1:0] hot_prev2_q;
  gy_seq_t                     grant_una_q;
  gy_seq_t                     grant_limit_q;

  always_ff @(posedge clk) begin
    hot_prev_q  <= session_hot;
    hot_prev2_q <= hot_prev_q;
    if (txsched_txspec_grant.valid) begin
      grant_una_q   <= hot_prev_q[txsched_txspec_grant.session[IdxW-1:0]].snd_una;
      grant_limit_q <= hot_prev_q[txsched_txspec_grant.session[IdxW-1:0]].send_limit;
    end
  end

  logic         new_data;
  gy_sess_hot_t order_hot;
  gy_seq_t      window_una;
  gy_seq_t      window_limit;
  gy_seq_t      segment_end;

  assign new_data = txspec_commit.valid && txspec_commit.commit && gy_txk_new_data(
      txspec_commit.kind
  ) && (txspec_commit.len != '0);
  assign order_hot = hot_prev2_q[txspec_commit.session[IdxW-1:0]];
  assign window_una = (txspec_commit.kind == GY_TXK_ORDER) ? order_hot.snd_una : grant_una_q;
  assign window_limit = (txspec_commit.kind == GY_TXK_ORDER) ? order_hot.send_limit : grant_limit_q;
  assign segment_end = txspec_commit.seq + gy_seq_t'(txspec_commit.len);

  a_new_data_window :
  assert property (@(posedge clk) disable iff (!rst_n) new_data |-> ($signed(
      txspec_commit.seq - window_una
  ) >= 0) && ($signed(
      window_limit - segment_end
  ) >= 0));

  logic unused_window;
  assign unused_window = ^{order_hot.tcp_state, order_hot.ven_state, order_hot.port,
                           order_hot.arm_ok, order_hot.snd_nxt, order_hot.out_vseq,
                           order_hot.in_vseq};

endmodule

`ifndef SYNTHESIS
bind gy_txspec gy_txspec_chk #(.SESSIONS(SESSIONS)) u_txspec_chk (.*);
`endif

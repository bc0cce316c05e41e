// =============================================================================
// gy_tcprx_chk.sv : Bound assertions for gy_tcprx
// =============================================================================

module gy_tcprx_chk
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = GY_MAX_PORTS,
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS
) (
    input logic                           clk,
    input logic                           rst_n,
    input gy_rxp_beat_t    [   PORTS-1:0] rxparse_tcprx_beat,
    input gy_rx_hdr_t      [   PORTS-1:0] rxparse_tcprx_hdr,
    input gy_rx_verdict_t  [   PORTS-1:0] rxparse_verdict,
    input gy_sess_hot_t    [SESSIONS-1:0] session_hot,
    input gy_sess_cfg_wr_t                csr_session_cfg,
    input gy_room_t        [   PORTS-1:0] frame_tcprx_room,
    input logic                           session_tcprx_reset_valid,
    input gy_sess_t                       session_tcprx_reset_session,
    input gy_acc_beat_t    [   PORTS-1:0] tcprx_frame_beat,
    input logic                           tcprx_frame_clear_valid,
    input gy_sess_t                       tcprx_frame_clear_session,
    input gy_rx_seg_t      [   PORTS-1:0] tcprx_session_seg,
    input gy_sess_t        [   PORTS-1:0] txspec_tcprx_rcv_session,
    input gy_rcv_rsp_t     [   PORTS-1:0] tcprx_txspec_rcv,
    input logic            [SESSIONS-1:0] tcprx_txsched_ack_req,
    input gy_tx_commit_t   [   PORTS-1:0] txspec_commit,
    input logic                           time_us_tick,
    input gy_cnt_evt_t     [   PORTS-1:0] tcprx_csr_cnt,
    input logic                           tcprx_init_done,
    // internal
    input gy_trx_evt_t     [   PORTS-1:0] evt,
    input logic            [   PORTS-1:0] seg_open,
    input gy_sess_t        [   PORTS-1:0] seg_session,
    input gy_seq_t         [SESSIONS-1:0] rcv_nxt_q,
    input logic            [SESSIONS-1:0] scale_on_q,
    input gy_acc_beat_t    [   PORTS-1:0] drain_beat,
    input gy_cnt_evt_t     [   PORTS-1:0] ooo_cnt,
    input gy_cnt_evt_t     [   PORTS-1:0] lane_cnt,
    input gy_ooo_end_t     [   PORTS-1:0] ooo_end,
    input logic            [SESSIONS-1:0][GY_WSCALE_W-1:0] rcv_scale
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  // Inputs kept for the uniform port list are not all used
  logic unused_chk;
  assign unused_chk = ^{session_hot, txspec_commit,
                        time_us_tick, tcprx_csr_cnt, tcprx_init_done, csr_session_cfg};

  function automatic logic contiguous(input logic [7:0] lanes);
    logic [7:0] low;
    low = lanes & (~lanes + 8'd1);
    return ((lanes + low) & lanes) == 8'd0;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    // ---- Drain -----------------------------------------------------------------
    // A drained beat goes out only while no live segment is open on the port,
    // and the store's drop count never meets the lane's own.

    a_drain_not_live :
    assert property (@(posedge clk) disable iff (!rst_n) drain_beat[p].valid |-> !seg_open[p]);

    a_count_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(ooo_cnt[p].valid && lane_cnt[p].valid));

    a_end_not_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
      ooo_end[p].valid |-> !(evt[p].valid && (evt[p].session == ooo_end[p].session)));

    // ---- Accepted beats ------------------------------------------------------

    logic in_seg_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_seg_q <= 1'b0;
      end else if (tcprx_frame_beat[p].valid) begin
        in_seg_q <= !tcprx_frame_beat[p].last;
      end
    end

    a_beat_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
    tcprx_frame_beat[p].valid |-> ((tcprx_frame_beat[p].keep != '0) || tcprx_frame_beat[p].last)
                                  && contiguous(
        tcprx_frame_beat[p].keep
    ));

    // Only a segment that has delivered bytes is closed by an empty beat
    a_empty_not_first :
    assert property (@(posedge clk) disable iff (!rst_n)
    (tcprx_frame_beat[p].valid && (tcprx_frame_beat[p].keep == '0))
      |-> !tcprx_frame_beat[p].first);

    a_beat_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcprx_frame_beat[p].valid |-> (tcprx_frame_beat[p].first == !in_seg_q));

    a_beat_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && !tcprx_frame_beat[p].first
       && (tcprx_frame_beat[p].keep != '0)) |-> tcprx_frame_beat[p].keep[0]);

    a_beat_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && !tcprx_frame_beat[p].last)
        |-> tcprx_frame_beat[p].keep[7]);

    a_beat_session :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && in_seg_q)
        |-> (tcprx_frame_beat[p].session == $past(
        tcprx_frame_beat[p].session
    )));

    // ---- Header and verdict --------------------------------------------------

    // The verdict of a frame arrives before the header of the next one
    a_hdr_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
      rxparse_tcprx_hdr[p].valid |-> !seg_open[p]);

    a_verdict_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rxparse_verdict[p].valid && seg_open[p])
        |-> (rxparse_verdict[p].hit && (rxparse_verdict[p].session == seg_session[p])));

    a_payload_after_hdr :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rxparse_tcprx_beat[p].valid && rxparse_tcprx_beat[p].pay_first)
        |-> !rxparse_tcprx_hdr[p].valid);

    // RCV.NXT is read at the header without forwarding, so no commit of the
    // same session may land in that cycle and no other port may hold it open
    for (genvar q = 0; q < PORTS; q++) begin : g_other
      a_no_forward :
      assert property (@(posedge clk) disable iff (!rst_n)
        (rxparse_tcprx_hdr[p].valid && rxparse_tcprx_hdr[p].hit)
          |-> !(evt[q].valid && evt[q].advance
                && (evt[q].session == rxparse_tcprx_hdr[p].session)));

      if (q != p) begin : g_cross
        a_one_port :
        assert property (@(posedge clk) disable iff (!rst_n)
          (rxparse_tcprx_hdr[p].valid && rxparse_tcprx_hdr[p].hit)
            |-> !(seg_open[q] && (seg_session[q] == rxparse_tcprx_hdr[p].session)));
      end
    end

    // ---- Outputs after the verdict -------------------------------------------

    a_seg_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) tcprx_session_seg[p].valid |-> $past(
        rxparse_verdict[p].valid && rxparse_verdict[p].good
    ));

    a_seg_acc_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcprx_session_seg[p].valid |-> (tcprx_session_seg[p].acc_len <= tcprx_session_seg[p].pay_len));

    a_evt_at_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
      evt[p].valid |-> (rxparse_verdict[p].valid && rxparse_verdict[p].good));

    // ---- Record room -----------------------------------------------------------
    // Recomputed here with division: at the header pulse the room less what
    // the beats of the last four cycles may still write must hold the most
    // records the payload can make, or no beat of the segment is sent.

    logic [2:0] sent_hist_q;
    logic       room_fits_q;
    int         lag;
    int         need_app;
    int         need_ses;
    int         hold_ses;

    always_comb begin
      lag = int'(sent_hist_q[0]) + int'(sent_hist_q[1]) + int'(sent_hist_q[2])
          + int'(tcprx_frame_beat[p].valid && (tcprx_frame_beat[p].keep != '0));
      need_app = (int'(rxparse_tcprx_hdr[p].pay_len) + 11) / 12;
      need_ses = (int'(rxparse_tcprx_hdr[p].pay_len) + 2) / 3;
      if (need_ses > int'(GY_TRX_SES_SEG)) begin
        need_ses = int'(GY_TRX_SES_SEG);
      end
      hold_ses = (3 * lag > int'(GY_TRX_SES_SEG)) ? int'(GY_TRX_SES_SEG) : 3 * lag;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_hist_q <= '0;
        room_fits_q <= 1'b0;
      end else begin
        sent_hist_q <= {
          sent_hist_q[1:0], tcprx_frame_beat[p].valid && (tcprx_frame_beat[p].keep != '0)
        };
        if (rxparse_tcprx_hdr[p].valid) begin
          room_fits_q <= (int'(frame_tcprx_room[p].app) - lag >= need_app)
                      && (int'(frame_tcprx_room[p].ses) - hold_ses >= need_ses);
        end
      end
    end

    a_room_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && tcprx_frame_beat[p].first && !tcprx_frame_beat[p].drained)
        |-> room_fits_q);

    // A drained run was checked against its whole length when it started.
    // Nothing reaches the FIFOs between that start and its first beat, so
    // the room at the first beat, less the beats before it, is at least the
    // room the drain saw, and the run as delivered must fit it.
    logic [10:0] run_len_q;
    int          drain_app_q;
    int          drain_ses_q;
    int          prior;
    int          first_app;
    int          first_ses;
    int          run_len;
    int          run_app;
    int          run_ses;

    always_comb begin
      prior     = int'(sent_hist_q[0]) + int'(sent_hist_q[1]) + int'(sent_hist_q[2]);
      first_app = int'(frame_tcprx_room[p].app) - prior;
      first_ses = int'(frame_tcprx_room[p].ses)
                - ((3 * prior > int'(GY_TRX_SES_SEG)) ? int'(GY_TRX_SES_SEG) : 3 * prior);
      run_len   = $countones(tcprx_frame_beat[p].keep);
      if (!tcprx_frame_beat[p].first) begin
        run_len += int'(run_len_q);
      end
      run_app = (run_len + 11) / 12;
      run_ses = (run_len + 2) / 3;
      if (run_ses > int'(GY_TRX_SES_SEG)) begin
        run_ses = int'(GY_TRX_SES_SEG);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_len_q   <= '0;
        drain_app_q <= 0;
        drain_ses_q <= 0;
      end else if (tcprx_frame_beat[p].valid && tcprx_frame_beat[p].drained) begin
        run_len_q <= 11'(run_len);
        if (tcprx_frame_beat[p].first) begin
          drain_app_q <= first_app;
          drain_ses_q <= first_ses;
        end
      end
    end

    logic drain_fits;
    assign drain_fits = tcprx_frame_beat[p].first
                      ? (first_app >= run_app) && (first_ses >= run_ses)
                      : (drain_app_q >= run_app) && (drain_ses_q >= run_ses);

    a_room_rule_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && tcprx_frame_beat[p].drained && tcprx_frame_beat[p].last)
        |-> drain_fits);

    // ---- Session reset ---------------------------------------------------------

    logic reset_in_frame_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reset_in_frame_q <= 1'b0;
      end else if (rxparse_tcprx_hdr[p].valid) begin
        reset_in_frame_q <= session_tcprx_reset_valid
                         && (session_tcprx_reset_session == rxparse_tcprx_hdr[p].session);
      end else if (rxparse_verdict[p].valid) begin
        reset_in_frame_q <= 1'b0;
      end else if (seg_open[p] && session_tcprx_reset_valid
                   && (session_tcprx_reset_session == seg_session[p])) begin
        reset_in_frame_q <= 1'b1;
      end
    end

    a_reset_cancels :
    assert property (@(posedge clk) disable iff (!rst_n) reset_in_frame_q |-> !evt[p].valid);
  end

  // ---- Session reset and deframer clear --------------------------------------

  a_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_tcprx_reset_valid |=> (tcprx_frame_clear_valid
                                   && (tcprx_frame_clear_session == $past(
      session_tcprx_reset_session
  ))));

  a_reset_scale_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_tcprx_reset_valid |=> !scale_on_q[SessW'($past(
      session_tcprx_reset_session
  ))]);

  a_reset_rcv_nxt :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_tcprx_reset_valid |=> (rcv_nxt_q[SessW'($past(
      session_tcprx_reset_session
  ))] == '0));

  // ---- Right edge of the window ---------------------------------------------
  // RCV.NXT + RCV.WND never moves left within a connection (RFC 9293, section
  // 3.8.6). Every ACK takes RCV.NXT and the window field from the read port,
  // so each read is checked against the last edge read for its session. A
  // session reset or a SYN-ACK starts a new connection, and the read port
  // shows it one cycle later, so the first edge after it is taken as it is.

  gy_sess_t [PORTS-1:0]                  rsp_session_q;
  logic     [PORTS-1:0][GY_WSCALE_W-1:0] rsp_scale_q;
  gy_seq_t  [PORTS-1:0]                  rsp_edge;
  logic     [SESSIONS-1:0]               restart;
  logic     [SESSIONS-1:0]               restart_q;
  logic     [SESSIONS-1:0]               edge_known_q;
  gy_seq_t  [SESSIONS-1:0]               edge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_session_q <= '0;
      rsp_scale_q   <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        rsp_session_q[p] <= txspec_tcprx_rcv_session[p];
        rsp_scale_q[p]   <= rcv_scale[SessW'(txspec_tcprx_rcv_session[p])];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rsp_edge[p] = tcprx_txspec_rcv[p].rcv_nxt
                  + (GY_SEQ_W'(tcprx_txspec_rcv[p].window) << rsp_scale_q[p]);
    end
    for (int s = 0; s < SESSIONS; s++) begin
      restart[s] = session_tcprx_reset_valid && (session_tcprx_reset_session == GY_SESS_W'(s));
      for (int p = 0; p < PORTS; p++) begin
        restart[s] = restart[s]
                  || (evt[p].valid && evt[p].clear && (evt[p].session == GY_SESS_W'(s)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q    <= '0;
      edge_known_q <= '0;
      edge_q       <= '0;
    end else begin
      restart_q <= restart;
      for (int p = 0; p < PORTS; p++) begin
        edge_known_q[SessW'(rsp_session_q[p])] <= 1'b1;
        edge_q[SessW'(rsp_session_q[p])]       <= rsp_edge[p];
      end
      for (int s = 0; s < SESSIONS; s++) begin
        if (restart[s] || restart_q[s]) begin
          edge_known_q[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_edge
    gy_seq_t gain;
    logic    known;

    assign gain  = rsp_edge[p] - edge_q[SessW'(rsp_session_q[p])];
    assign known = edge_known_q[SessW'(rsp_session_q[p])] && !restart_q[SessW'(rsp_session_q[p])];

    a_edge_not_left :
    assert property (@(posedge clk) disable iff (!rst_n) known |-> !gain[GY_SEQ_W-1]);
  end

  // ---- Deframer clear and ACK requests ---------------------------------------

  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tcprx_txsched_ack_req));

  a_clear_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tcprx_frame_clear_valid));

endmodule

`ifndef SYNTHESIS
bind gy_tcprx gy_tcprx_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_tcprx_chk (.*);
`endif

// =============================================================================
// gy_session_ctl.sv : Session stage 2, TCP and venue state machine
// =============================================================================

module gy_session_ctl
  import gy_pkg::*;
  import gy_session_pkg::*;
(
    input  gy_ss_ev_t  ev_s2,
    input  gy_ss_ctl_t ctl_own_s2,
    input  gy_ss_ctl_t ctl_fwd_s2,
    input  logic       adj_s2,
    input  gy_ss_cmp_t cmp_s2,
    input  gy_ss_us_t  now_us,
    output gy_ss_ctl_t ctl_next_s2,
    output gy_ss_dec_t dec_s2
);

  gy_ss_ctl_t  ctl_s2;
  gy_rx_seg_t  seg;
  gy_ss_txc_t  txc;
  gy_ss_frc_t  frc;
  gy_ss_hot_t  hot;
  gy_ss_cold_t cold;

  assign ctl_s2 = adj_s2 ? ctl_fwd_s2 : ctl_own_s2;
  assign seg    = ev_s2.seg;
  assign txc    = ev_s2.txc;
  assign frc    = ev_s2.frc;
  assign hot    = ctl_s2.hot;
  assign cold   = ctl_s2.cold;

  logic unused_fields;

  assign unused_fields = ^{ev_s2.session, seg.valid, seg.port, seg.session, seg.acc_len,
                           seg.ack_num[GY_SEQ_W-1:16], txc, frc, hot.port, hot.una, hot.in_vseq,
                           hot.out_vseq, cold.hb_ms, cold.sil_ms, cold.rto_min_us, cold.smss,
                           cold.wl1, cold.wl2, cold.recover, cold.rtt_seq, cold.rtt_start,
                           cmp_s2.ack_una_diff[GY_SEQ_W-1:16], cold.fw2_ms, cold.tw_ms, cold.ka_ms,
                           cold.rc_first_ms, cold.rc_max_ms, cold.rc_armed, cold.iss,
                           cold.rc_wait_ms};

  // ---- Sequence compares -----------------------------------------------------

  logic ack_eq_una;
  logic ack_eq_nxt;
  logic ack_new;
  logic ack_ok;
  logic ack_past_recover;
  logic ack_past_timed;
  logic window_fresh;
  logic commit_adv;
  logic outstanding;

  assign ack_eq_una       = cmp_s2.ack_eq_una;
  assign ack_eq_nxt       = cmp_s2.ack_eq_nxt;
  assign ack_new          = cmp_s2.ack_new;
  assign ack_ok           = cmp_s2.ack_ok;
  assign ack_past_recover = cmp_s2.ack_past_recover;
  assign ack_past_timed   = cmp_s2.ack_past_timed;
  assign window_fresh     = cmp_s2.window_fresh;
  assign commit_adv       = cmp_s2.commit_adv;
  assign outstanding      = cmp_s2.outstanding;

  // ---- Field arithmetic ------------------------------------------------------

  logic        [29:0] wnd_wide;
  logic        [15:0] wnd_scaled;
  gy_ss_rto_t         rto_min_prod;
  gy_ss_rto_t         rto_min_us;
  logic        [15:0] mss_eff;
  gy_ss_smss_t        smss_synack;
  logic        [ 3:0] wscale_synack;

  assign wnd_wide = {14'd0, seg.window} << cold.peer_wscale;
  assign wnd_scaled = (wnd_wide[29:16] != '0) ? 16'hFFFF : wnd_wide[15:0];

  // Milliseconds to microseconds as 1024 - 16 - 8
  assign rto_min_prod  = (GY_SS_RTO_W'(ev_s2.cfg.rto_min_ms) << 10)
                       - (GY_SS_RTO_W'(ev_s2.cfg.rto_min_ms) << 4)
                       - (GY_SS_RTO_W'(ev_s2.cfg.rto_min_ms) << 3);
  assign rto_min_us = (ev_s2.cfg.rto_min_ms == '0) ? GY_SS_RTO_FLOOR_US : rto_min_prod;

  assign mss_eff = (seg.mss_valid && (seg.mss != '0)) ? seg.mss : GY_SS_MSS_DEFAULT;
  assign smss_synack = (mss_eff > 16'(GY_SS_SMSS_MAX)) ? GY_SS_SMSS_MAX : mss_eff[GY_SS_SMSS_W-1:0];
  assign wscale_synack = !seg.wscale_valid ? 4'd0
                       : (seg.wscale > GY_SS_WSCALE_MAX) ? GY_SS_WSCALE_MAX : seg.wscale;

  // ---- State classes ---------------------------------------------------------

  function automatic logic is_synchronized(input gy_tcp_state_e state);
    return (state != GY_TCP_CLOSED) && (state != GY_TCP_SYN_SENT);
  endfunction

  function automatic logic is_fin_sent(input gy_tcp_state_e state);
    return (state == GY_TCP_FIN_WAIT_1) || (state == GY_TCP_FIN_WAIT_2)
        || (state == GY_TCP_CLOSING) || (state == GY_TCP_TIME_WAIT)
        || (state == GY_TCP_LAST_ACK);
  endfunction

  function automatic logic is_logged(input gy_ven_state_e state);
    return (state == GY_VEN_LOGIN_SENT) || (state == GY_VEN_SWEEP) || (state == GY_VEN_LIVE);
  endfunction

  // ---- Transition ------------------------------------------------------------

  gy_ss_ctl_t    next;
  gy_ss_dec_t    dec;
  gy_tcp_state_e state_step;
  logic          go_close;
  logic          send_rst;
  logic          do_logout;
  gy_ss_after_e  logout_after;
  logic          rto_restart;
  logic          rto_explicit;
  logic          st_rearm;
  logic          busy_next;
  logic          wnd_zero_next;
  logic          fin_acked;
  gy_ss_mode_e   mode_old;
  logic          do_open;
  logic          lost;
  logic          rc_disarm;
  logic          rc_extend;
  logic          rc_cancel;

  always_comb begin
    next          = ctl_s2;
    dec           = '0;
    state_step    = hot.tcp_state;
    go_close      = 1'b0;
    send_rst      = 1'b0;
    do_logout     = 1'b0;
    logout_after  = GY_SS_AFTER_NONE;
    rto_restart   = 1'b0;
    rto_explicit  = 1'b0;
    st_rearm      = 1'b0;
    busy_next     = outstanding;
    wnd_zero_next = (cold.wnd == '0);
    fin_acked     = 1'b0;
    mode_old      = gy_ss_rto_mode(hot.tcp_state, outstanding, cold.wnd == '0);
    do_open       = 1'b0;
    lost          = 1'b0;
    rc_disarm     = 1'b0;
    rc_extend     = 1'b0;
    rc_cancel     = 1'b0;
    dec.fin_out   = is_fin_sent(hot.tcp_state);

    unique case (ev_s2.kind)

      // Receive segment
      GY_SS_EV_SEG: begin
        if (hot.tcp_state == GY_TCP_SYN_SENT) begin
          if (seg.rst) begin
            if (seg.ack && ack_eq_nxt && outstanding) begin
              go_close = 1'b1;
              lost     = 1'b1;
            end
          end else if (seg.syn && seg.ack && ack_eq_nxt && outstanding) begin
            state_step                    = GY_TCP_ESTABLISHED;
            next.hot.una                  = seg.ack_num;
            next.hot.ven_state            = GY_VEN_IDLE;
            next.hot.req[GY_SS_REQ_LOGIN] = 1'b1;
            next.cold.wnd                 = seg.window;
            next.cold.wl1                 = seg.seq;
            next.cold.wl2                 = seg.ack_num;
            next.cold.peer_wscale         = wscale_synack;
            next.cold.smss                = smss_synack;
            next.cold.retries             = '0;
            next.cold.dupacks             = '0;
            next.cold.ka_count            = '0;
            busy_next                     = 1'b0;
            wnd_zero_next                 = (seg.window == '0);
            dec.cc_synack                 = 1'b1;
            dec.free                      = 1'b1;
            if (cold.rtt_active && ack_past_timed) begin
              dec.sample            = 1'b1;
              dec.first_sample      = !cold.have_sample;
              next.cold.rtt_active  = 1'b0;
              next.cold.have_sample = 1'b1;
            end
          end
        end else if (is_synchronized(hot.tcp_state)) begin
          if (seg.rst) begin
            if (seg.in_window) begin
              go_close = 1'b1;
              lost     = 1'b1;
            end
          end else begin
            if (seg.ack && seg.in_window && (hot.tcp_state != GY_TCP_TIME_WAIT)) begin
              // Window update
              if (ack_ok && window_fresh) begin
                next.cold.wnd   = wnd_scaled;
                next.cold.wl1   = seg.seq;
                next.cold.wl2   = seg.ack_num;
                wnd_zero_next   = (wnd_scaled == '0);
                // Probe backoff ends when the window opens
                dec.rto_restore = (cold.wnd == '0) && (wnd_scaled != '0);
              end

              // A peer that answers with a closed window is alive, so probing
              // goes on without counting towards the retry limit
              if (ack_ok && wnd_zero_next) begin
                next.cold.retries = '0;
              end

              // Cumulative ACK
              if (ack_new) begin
                next.hot.una      = seg.ack_num;
                next.cold.retries = '0;
                next.cold.dupacks = '0;
                busy_next         = !ack_eq_nxt;
                rto_restart       = 1'b1;
                dec.free          = 1'b1;
                dec.cc_newack     = 1'b1;
                dec.acked         = cmp_s2.ack_una_diff[15:0];
                fin_acked         = is_fin_sent(hot.tcp_state) && ack_eq_nxt;
                if (ack_eq_nxt) begin
                  next.cold.fin_rtx = 1'b0;
                end else if (cold.fin_rtx && cmp_s2.ack_at_fin) begin
                  next.hot.req[GY_SS_REQ_FIN] = 1'b1;
                  next.cold.fin_rtx           = 1'b0;
                end
                if (cold.fast_rec) begin
                  next.cold.fast_rec = 1'b0;
                  dec.cc_fast_exit   = 1'b1;
                end
                if (cold.rto_rec) begin
                  if (ack_past_recover) begin
                    next.cold.rto_rec = 1'b0;
                  end else begin
                    dec.rtx_eval = 1'b1;
                  end
                end
                if (cold.rtt_active && ack_past_timed) begin
                  dec.sample            = 1'b1;
                  dec.first_sample      = !cold.have_sample;
                  next.cold.rtt_active  = 1'b0;
                  next.cold.have_sample = 1'b1;
                end

                // A window that opens during RTO recovery resumes it at once
              end else if (cold.rto_rec && ack_eq_una && window_fresh && (cold.wnd == '0)
                           && (wnd_scaled != '0)) begin
                dec.rtx_eval = 1'b1;

                // Duplicate ACK
              end else if (ack_eq_una && outstanding && (seg.pay_len == '0) && !seg.fin
                           && !seg.syn && (wnd_scaled == cold.wnd)) begin
                if (cold.dupacks != 2'd3) begin
                  next.cold.dupacks = cold.dupacks + 1'b1;
                end
                if ((cold.dupacks == 2'd2) && !cold.fast_rec && !cold.rto_rec) begin
                  next.cold.fast_rec   = 1'b1;
                  next.cold.rtt_active = 1'b0;
                  dec.cc_fast_enter    = 1'b1;
                  dec.rtx_eval         = 1'b1;
                  dec.rtx_from_una     = 1'b1;
                  dec.rtx_fast         = 1'b1;
                end else if (cold.fast_rec) begin
                  dec.cc_fast_inflate = 1'b1;
                end
              end
            end

            // Our FIN acknowledged
            if (fin_acked) begin
              unique case (hot.tcp_state)
                GY_TCP_FIN_WAIT_1: state_step = GY_TCP_FIN_WAIT_2;
                GY_TCP_CLOSING:    state_step = GY_TCP_TIME_WAIT;
                GY_TCP_LAST_ACK:   go_close = 1'b1;
                default:           state_step = hot.tcp_state;
              endcase
            end

            // Peer FIN, in order or sent again in TIME-WAIT
            if (seg.fin) begin
              unique case (state_step)
                GY_TCP_ESTABLISHED: begin
                  state_step                        = GY_TCP_CLOSE_WAIT;
                  next.hot.ven_state                = GY_VEN_IDLE;
                  next.cold.rc_lost                 = cold.rc_lost || is_logged(hot.ven_state);
                  next.hot.req[GY_SS_REQ_LOGIN]     = 1'b0;
                  next.hot.req[GY_SS_REQ_HEARTBEAT] = 1'b0;
                  next.hot.req[GY_SS_REQ_LOGOUT]    = 1'b0;
                  next.hot.req[GY_SS_REQ_FIN]       = 1'b1;
                  next.cold.after                   = GY_SS_AFTER_NONE;
                  dec.tmr_op[GY_SS_TMR_HB]          = GY_SS_TOP_DISARM;
                  dec.tmr_op[GY_SS_TMR_SIL]         = GY_SS_TOP_DISARM;
                end
                GY_TCP_FIN_WAIT_1: state_step = GY_TCP_CLOSING;
                GY_TCP_FIN_WAIT_2: state_step = GY_TCP_TIME_WAIT;
                GY_TCP_TIME_WAIT:  st_rearm = 1'b1;
                default:           state_step = state_step;
              endcase
            end

            // Keepalive idle time restarts on every segment
            if (state_step == GY_TCP_ESTABLISHED) begin
              st_rearm           = 1'b1;
              next.cold.ka_count = '0;
            end
          end
        end
      end

      // Transmit commit
      GY_SS_EV_TXC: begin
        if (gy_ss_is_request(txc.txk)) begin
          next.hot.req[gy_ss_req_bit(txc.txk)] = 1'b0;
        end
        if (commit_adv) begin
          next.hot.nxt = txc.end_seq;
          busy_next    = 1'b1;
          if (hot.tcp_state == GY_TCP_CLOSED) begin
            // A frame granted before a reset still commits. The ring stays empty.
            next.hot.una = txc.end_seq;
            busy_next    = 1'b0;
            dec.free     = 1'b1;
          end else if (!cold.rtt_active) begin
            next.cold.rtt_active = 1'b1;
            next.cold.rtt_seq    = txc.end_seq;
            next.cold.rtt_start  = now_us;
          end
        end
        if (txc.sequenced) begin
          next.hot.out_vseq = cmp_s2.out_vseq_inc;
        end

        // FIN after the retransmission that ends below it
        if ((txc.txk == GY_TXK_RTX) && cold.fin_rtx && cmp_s2.commit_at_fin) begin
          next.hot.req[GY_SS_REQ_FIN] = 1'b1;
          next.cold.fin_rtx           = 1'b0;
        end
        if (txc.new_data && (hot.tcp_state == GY_TCP_ESTABLISHED)
            && ((hot.ven_state == GY_VEN_SWEEP) || (hot.ven_state == GY_VEN_LIVE))) begin
          dec.tmr_op[GY_SS_TMR_HB] = GY_SS_TOP_ARM;
        end
        unique case (txc.txk)
          GY_TXK_LOGIN: begin
            if ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.ven_state == GY_VEN_IDLE)) begin
              next.hot.ven_state        = GY_VEN_LOGIN_SENT;
              dec.tmr_op[GY_SS_TMR_SIL] = GY_SS_TOP_ARM;
            end
          end
          GY_TXK_LOGOUT: begin
            if (hot.ven_state == GY_VEN_LOGOUT_SENT) begin
              next.cold.after = GY_SS_AFTER_NONE;
              if (cold.after == GY_SS_AFTER_RST) begin
                go_close = 1'b1;
                send_rst = 1'b1;
              end else if ((cold.after == GY_SS_AFTER_FIN) && gy_ss_may_send(hot.tcp_state)) begin
                next.hot.req[GY_SS_REQ_FIN] = 1'b1;
              end
            end
          end
          GY_TXK_FIN: begin
            if (hot.tcp_state == GY_TCP_ESTABLISHED) begin
              state_step = GY_TCP_FIN_WAIT_1;
            end else if (hot.tcp_state == GY_TCP_CLOSE_WAIT) begin
              state_step = GY_TCP_LAST_ACK;
            end
          end
          default: begin
          end
        endcase
      end

      // Frame commit
      GY_SS_EV_FRC: begin
        next.hot.in_vseq = cmp_s2.in_vseq_sum;
        if (frc.activity && (hot.tcp_state == GY_TCP_ESTABLISHED) && is_logged(hot.ven_state)) begin
          dec.tmr_op[GY_SS_TMR_SIL] = GY_SS_TOP_ARM;
        end
        dec.err_post = frc.frame_err;
      end

      // Framing error, posted again behind the venue records of its segment
      GY_SS_EV_ERR: begin
        if (hot.tcp_state != GY_TCP_CLOSED) begin
          rc_disarm = 1'b1;
          if ((hot.tcp_state == GY_TCP_ESTABLISHED) && is_logged(hot.ven_state)) begin
            do_logout    = 1'b1;
            logout_after = GY_SS_AFTER_RST;
          end else if ((hot.ven_state == GY_VEN_LOGOUT_SENT) && hot.req[GY_SS_REQ_LOGOUT]) begin
            next.cold.after = GY_SS_AFTER_RST;
          end else begin
            go_close = 1'b1;
            send_rst = 1'b1;
          end
        end
      end

      // Venue session record
      GY_SS_EV_REC: begin
        unique case (ev_s2.vrec)
          GY_VREC_LOGIN_ACCEPT: begin
            if ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.ven_state == GY_VEN_LOGIN_SENT)) begin
              next.hot.out_vseq        = ev_s2.vseq;
              next.hot.ven_state       = GY_VEN_SWEEP;
              dec.sweep                = 1'b1;
              dec.tmr_op[GY_SS_TMR_HB] = GY_SS_TOP_ARM;
            end
          end
          GY_VREC_LOGIN_REJECT: begin
            if ((hot.tcp_state != GY_TCP_CLOSED) && (hot.ven_state == GY_VEN_LOGIN_SENT)) begin
              go_close  = 1'b1;
              send_rst  = 1'b1;
              rc_disarm = 1'b1;
            end
          end
          GY_VREC_LOGOUT: begin
            if ((hot.tcp_state == GY_TCP_ESTABLISHED) && is_logged(hot.ven_state)) begin
              rc_disarm                         = 1'b1;
              next.hot.ven_state                = GY_VEN_IDLE;
              next.hot.req[GY_SS_REQ_LOGIN]     = 1'b0;
              next.hot.req[GY_SS_REQ_HEARTBEAT] = 1'b0;
              next.hot.req[GY_SS_REQ_FIN]       = 1'b1;
              dec.tmr_op[GY_SS_TMR_HB]          = GY_SS_TOP_DISARM;
              dec.tmr_op[GY_SS_TMR_SIL]         = GY_SS_TOP_DISARM;
            end
          end
          default: begin
          end
        endcase
      end

      // CSR command
      GY_SS_EV_CMD: begin
        next.cold.open_held = 1'b0;
        unique case (ev_s2.cmd)
          GY_SCMD_OPEN: begin
            // A held open that comes round again is dropped once a later
            // command has been taken
            if ((hot.tcp_state == GY_TCP_CLOSED) && (!ev_s2.cmd_again || cold.open_held)) begin
              if (hot.req != '0) begin
                // An RST of the previous connection is still to go
                dec.cmd_retry       = 1'b1;
                dec.cmd             = GY_SCMD_OPEN;
                next.cold.open_held = 1'b1;
              end else begin
                do_open              = 1'b1;
                next.cold.rc_armed   = 1'b1;
                next.cold.rc_wait_ms = '0;
              end
            end
          end
          GY_SCMD_CLOSE: begin
            rc_disarm = 1'b1;
            rc_cancel = cold.rc_wait;
            unique case (hot.tcp_state)
              GY_TCP_SYN_SENT: go_close = 1'b1;
              GY_TCP_ESTABLISHED: begin
                if (is_logged(hot.ven_state)) begin
                  do_logout    = 1'b1;
                  logout_after = GY_SS_AFTER_FIN;
                end else if (hot.ven_state == GY_VEN_IDLE) begin
                  next.hot.req[GY_SS_REQ_LOGIN] = 1'b0;
                  next.hot.req[GY_SS_REQ_FIN]   = 1'b1;
                end
              end
              default: begin
              end
            endcase
          end
          GY_SCMD_RESET: begin
            rc_disarm = 1'b1;
            rc_cancel = cold.rc_wait;
            if (hot.tcp_state != GY_TCP_CLOSED) begin
              go_close = 1'b1;
              send_rst = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end

      // Shadow configuration commit
      GY_SS_EV_CFG: begin
        if ((hot.tcp_state == GY_TCP_CLOSED) && (hot.req != '0)) begin
          dec.cfg_retry = 1'b1;
        end else begin
          if (hot.tcp_state == GY_TCP_CLOSED) begin
            next.hot.port = ev_s2.cfg.port;
            next.cold.iss = ev_s2.cfg.iss;
          end
          next.cold.hb_ms = ev_s2.cfg.hb_ms;
          next.cold.sil_ms = ev_s2.cfg.sil_ms;
          next.cold.rto_min_us = rto_min_us;
          next.cold.retry_limit = ev_s2.cfg.retry_limit;
          next.cold.ka_ms = ev_s2.cfg.tmr.keepalive_ms;
          next.cold.fw2_ms = ev_s2.cfg.tmr.fin_wait_2_ms;
          next.cold.tw_ms = ev_s2.cfg.tmr.time_wait_ms;
          next.cold.rc_first_ms = ev_s2.cfg.tmr.reconnect_first_ms;
          next.cold.rc_max_ms   = (ev_s2.cfg.tmr.reconnect_max_ms > ev_s2.cfg.tmr.reconnect_first_ms)
                                ? ev_s2.cfg.tmr.reconnect_max_ms : ev_s2.cfg.tmr.reconnect_first_ms;
          rc_cancel = cold.rc_wait && (ev_s2.cfg.tmr.reconnect_first_ms == '0);
          dec.cfg_done = 1'b1;
        end
      end

      // Lost-order sweep finished
      GY_SS_EV_SWD: begin
        if ((hot.tcp_state == GY_TCP_ESTABLISHED) && (hot.ven_state == GY_VEN_SWEEP)) begin
          next.hot.ven_state   = GY_VEN_LIVE;
          next.cold.rc_wait_ms = '0;
        end
      end

      // Timer expiry, dropped when the timer was rewritten since the sweep
      GY_SS_EV_TMR: begin
        if (ev_s2.epoch == cold.epoch[ev_s2.timer]) begin
          unique case (ev_s2.timer)
            GY_SS_TMR_RTO: begin
              rto_explicit = 1'b1;
              if (mode_old == GY_SS_MODE_RTO) begin
                if (cold.retries == cold.retry_limit) begin
                  go_close = 1'b1;
                  lost     = 1'b1;
                  send_rst = (hot.tcp_state != GY_TCP_SYN_SENT);
                end else begin
                  next.cold.retries         = cold.retries + 1'b1;
                  next.cold.rtt_active      = 1'b0;
                  dec.rto_backoff           = 1'b1;
                  dec.tmr_op[GY_SS_TMR_RTO] = GY_SS_TOP_ARM;
                  if (hot.tcp_state == GY_TCP_SYN_SENT) begin
                    next.hot.req[GY_SS_REQ_SYN] = 1'b1;
                  end else begin
                    next.cold.rto_rec  = 1'b1;
                    next.cold.recover  = hot.nxt;
                    next.cold.fast_rec = 1'b0;
                    next.cold.dupacks  = '0;
                    dec.cc_loss        = 1'b1;
                    dec.rtx_eval       = 1'b1;
                    dec.rtx_from_una   = 1'b1;
                    // A FIN above unacknowledged data waits until gy_rtx has
                    // sent that data, so the first segment sent again
                    // starts at SND.UNA
                    if (is_fin_sent(hot.tcp_state)) begin
                      if (cmp_s2.fin_alone) begin
                        next.hot.req[GY_SS_REQ_FIN] = 1'b1;
                      end else begin
                        next.cold.fin_rtx = 1'b1;
                      end
                    end
                    // A closed window would discard the retransmission at
                    // grant, so a probe goes as well
                    if ((cold.wnd == '0) && gy_ss_may_send(hot.tcp_state)) begin
                      next.hot.req[GY_SS_REQ_ZWP] = 1'b1;
                    end
                  end
                end
              end else if (mode_old == GY_SS_MODE_PERSIST) begin
                next.hot.req[GY_SS_REQ_ZWP] = 1'b1;
                dec.rto_backoff             = 1'b1;
                dec.tmr_op[GY_SS_TMR_RTO]   = GY_SS_TOP_ARM;
              end else begin
                dec.tmr_op[GY_SS_TMR_RTO] = GY_SS_TOP_DISARM;
              end
            end

            GY_SS_TMR_HB: begin
              if ((hot.tcp_state == GY_TCP_ESTABLISHED)
                  && ((hot.ven_state == GY_VEN_SWEEP) || (hot.ven_state == GY_VEN_LIVE))) begin
                next.hot.req[GY_SS_REQ_HEARTBEAT] = 1'b1;
              end
              dec.tmr_op[GY_SS_TMR_HB] = GY_SS_TOP_DISARM;
            end

            GY_SS_TMR_SIL: begin
              if ((hot.tcp_state == GY_TCP_ESTABLISHED) && is_logged(hot.ven_state)) begin
                do_logout         = 1'b1;
                logout_after      = GY_SS_AFTER_FIN;
                next.cold.rc_lost = 1'b1;
              end else begin
                dec.tmr_op[GY_SS_TMR_SIL] = GY_SS_TOP_DISARM;
                if ((hot.ven_state == GY_VEN_LOGOUT_SENT) && hot.req[GY_SS_REQ_LOGOUT]) begin
                  // The logout could not be sent in time, so go on without it
                  next.hot.req[GY_SS_REQ_LOGOUT] = 1'b0;
                  next.cold.after                = GY_SS_AFTER_NONE;
                  if (cold.after == GY_SS_AFTER_RST) begin
                    go_close = 1'b1;
                    send_rst = 1'b1;
                  end else if (gy_ss_may_send(hot.tcp_state)) begin
                    next.hot.req[GY_SS_REQ_FIN] = 1'b1;
                  end
                end
              end
            end

            GY_SS_TMR_ST: begin
              unique case (hot.tcp_state)
                GY_TCP_TIME_WAIT, GY_TCP_FIN_WAIT_2: go_close = 1'b1;
                // A reconnect wait waits longer while the RST of the old
                // connection has not left
                GY_TCP_CLOSED: begin
                  if (!cold.rc_wait) begin
                    dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_DISARM;
                  end else if (hot.req != '0) begin
                    rc_extend = 1'b1;
                  end else begin
                    do_open = 1'b1;
                  end
                end
                GY_TCP_ESTABLISHED: begin
                  if (cold.ka_count == cold.retry_limit) begin
                    go_close = 1'b1;
                    lost     = 1'b1;
                    send_rst = 1'b1;
                  end else begin
                    st_rearm = 1'b1;
                    if (!outstanding) begin
                      next.hot.req[GY_SS_REQ_KEEPALIVE] = 1'b1;
                      next.cold.ka_count                = cold.ka_count + 1'b1;
                    end
                  end
                end
                default:                             dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_DISARM;
              endcase
            end

            default: begin
            end
          endcase
        end
      end

      // Retransmission that found gy_rtx busy
      GY_SS_EV_RTX: begin
        if ((cold.rto_rec || cold.fast_rec) && outstanding && (hot.tcp_state != GY_TCP_CLOSED)) begin
          dec.rtx_eval     = 1'b1;
          dec.rtx_from_una = 1'b1;
          dec.rtx_fast     = cold.fast_rec && !cold.rto_rec;
        end
      end

      default: begin
      end
    endcase

    dec.rtt = cmp_s2.rtt_value;
  end

  // ---- Apply ------------------------------------------------------------------

  gy_ss_act_t act;

  always_comb begin
    act.state_step    = state_step;
    act.mode_old      = mode_old;
    act.logout_after  = logout_after;
    act.go_close      = go_close;
    act.send_rst      = send_rst;
    act.do_logout     = do_logout;
    act.do_open       = do_open;
    act.lost          = lost;
    act.rto_restart   = rto_restart;
    act.rto_explicit  = rto_explicit;
    act.st_rearm      = st_rearm;
    act.busy_next     = busy_next;
    act.wnd_zero_next = wnd_zero_next;
    act.rc_disarm     = rc_disarm;
    act.rc_extend     = rc_extend;
    act.rc_cancel     = rc_cancel;
  end

  gy_session_apply u_apply (
      .ctl_s2     (ctl_s2),
      .ctl_step_s2(next),
      .dec_step_s2(dec),
      .act_s2     (act),
      .ctl_next_s2(ctl_next_s2),
      .dec_s2     (dec_s2)
  );

endmodule
